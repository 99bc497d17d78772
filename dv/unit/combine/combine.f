-F ../../../rtl/lve.f
-F ../../../rtl/lve_macros_sim.f
../../formal/combine.sv
lve_combine_check.sv
tb_lve_combine.sv
