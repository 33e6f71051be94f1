rtl/common/stk_pkg.sv
syn/stk_pnr_pkg.sv
-f rtl/sched/stk_sched.f
