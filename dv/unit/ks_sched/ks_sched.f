-F ../../../rtl/lve.f
-F ../../../rtl/lve_macros_sim.f
../../formal/ks_sched.sv
lve_ks_sched_check.sv
lve_cb_pair_check.sv
tb_lve_ks_sched.sv
