[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --no-implicit-memories --top lve_reuse_guard_formal -G ONUS=1 lve_pkg.sv lve_ram_1r1w.sv lve_reuse_guard.sv reuse_guard.sv
prep -top lve_reuse_guard_formal

[files]
rtl/lve_pkg.sv
rtl/lve_ram_1r1w.sv
rtl/lve_reuse_guard.sv
dv/formal/reuse_guard.sv
