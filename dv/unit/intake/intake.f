-F ../../../rtl/lve.f
tb_lve_intake_env.sv
tb_lve_intake.sv
