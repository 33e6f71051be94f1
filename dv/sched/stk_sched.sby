# ============================================================================
# stk_sched.sby
# Scheduler order, loss and bounded-wait proofs
# ============================================================================
#
# prove      Order, loss and duplication at four entries (stk_sched_fv).
#            abc pdr, an unbounded proof.
# cover      Reachability of the order cases, BMC to depth 16.
# live_k     Bounded wait (stk_sched_live_fv) at two entries, one old-data
#            slot and one response credit, by k-induction (smtbmc yices),
#            k = 22, an unbounded proof. track_i picks any one request at its
#            enqueue, and its wait is asserted against the bound together with
#            the strengthening invariants of the harness. Requests go to banks
#            0 and 1 of group 0, rows 0 and 1 and columns 0 and 1. Every
#            command is always ready, the bank state follows the issued
#            commands, there is no refresh, hold or power state, a credit
#            returns in the cycle after its read, and an old line or a written
#            write-buffer line comes back within 2 cycles of being owed. Caps
#            2, 4 and 6 cycles, LC_WAIT 3, LC_PASS_MAX 1, WR_BATCH 3, 1, 2,
#            T_FAW 8, rl_i 2, IDLE_CLOSE 0. The bound is
#            C_max + 3 + Q * S = 6 + 3 + 2 * 12 = 33 cycles. The limit of 20
#            minutes is about four times the run time.
# live       The live_k properties by abc pdr, a second engine, with a
#            45-minute limit.
# live_cover Reachability of the harness (stk_sched_live_cover, btormc) to
#            depth 52: a tracked wait of at least 20 cycles (W - 13), a
#            reservation that blocks a younger entry, a reservation that ends
#            with the final command of its entry, and a final command in state
#            50, which shows that the environment rules leave long runs open.
#            The search starts at step 25, three steps before the first
#            20-cycle wait is seen, because proving the earlier steps empty
#            takes most of the run. An unreached cover fails the task. sby
#            then lists every cover of the task as unreached, so take the
#            missed one from the property numbers in the btormc log
#            (0 c_last_cycle, 1 c_long_wait, 2 and 3 the reservation points).

[tasks]
prove
cover
live
live_k
live_cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
live: mode prove
live: timeout 2700
live_k: mode prove
live_k: depth 22
live_k: timeout 1200
live_cover: mode cover
live_cover: depth 52
live_cover: skip 25
live_cover: timeout 1200

[engines]
prove: abc pdr
cover: smtbmc yices
live: abc --keep-going pdr
live_k: smtbmc yices
live_cover: btor btormc

[script]
prove: read_slang stk_pkg.sv stk_fifo.sv stk_sched_pkg.sv stk_sched_age.sv stk_sched_rdret.sv stk_sched_row.sv stk_sched_policy.sv stk_sched_resv.sv stk_sched_cand.sv stk_sched_pick.sv stk_sched_entry.sv stk_sched_view.sv stk_sched_select.sv stk_sched_issue.sv stk_sched_policies.sv stk_sched.sv stk_fv_pkg.sv stk_sched_fv.sv --top stk_sched_fv
cover: read_slang stk_pkg.sv stk_fifo.sv stk_sched_pkg.sv stk_sched_age.sv stk_sched_rdret.sv stk_sched_row.sv stk_sched_policy.sv stk_sched_resv.sv stk_sched_cand.sv stk_sched_pick.sv stk_sched_entry.sv stk_sched_view.sv stk_sched_select.sv stk_sched_issue.sv stk_sched_policies.sv stk_sched.sv stk_fv_pkg.sv stk_sched_fv.sv --top stk_sched_fv
live: read_slang -D FORMAL stk_pkg.sv stk_fifo.sv stk_sched_pkg.sv stk_sched_age.sv stk_sched_rdret.sv stk_sched_row.sv stk_sched_policy.sv stk_sched_resv.sv stk_sched_cand.sv stk_sched_pick.sv stk_sched_entry.sv stk_sched_view.sv stk_sched_select.sv stk_sched_issue.sv stk_sched_policies.sv stk_sched.sv stk_fv_pkg.sv stk_fv_env.sv stk_sched_live_fv.sv --top stk_sched_live_fv -G QUEUE_DEPTH=2 -G RMW_SLOTS=1 -G RSP_CREDITS=1
live_k: read_slang -D FORMAL stk_pkg.sv stk_fifo.sv stk_sched_pkg.sv stk_sched_age.sv stk_sched_rdret.sv stk_sched_row.sv stk_sched_policy.sv stk_sched_resv.sv stk_sched_cand.sv stk_sched_pick.sv stk_sched_entry.sv stk_sched_view.sv stk_sched_select.sv stk_sched_issue.sv stk_sched_policies.sv stk_sched.sv stk_fv_pkg.sv stk_fv_env.sv stk_sched_live_fv.sv --top stk_sched_live_fv -G QUEUE_DEPTH=2 -G RMW_SLOTS=1 -G RSP_CREDITS=1
live_cover: read_slang -D FORMAL stk_pkg.sv stk_fifo.sv stk_sched_pkg.sv stk_sched_age.sv stk_sched_rdret.sv stk_sched_row.sv stk_sched_policy.sv stk_sched_resv.sv stk_sched_cand.sv stk_sched_pick.sv stk_sched_entry.sv stk_sched_view.sv stk_sched_select.sv stk_sched_issue.sv stk_sched_policies.sv stk_sched.sv stk_fv_pkg.sv stk_fv_env.sv stk_sched_live_fv.sv stk_sched_live_cover.sv --top stk_sched_live_cover -G QUEUE_DEPTH=2 -G RMW_SLOTS=1 -G RSP_CREDITS=1 -G COVER_WAIT=20 -G COVER_CYCLE=49
prove: prep -top stk_sched_fv
cover: prep -top stk_sched_fv
live: prep -top stk_sched_live_fv
live_k: prep -top stk_sched_live_fv
live_cover: prep -top stk_sched_live_cover

[files]
stk_pkg.sv              rtl/common/stk_pkg.sv
stk_fifo.sv             rtl/common/stk_fifo.sv
stk_sched_pkg.sv        rtl/sched/stk_sched_pkg.sv
stk_sched_age.sv        rtl/sched/stk_sched_age.sv
stk_sched_rdret.sv      rtl/sched/stk_sched_rdret.sv
stk_sched_row.sv        rtl/sched/stk_sched_row.sv
stk_sched_policy.sv     rtl/sched/stk_sched_policy.sv
stk_sched_resv.sv       rtl/sched/stk_sched_resv.sv
stk_sched_cand.sv       rtl/sched/stk_sched_cand.sv
stk_sched_pick.sv       rtl/sched/stk_sched_pick.sv
stk_sched_entry.sv      rtl/sched/stk_sched_entry.sv
stk_sched_view.sv       rtl/sched/stk_sched_view.sv
stk_sched_select.sv     rtl/sched/stk_sched_select.sv
stk_sched_issue.sv      rtl/sched/stk_sched_issue.sv
stk_sched_policies.sv   rtl/sched/stk_sched_policies.sv
stk_sched.sv            rtl/sched/stk_sched.sv
stk_sched_fv.sv         dv/sched/stk_sched_fv.sv
stk_fv_pkg.sv           dv/formal/stk_fv_pkg.sv
stk_fv_env.sv           dv/formal/stk_fv_env.sv
stk_sched_live_fv.sv    dv/sched/formal/stk_sched_live_fv.sv
stk_sched_live_cover.sv dv/sched/formal/stk_sched_live_cover.sv
