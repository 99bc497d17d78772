[gold]
plugin -i slang
read_slang -D SYNTHESIS --top lve_ks_sched rtl/lve_pkg.sv rtl/lve_ks_sched.sv
prep -top lve_ks_sched
memory_map

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top lve_ks_sched build/mutants/m09/rtl/lve_pkg.sv build/mutants/m09/rtl/lve_ks_sched.sv
prep -top lve_ks_sched
memory_map

[strategy sby]
use sby
depth 2
engine abc pdr
