[gold]
plugin -i slang
# Only the package's xtime differs, and the masked S-box calls no package
# function, so the S-boxes are black boxes.
read_slang -D SYNTHESIS --top lve_m88_mask_side -F rtl/lve.f -F rtl/lve_macros_sim.f dv/mutants/lve_m88_mask_side.sv --blackboxed-module lve_mask_sbox
prep -top lve_m88_mask_side
flatten
opt_clean

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top lve_m88_mask_side -F build/mutants/m88/rtl/lve.f -F build/mutants/m88/rtl/lve_macros_sim.f dv/mutants/lve_m88_mask_side.sv --blackboxed-module lve_mask_sbox
prep -top lve_m88_mask_side
flatten
opt_clean

# The state shares of the copy differ in bit 0 of every byte, so they are
# left unmatched. The partition of out_state_o then holds both MixColumns,
# both stage B state registers and the recombination.
[match lve_m88_mask_side]
gold-nomatch /.*mixed/
gold-nomatch u_round.next_state
gold-nomatch u_round.state_b_q
gold-nomatch u_round.out_state_o
gold-nomatch state_shares

# One partition per net
[collect lve_m88_mask_side]
join *

[strategy sby]
use sby
depth 2
engine smtbmc
