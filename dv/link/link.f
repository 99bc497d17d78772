../tb/lve_tb_if.sv
../tb/lve_tb_pkg.sv
lve_link_pkg.sv
lve_link_top.sv
