-F ../../../rtl/lve.f
lve_fifo_check.sv
tb_lve_fifo.sv
