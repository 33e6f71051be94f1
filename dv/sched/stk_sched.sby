# ============================================================================
# stk_sched.sby
# Scheduler order, loss and bounded-wait proofs at four entries
# ============================================================================

[tasks]
prove
live
cover

[options]
prove: mode prove
live: mode prove
live: timeout 1800
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
live: abc pdr
cover: smtbmc yices

[script]
~live: read_slang stk_pkg.sv stk_fifo.sv stk_sched_age.sv stk_sched_rdret.sv stk_sched_row.sv stk_sched_policy.sv stk_sched_resv.sv stk_sched_cand.sv stk_sched_pick.sv stk_sched.sv stk_sched_fv.sv --top stk_sched_fv
live: read_slang stk_pkg.sv stk_fifo.sv stk_sched_age.sv stk_sched_rdret.sv stk_sched_row.sv stk_sched_policy.sv stk_sched_resv.sv stk_sched_cand.sv stk_sched_pick.sv stk_sched.sv stk_sched_fv.sv --top stk_sched_fv -G LIVE=1
prep -top stk_sched_fv

[files]
stk_pkg.sv         rtl/common/stk_pkg.sv
stk_fifo.sv        rtl/common/stk_fifo.sv
stk_sched_age.sv   rtl/sched/stk_sched_age.sv
stk_sched_rdret.sv rtl/sched/stk_sched_rdret.sv
stk_sched_row.sv   rtl/sched/stk_sched_row.sv
stk_sched_policy.sv rtl/sched/stk_sched_policy.sv
stk_sched_resv.sv  rtl/sched/stk_sched_resv.sv
stk_sched_cand.sv  rtl/sched/stk_sched_cand.sv
stk_sched_pick.sv  rtl/sched/stk_sched_pick.sv
stk_sched.sv       rtl/sched/stk_sched.sv
stk_sched_fv.sv    dv/sched/stk_sched_fv.sv
