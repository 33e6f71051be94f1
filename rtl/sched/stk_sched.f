rtl/common/stk_fifo.sv
rtl/sched/stk_sched_age.sv
rtl/sched/stk_sched_rdret.sv
rtl/sched/stk_sched_row.sv
rtl/sched/stk_sched_policy.sv
rtl/sched/stk_sched_resv.sv
rtl/sched/stk_sched_cand.sv
rtl/sched/stk_sched_pick.sv
rtl/sched/stk_sched.sv
