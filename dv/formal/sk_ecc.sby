[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top lve_sk_ecc_formal lve_pkg.sv lve_ecc_enc.sv lve_ecc_dec.sv sk_ecc.sv
prep -top lve_sk_ecc_formal

[files]
rtl/lve_pkg.sv
rtl/lve_ecc_enc.sv
rtl/lve_ecc_dec.sv
dv/formal/sk_ecc.sv
