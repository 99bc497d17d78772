../tb/lve_tb_if.sv
lve_link_pkg.sv
lve_link_top.sv
