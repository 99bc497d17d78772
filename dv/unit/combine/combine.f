-F ../../../rtl/lve.f
-F ../../../rtl/lve_macros_sim.f
lve_combine_check.sv
tb_lve_combine.sv
