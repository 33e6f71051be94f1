rtl/common/stk_pkg.sv
syn/stk_pnr_pkg.sv
rtl/common/stk_fifo.sv
rtl/sched/stk_sched_pkg.sv
rtl/sched/stk_sched_age.sv
rtl/sched/stk_sched_rdret.sv
rtl/sched/stk_sched_row.sv
rtl/sched/stk_sched_policy.sv
rtl/sched/stk_sched_resv.sv
rtl/sched/stk_sched_cand.sv
rtl/sched/stk_sched_pick.sv
rtl/sched/stk_sched_entry.sv
rtl/sched/stk_sched_view.sv
rtl/sched/stk_sched_select.sv
rtl/sched/stk_sched_issue.sv
rtl/sched/stk_sched_policies.sv
rtl/sched/stk_sched.sv
