[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top lve_combine_formal -G BEAT_BYTES=16 lve_pkg.sv lve_ram_1r1w.sv lve_combine.sv combine.sv
prep -top lve_combine_formal

[files]
rtl/lve_pkg.sv
rtl/lve_ram_1r1w.sv
rtl/lve_combine.sv
dv/formal/combine.sv
