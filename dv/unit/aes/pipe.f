-F ../../../rtl/lve.f
lve_aes_pipe_tb.sv
