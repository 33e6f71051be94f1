rtl/common/stk_pkg.sv
rtl/ecc/stk_ecc_pkg.sv
rtl/bank/stk_bank_pkg.sv
rtl/regs/stk_regs_pkg.sv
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
rtl/ecc/stk_ecc_forney.sv
rtl/ecc/stk_ecc_correct.sv
rtl/ecc/stk_ecc_dec.sv
rtl/bank/stk_bank_timers.sv
rtl/bank/stk_bank_chan_timers.sv
rtl/bank/stk_bank_ready.sv
rtl/bank/stk_bank.sv
rtl/ref/stk_ref.sv
rtl/ref/stk_power.sv
rtl/init/stk_init.sv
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
rtl/qos/stk_qos_wait.sv
rtl/qos/stk_qos_tokens.sv
rtl/qos/stk_qos.sv
rtl/regs/stk_regs_conflict.sv
rtl/regs/stk_regs_ecc.sv
rtl/regs/stk_regs_map.sv
rtl/regs/stk_regs_timing.sv
rtl/regs/stk_regs_qos.sv
rtl/regs/stk_regs_err.sv
rtl/regs/stk_regs_cnt_tenant.sv
rtl/regs/stk_regs_cnt.sv
rtl/regs/stk_regs.sv
rtl/rmw/stk_rmw.sv
rtl/chan/stk_poison_rec.sv
rtl/chan/stk_chan_rd.sv
rtl/chan/stk_chan_rsp.sv
rtl/chan/stk_chan.sv
rtl/scrub/stk_elog_queue.sv
rtl/scrub/stk_elog_arb.sv
rtl/scrub/stk_elog.sv
rtl/scrub/stk_scrub.sv
rtl/core/stk_xbar.sv
rtl/core/stk_core_wsel.sv
rtl/core/stk_core.sv
