rtl/common/stk_pkg.sv
rtl/ecc/stk_ecc_pkg.sv
rtl/bank/stk_bank_pkg.sv
rtl/common/stk_ram_1r1w.sv
rtl/common/stk_fifo.sv
rtl/common/stk_find_first.sv
rtl/common/stk_rr_arb.sv
-f rtl/ecc/stk_ecc.f
-f rtl/bank/stk_bank.f
rtl/ref/stk_ref.sv
rtl/ref/stk_power.sv
-f rtl/sched/stk_sched.f
rtl/rmw/stk_rmw.sv
rtl/chan/stk_poison_rec.sv
rtl/chan/stk_chan_rd.sv
rtl/chan/stk_chan_rsp.sv
rtl/chan/stk_chan.sv
