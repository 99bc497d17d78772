FORMAL_JOBS += dv/formal/fifo.sby
FORMAL_JOBS += dv/formal/intake_credit.sby
FORMAL_JOBS += dv/formal/reuse_guard.sby
FORMAL_JOBS += dv/formal/reuse_guard_onu.sby
FORMAL_JOBS += dv/formal/ks_sched.sby
FORMAL_JOBS += dv/formal/combine.sby
FORMAL_JOBS += dv/formal/combine_onu.sby
FORMAL_JOBS += dv/formal/ecc.sby
