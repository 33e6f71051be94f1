rtl/common/stk_pkg.sv
rtl/ecc/stk_ecc_pkg.sv
rtl/bank/stk_bank_pkg.sv
rtl/common/stk_ram_1r1w.sv
rtl/common/stk_fifo.sv
rtl/common/stk_find_first.sv
rtl/common/stk_rr_arb.sv
rtl/ecc/stk_ecc_enc.sv
rtl/ecc/stk_ecc_syndrome.sv
rtl/ecc/stk_ecc_erasure.sv
rtl/ecc/stk_ecc_init.sv
rtl/ecc/stk_ecc_bm_stage.sv
rtl/ecc/stk_ecc_chien.sv
rtl/ecc/stk_ecc_correct.sv
rtl/ecc/stk_ecc_dec.sv
rtl/bank/stk_bank_timers.sv
rtl/bank/stk_bank_chan_timers.sv
rtl/bank/stk_bank_ready.sv
rtl/bank/stk_bank.sv
rtl/ref/stk_ref.sv
rtl/ref/stk_power.sv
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
rtl/rmw/stk_rmw.sv
rtl/chan/stk_poison_rec.sv
rtl/chan/stk_chan_rd.sv
rtl/chan/stk_chan_rsp.sv
rtl/chan/stk_chan.sv
