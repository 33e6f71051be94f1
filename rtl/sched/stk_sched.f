rtl/common/stk_fifo.sv
rtl/sched/stk_sched_age.sv
rtl/sched/stk_sched_rdret.sv
rtl/sched/stk_sched_row.sv
rtl/sched/stk_sched.sv
