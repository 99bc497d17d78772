-F ../../../rtl/lve.f
-F ../../../rtl/lve_macros_sim.f
tb_lve_mc.sv
