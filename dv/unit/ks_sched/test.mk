TESTS += ks_sched
ks_sched_FILES := dv/unit/ks_sched/ks_sched.f
ks_sched_TOP := tb_lve_ks_sched
ks_sched_SEEDS := 1 2 3
