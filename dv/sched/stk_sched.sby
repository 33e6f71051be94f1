# ============================================================================
# stk_sched.sby
# Scheduler order and loss proof and covers at four entries
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang stk_pkg.sv stk_fifo.sv stk_sched_age.sv stk_sched_rdret.sv stk_sched_row.sv stk_sched.sv stk_sched_fv.sv --top stk_sched_fv
prep -top stk_sched_fv

[files]
stk_pkg.sv       rtl/common/stk_pkg.sv
stk_fifo.sv      rtl/common/stk_fifo.sv
stk_sched_age.sv   rtl/sched/stk_sched_age.sv
stk_sched_rdret.sv rtl/sched/stk_sched_rdret.sv
stk_sched_row.sv   rtl/sched/stk_sched_row.sv
stk_sched.sv       rtl/sched/stk_sched.sv
stk_sched_fv.sv    dv/sched/stk_sched_fv.sv
