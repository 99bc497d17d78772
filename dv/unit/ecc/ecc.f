-F ../../../rtl/lve.f
-F ../../../rtl/lve_macros_sim.f
lve_key_scrub_check.sv
tb_lve_ecc.sv
