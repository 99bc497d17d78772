-F ../../../rtl/lve.f
-F ../../../rtl/lve_macros_sim.f
lve_ram_1rw_check.sv
lve_ram_1r1w_check.sv
tb_lve_ram.sv
