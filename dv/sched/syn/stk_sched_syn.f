rtl/common/stk_pkg.sv
rtl/bank/stk_bank_pkg.sv
rtl/common/stk_fifo.sv
-f rtl/bank/stk_bank.f
-f rtl/sched/stk_sched.f
dv/sched/syn/stk_sched_syn.sv
dv/sched/syn/stk_sched_syn_small.sv
