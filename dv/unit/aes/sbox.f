-F ../../../rtl/lve.f
lve_aes_sbox_tb.sv
