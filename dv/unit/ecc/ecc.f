-F ../../../rtl/lve.f
tb_lve_ecc.sv
