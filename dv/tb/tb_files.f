lve_tb_if.sv
lve_tb_pkg.sv
lve_tb_tests_pkg.sv
lve_tb_mc_pkg.sv
lve_tb_seed_pkg.sv
lve_tb_stream_pkg.sv
lve_tb_command_pkg.sv
lve_tb_line_check.sv
lve_tb_top.sv
