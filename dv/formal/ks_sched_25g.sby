[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top lve_ks_sched_formal -G BEAT_BYTES=16 lve_pkg.sv lve_ks_sched.sv ks_sched.sv
prep -top lve_ks_sched_formal

[files]
rtl/lve_pkg.sv
rtl/lve_ks_sched.sv
dv/formal/ks_sched.sv
