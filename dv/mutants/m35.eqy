[gold]
plugin -i slang
# Only lve_port_ctrl.sv differs, so the units below it are black boxes, except
# the merge stage, whose handshake lets one command in at a time.
read_slang -D SYNTHESIS --top lve_port_ctrl -F rtl/lve.f -F rtl/lve_macros_sim.f --blackboxed-module lve_pid_classifier --blackboxed-module lve_switch_sched --blackboxed-module lve_key_store --blackboxed-module lve_key_scrub --blackboxed-module lve_reuse_guard
prep -top lve_port_ctrl
flatten
memory_map
# Flops split by use, so that only the bits the response needs are amended
splitcells
opt_clean

[gate]
plugin -i slang
read_slang -D SYNTHESIS --top lve_port_ctrl -F build/mutants/m35/rtl/lve.f -F build/mutants/m35/rtl/lve_macros_sim.f --blackboxed-module lve_pid_classifier --blackboxed-module lve_switch_sched --blackboxed-module lve_key_store --blackboxed-module lve_key_scrub --blackboxed-module lve_reuse_guard
prep -top lve_port_ctrl
flatten
memory_map
splitcells
opt_clean

[collect lve_port_ctrl]
nojoin /^flow_q\[[1-6]\]$/,cmd_q
join *

# The response registers are equal only in states reachable from reset, so
# the gold sweep, command and pipeline state that rules out the others is
# amended into their partition.
[partition lve_port_ctrl]
amend rsp_done,sweep_last,sweep_q,sweep_zeroize_q,sweep_row_q,zeroize_start,s4_zeroize rsp_q
amend valid_q,s4_valid_q,s5_valid_q,/^flow_q\[[1-5]\]$/,cmd_q,cmd_busy_q,cmd_ready_o,merge_cmd rsp_q
amend init_done_q,init_done_o rsp_q
amend u_merge.cmd_ready_o,u_merge.out_cmd_o,u_merge.open,u_merge.open_i,u_merge.cmd_open_i rsp_q

[strategy sby]
use sby
depth 2
engine abc pdr
