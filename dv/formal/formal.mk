FORMAL_JOBS += dv/formal/fifo.sby
FORMAL_JOBS += dv/formal/intake_credit.sby
FORMAL_JOBS += dv/formal/intake_credit_25g.sby
FORMAL_JOBS += dv/formal/reuse_guard.sby
FORMAL_JOBS += dv/formal/reuse_guard_onu.sby
FORMAL_JOBS += dv/formal/ks_sched.sby
FORMAL_JOBS += dv/formal/ks_sched_25g.sby
FORMAL_JOBS += dv/formal/combine.sby
FORMAL_JOBS += dv/formal/combine_onu.sby
FORMAL_JOBS += dv/formal/combine_25g.sby
FORMAL_JOBS += dv/formal/ecc.sby
FORMAL_JOBS += dv/formal/sk_ecc.sby
FORMAL_JOBS += dv/formal/mc_bound.sby
FORMAL_JOBS += dv/formal/mc_bound_onu.sby

# SIMULATION OF THE SESSION-KEY CODE PROPERTIES
TESTS += sk_ecc
sk_ecc_FILES := dv/formal/sk_ecc.f
sk_ecc_TOP := tb_lve_sk_ecc
sk_ecc_SEEDS := 1 2
