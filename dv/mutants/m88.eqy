[gold]
plugin -i slang
# Only the package's xtime differs, and the round takes it only through
# MixColumns, so the S-boxes are black boxes.
read_slang -D SYNTHESIS --top lve_aes_round -F rtl/lve.f -F rtl/lve_macros_sim.f --blackboxed-module lve_aes_sbox
prep -top lve_aes_round
flatten
opt_clean

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top lve_aes_round -F build/mutants/m88/rtl/lve.f -F build/mutants/m88/rtl/lve_macros_sim.f --blackboxed-module lve_aes_sbox
prep -top lve_aes_round
flatten
opt_clean

[strategy sby]
use sby
depth 2
engine smtbmc
