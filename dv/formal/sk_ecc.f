-F ../../rtl/lve.f
sk_ecc.sv
sk_ecc_tb.sv
