-F cells.f
../../rtl/lve_pkg.sv
-F ../../rtl/lve_macros_sim.f
lve_gate_reset_tb.sv
