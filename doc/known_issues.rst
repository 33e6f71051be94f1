.. ============================================================================
.. known_issues.rst
.. Open faults, missed targets and features not yet built
.. ============================================================================

##########################
Stikine-HBMC Known Issues
##########################

1 Open faults and failing tests
===============================

The faults and weaknesses below are known at this revision. Failing tests
stay in the suite and are named in the known-failure lists of their make
targets, so they run and report without failing CI. The kind of each entry is
given beside it. A weakness has an effect that ends, at the latest when
software changes a setting or the cause stops. A verification gap is a check
that is limited or not run. No entry is a known data corruption or a known
hang, that is a request that never completes or a channel or port that stops
for good. The entries whose wording names a stall are bounded as their kind
states.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Issue
     - Kind
     - Reason
   * - Random 2:1 traffic meets 60 % of the data bus by less than 1 %
     - Weakness, margin smaller than the spread between runs
     - ``random_util`` measures 60.4 % on the lowest channel (channel 1) and
       61.0 % mean on seed 1 (``make test-top``, revision dfbbedd, target
       60 %), and 60.8, 61.4, 60.5 and 61.4 % on the lowest channel on seeds
       2 to 5 (``make test-top-long``). Nearly every access is a row miss, so
       the ACT rate bounds the data bus. T_RRD_S of the reference set allows
       two ACTs in three cycles, a ceiling of 66.7 %, and every REFPB holds
       the next ACT for T_RREFD. A change that moves the steps of the
       testbench by a cycle or two draws the same seed against another
       refresh phase, and earlier revisions moved the figure by about 1 %
       in this way, which is more than the margin of seed 1. The row-lane
       shares of the window and the reasons of the cycles with no ACT held
       are given in the channel scheduler datasheet, section 7.6. Of the
       5.0 % of channel 1 with no ACT held, 3.5 % are cycles in which the
       first reason shown is a miss whose bank is held open only by hits of
       the other direction, and in 1.4 % the misses wait for banks inside
       T_RC, T_RP or T_RFC_PB or just opened. No change of the row
       ranking, the row hits that keep a bank or the batch rules was made
       for them. The per-bank owed count of the testbench peaks at 8 REFPBs
       in every channel, the postponement limit, so part of the refreshes of
       this run turn urgent (0.03 % to 0.07 % of the window lost to an urgent
       refresh of a miss's bank). The peak is also 8 in every channel with
       the row select before the change of section 7.1 of that datasheet
       (RTL of 72a1e33 with the testbench of c9a40b1, seed 1), so the
       urgent refreshes do not come from that change. With the per-bank REFPB change of
       an earlier revision ``r10_stream`` fell from 93.7 % to 92.2 % on
       seed 1 (target 85 %), and to 91.1 % once a read also waits for all its
       lines to be admitted before it starts on R. The cause of either step
       was not traced. At dfbbedd, where the row select takes the bank of a
       refused ACT again, ``r10_stream`` gives 93.8 %.
   * - A latency-critical tenant that shares banks with row-thrashing writers
     - Weakness, limit of the measured target
     - The latency-class target is measured with the latency-critical tenant
       confined to banks of its own (``lc_isolation`` of ``make test-top``
       and ``make test-top-nat``, README, Measured results). When it shares
       its banks with the writers, its reads wait behind their row misses in
       the same banks, and the cause in the scheduler was not traced. A probe outside the make
       targets on stk_nat, with LC_RESERVE 16, LC_WAIT 4 and LC_PASS_MAX 4
       and three tenants writing random rows from seven ports at 0.3 lines
       per port per cycle, measured a p99 rise of 31 % to 40 % over four
       seeds in shared banks. No make target runs that case.
   * - Tenants that share an AXI ID stall the port
     - Weakness, bounded by the other tenant's transactions
     - A port holds an AR or AW while its ID has outstanding transactions of
       another tenant (interface specification, section 4.2). AXI accepts
       requests in order, so a master that picks IDs and tenants independently
       stalls often: ``random_util`` of ``make test-top`` with IDs drawn from
       16 for every tenant measured 16.9 %, with about 2.4 entries per channel
       queue (recorded at revision f7e5b4d). The test now gives each tenant
       its own IDs.
   * - Shares of a tenant with one port and writes
     - Weakness, share limited by the port
     - A port shows one write head per cycle, so a tenant that sends from a
       single port over four channels can be limited by that port before
       admission limits it. The ``stk_qos`` unit model of this presentation
       gives the tenant at quantum 4 of 4:3:2:1 38.45 % at ``enq_ready_i``
       100 % and 36.00 % at 35 % (``make test-qos``, four ports, reported and
       not checked). With two ports per tenant, as in the stk_nat share test,
       the unit model gives 39.98 % and ``fair_share`` of
       ``make test-top-nat-long`` 40.03 / 29.85 / 19.97 / 10.15 % with half the
       requests full writes. No top-level test has a single port per tenant
       over several channels.
   * - RMW proof only for WL 4 to 7 and at the encoder input
     - Verification gap
     - ``formal-rmw`` proves the old-data slot and poison properties of
       ``stk_rmw`` unboundedly for every static WL from 4 to 7. With WL up to
       31 the induction step did not end within the task's 600-second limit,
       so WL 8 to 31 is checked only in simulation (``tb_rmw_fv`` at WL 31
       and a random WL). The proof checks the poison flag at the encoder
       input. That the codeword then carries the poison pattern is checked
       only in the same simulation, because a free 512-bit line made each
       solver step take minutes (verification plan, section 9.9).
   * - Bounded-wait proof only at two entries
     - Verification gap
     - The bound of 33 cycles at two entries and one old-data slot is
       proved without a depth bound by ``live_k`` of dv/sched/stk_sched.sby
       (k-induction, k = 22) in ``make formal``, for every request. No formal
       task runs at three or more entries, and the reservation limits that
       make the proof inductive are stated for two entries only
       (verification plan, section 9.3). The bound is checked at three
       entries in simulation by ``test-sched-live`` and, in its oldest-entry
       form, by ``test-sched``. The service time S of a reservation does not
       count a reserved RMW read that waits for an old-data slot held by an
       older RMW or by one that read before the reservation (channel
       scheduler datasheet, section 8.4), so the derivation of W does not
       cover that case. At two entries such a reservation lasts 13
       cycles from reset against S = 12, and the proof shows that none lasts
       longer. The
       same properties by abc pdr (``live``, ``make formal-sched-live``)
       timed out after 45 minutes with the bound open, so that target fails.
   * - Mutants proved equivalent, and m11 caught only inside the buffer
     - Verification gap
     - No mutant survives unexplained. m03, m37 and m44 survive their tests
       and ``make mutants-equiv`` proves each equivalent to the original
       (Mutants README, Equivalence proofs): m03 and m44 by eqy, m37 by an
       unbounded SymbiYosys miter from reset. The proofs hold at the stk_axi
       configuration and the default parameters only. m33 is killed by the
       ``cap exact`` phase of ``make test-port``, which checks that a burst
       starts with exactly its line requests free under the cap and waits
       with one fewer, for INCR, WRAP and FIXED reads and writes of several
       lengths. m11 takes the highest free line of the channel response
       buffer instead of the lowest. No output of ``stk_chan_rsp`` shows which
       free line is taken, so ``make test-chan`` kills it by comparing the
       line written at the buffer's RAM write port with the lowest free line
       of its model (Data Path, section 4). By reasoning, m11 changes no
       output of ``stk_chan_rsp`` while pushes respect the read credits. No
       proof of that was run.
   * - Writes of a throttled tenant stall the port's later writes
     - Failing check (``write_isolation``), bounded by the tenant's token rate
     - W beats follow AW order, so write bursts are split in AW order. A
       throttled tenant that offers writes faster than its tokens holds every
       later write of its port at its token rate, because its next write
       waits at the head of the AW order for room under PORT_CAP.WR_LINES, or
       for free write buffer lines when no cap is set (AXI Host Port
       datasheet, section 8.1). The ``write_isolation`` check of ``make
       test-port`` measures it and is a known failure of that target.
       Single-line writes of tenant 3 had a 99th percentile of 9 cycles from
       AW to B alone and 2,044 cycles beside tenant 0 at one line per 256
       cycles, against at most 1.2 times the first. Reads are split per
       tenant and are not affected. A tenant that is never admitted would
       hold the port's later writes for good. The register block therefore
       refuses a COMMIT.QOS that gives a tenant TOKEN_RATE 0 with
       WORK_CONSERVING clear (interface specification, section 6.2), which
       ``starve_cap_progress`` (``make test-top``) and ``make test-regs``
       check. With STARVE_CAP 64 and such a set in force, the RTL before that
       rule held the first 4-line write of tenant 1 open for 15,791 cycles in
       a copy of ``starve_cap_progress``, and the port's later writes with
       it, because a starving head is served only while its tenant is
       admissible (Admission Arbiter Datasheet, section 3.2).
   * - A read longer than the response slots waits on R for admission
     - Weakness, bounded by the token rate, only for bursts that AXI4 forbids
     - A read starts on R only once every one of its lines is admitted
       (interface specification, section 4.4), except a read of more than
       128 line requests, which only an INCR burst crossing 4 KiB or a FIXED
       burst longer than 16 beats can be, and AXI4 allows neither. It starts
       once it holds all 128 slots, and its later lines pass admission while
       it is on R, so R of the whole port waits with them if its tenant is
       throttled.
   * - Response slots held by a throttled tenant
     - Weakness, bounded by the token rate
     - A read line holds its response slot from the split until its last
       beat is sent. With PORT_CAP.RD_SLOTS at its reset value, a tenant
       whose lines wait for admission can take all 128 slots of a port, and
       the other tenants' reads of that port then wait for slots, and so for
       its admission. The ``isolation`` phase of ``make test-port``, run once
       without a slot cap on the throttled tenant, completed 728 of 3,000
       single-line reads of the other tenant in 200,000 cycles. The phase now
       sets a cap of 64 slots, and the read isolation of section 4.4 of the
       interface specification holds only with such a cap.
   * - Poison record capacity
     - Weakness, eight-lane commit refused until reset
     - Each channel records 16 poisoned lines. An overflow clears
       RECORD_COMPLETE until reset, so an eight-lane erasure commit is then
       refused until reset. A complete record needs either a scrub pass over
       all 2^15 rows (2^23 scrub requests per channel) or POISON_CTRL.CLEAN.
       ``poison_record_overflow`` checks these outcomes and the state after
       the reset. The scrub pass over all rows is run only by
       ``poison_record`` in ``make test-top-pending``. It takes about 8.4
       million cycles, and the top-level testbench simulated 200 to 300
       cycles a second on a loaded 8-core machine, so the run takes hours.
       No result of that run is recorded. At revision 055ee58 one run stopped
       at the time-out of 1,200 s that the target then gave every run, and a
       second, with a time-out of 3.5 hours, was stopped unfinished after
       2 hours 31 minutes. The testbench prints nothing during the pass, so
       how far it had come is not known. The target now allows 24 hours
       (TOP_PENDING_TIMEOUT). A whole pass is checked at a
       reduced geometry by the ``complete`` run of ``make test-scrub``.
   * - Starvation caps serve throttled heads
     - Weakness, bounded leak
     - A head of a tenant with WORK_CONSERVING set that waits STARVE_CAP
       cycles is served ahead of the tenants with tokens, whether or not its
       own tenant holds tokens. The leak is at most one line per head per
       STARVE_CAP cycles (Admission Arbiter Datasheet, section 5).
   * - Native tenant line counts under traffic are bounded, not exact
     - Verification gap
     - The stk_nat testbench cannot see when a line is admitted, so a
       snapshot taken under traffic is held between the lines surely inside
       its interval and those that may be. In ``counters_snap``
       (``make test-top-nat``) the band is
       1,400 to 2,000 lines per snapshot, summed over the tenants and both
       kinds, on seeds 1 to 3. The histograms and the sums over all
       intervals are exact. Saturation of the counts is never reached in
       simulation and is not tested at the stk_nat top.
   * - Native per-tenant caps through credits
     - Weakness, bounded by the tightest cap
     - When a native port takes its tenant from the request field, the unused
       credits are limited by the smallest room among all eight tenants, so
       one tightly capped tenant throttles the port. A lowered cap applies to
       credits granted after COMMIT.QOS.
   * - The refresh rule is derived by reasoning, not proved
     - Verification gap
     - The refresh rule (interface specification, section 8.3) holds the
       restart after a timing commit, the exit from power-down and
       self-refresh, the first REFPB of a per-bank round and, in per-bank
       mode, two cycles in which a commit drain can copy between a REFPB and
       the next credit. It is derived by reasoning in DRAM clocks, with 16
       clocks of pipeline per refresh as the only margin for the rounding of
       credit and commands to controller cycles, and no proof covers it. An
       error in the rule could let refresh fall behind, which loses DRAM
       data, or let a commit drain never find its copy cycle, which stops
       every command of the channel. Neither is known for any set that the
       rule accepts. The second case was found by reasoning for a per-bank
       set (T_RFC_PB 232, T_REFI 3,968) under the earlier rule, which the
       present rule refuses, and it was not reproduced. The ``stk_power``
       test of ``make test-bank`` applies every commit of that set at 3,968
       as well as at 4,096, and its drain issues each REFPB sooner than the
       stop needs, so the test would not show it either.
       The restart condition is swept at its edge in both modes. The
       ``stk_power`` test of ``make test-bank`` commits T_REFI 623 with T_XS
       1,127 (all-bank) and the reference T_REFI with T_XS 583 (per-bank)
       under constant work at POSTPONE_MAX 1, once at every cycle offset of
       a credit period before a credit (156 and 88 offsets), and compares the
       owed count of ``stk_ref`` in every cycle with the count of section
       8.3. The count reaches POSTPONE_MAX + 1 after every commit and never
       passes it, and the refresh that brings it back issues at least 29
       cycles before the credit that would pass it, in both modes and on
       seeds 1 to 4. Every timer restarts at the copy, so the close time C
       runs inside S instead of after it, and C with the pipeline term is
       the margin left. The sweep uses the stand-in scheduler of that test, not the
       channel scheduler, and the other conditions of the rule are not
       swept. The same sweep with T_XS past the edge (1,300 and 760), run on
       a copy, fails with an owed count of 3.
       ``refresh_overrun`` (``make test-top``)
       commits the longest T_XS that the rule accepts at the all-bank edge
       (T_REFI 623, T_XS 1,127) four times under a row flood at
       POSTPONE_MAX 1 and checks the PHY model's owed count. It passes in
       ``.ci/run`` at revision a702cb5, and so does
       ``commit_urgent_refresh``. At revision a5e398a both failed, because
       the PHY model of the testbench cleared its refresh counts when the
       STATUS read that shows INIT_DONE returned, after the refresh that the
       channel pulls in right after init had already reached it. The model
       now counts that refresh (revision a31a8e0). The design was not
       changed for it.
       The ``stk_power`` test also commits the longest accepted T_XS
       at the reference T_REFI in both modes (583 per-bank, 4,095 all-bank)
       at random under traffic at POSTPONE_MAX 1 without an overrun, and checks that no PDE or SRE issues with a refresh owed. No
       set that the rule accepts is known to raise REFRESH_OVERRUN. Its pulse
       in ``stk_ref`` is checked by ``make test-bank`` with a stand-in that
       stops serving refresh, and its interrupt bit by ``make test-regs``.
       Each commit holds every command for up to max(T_RFC_AB, T_XS, T_XP) / 4
       cycles (130 at the reference set). ``commit_before_init`` commits T_XS
       4,095 (all-bank) before init, and ``commit_rule_edges`` commits the
       per-bank T_RFC_PB edge of the reference set (327, the copy window
       included) before init and under traffic and sees 328 refused.
       ``commit_urgent_copy_window`` runs that edge in every set while refresh
       of channel 0 is urgent. No top-level test sets SR_REQ before
       INIT_START. ``commit_while_pending`` writes a second COMMIT.TIMING 8 to
       160 cycles after the first under per-bank traffic. No command issues in
       the restart of about 130 cycles that follows a copy, so the PHY model
       cannot tell whether a channel copied the first set before or after the
       second COMMIT, and that rule of section 8.4 is checked only through
       TIMING_PENDING and the commands after it clears.
   * - A commit that shortens T_REFI drops the part of an interval past the new value
     - Weakness, within the device's postponement
     - When a commit shortens T_REFI to or below the credit phase already
       reached, ``stk_ref`` earns one credit and starts the phase again from
       zero (interface specification, section 8.3). The clocks by which the
       phase had passed the new T_REFI, less than one old interval, earn no
       credit. The device therefore sees at most one interval without a
       refresh credit across such a commit, which stays within the
       postponement the device allows. Checked by the ``stk_ref`` test of
       ``make test-bank``.
   * - A throttled tenant can hold every read tracker of a port
     - Weakness, bounded by the token rate
     - A read holds its tracker from the AR handshake, and AR is one
       in-order channel per port. A throttled tenant with 128 outstanding
       reads, 64 of them holding response slots under its PORT_CAP.RD_SLOTS
       and the rest waiting for their split, holds every tracker, so AR of the
       port accepts nothing, from any tenant, until one of its reads
       completes at its token rate. The isolation of section 4.4 of the interface
       specification is measured from the AR handshake and does not show
       this. The master must keep such a tenant's outstanding reads below
       what the other tenants need. ``tracker_hold``
       (``make test-top``) builds the case with the throttled tenant at
       TOKEN_RATE 8, one line per 32 cycles. The other tenant's AR waited 2.9
       cycles on average and at most 31 on seeds 1 and 2, against 0 alone,
       and its p99 latency from the AR handshake did not rise (145 and 158
       cycles alone, 59 and 57 beside).
   * - A read into a channel held in self-refresh by SR_REQ holds R of its port until SR_REQ is cleared
     - Weakness, bounded by software
     - Requests are still admitted into a channel held in self-refresh by
       POWER_CTRL.SR_REQ and wait for the exit. A read of one tenant with a
       line admitted into such a channel starts on R once its other lines
       are in, because every line is admitted, and then holds R of its port
       until software clears SR_REQ, so other tenants' reads of that port
       wait with it. POWER_CTRL is
       common to the four channels, so SR_REQ holds every channel.
       ``self_refresh_hold`` (``make test-top``) builds the case with SR_REQ
       held for 2,898 cycles. Four reads of another tenant, whose lines the
       stack had read before SR_REQ was set, sent their first R beat 3,865 and
       3,879 cycles after their AR on seeds 1 and 2, 811 and 828 cycles after
       SR_REQ was cleared, and returned their data.
   * - A scrub pass waits for every result without a time-out
     - Weakness, needs a fault the design does not produce
     - After the last line of a pass, a channel's scrub walker raises no
       request until every scrub of the pass has its decoder result, and it
       has no time-out. A scrub that is granted is a channel queue entry whose
       read always returns a decoder result, a missing read-valid included
       (Data Path, section 3.1). Only a lost queue entry or decoder result
       would stop the walker, and with it the scrub of that channel, and the
       design loses neither. This rests on reasoning. The ``complete`` run of
       ``make test-scrub`` sends missing read-valids but never drops a
       result. Host traffic would not be affected.
   * - The commit-drain goals of the ``stk_bank`` test depend on the other tests' draws
     - Verification gap
     - The ``stk_bank``, ``stk_ref`` and ``stk_init`` tests of
       ``make test-bank`` draw from the simulator's one random stream, so a
       change to the number of draws of one test changes the stimulus of the
       others. The ``stk_bank`` test requires at least one drain command and
       one withheld copy while a commit is pending, and reaches them only by
       chance draws. While the ``stk_power`` test was changed for the
       registered admission and still drew from the shared stream, seeds 2
       and 4 failed that goal ("no drain command or withheld copy") with no
       change to ``stk_bank``. The ``stk_power`` test now has its own
       generator, and seeds 1 to 4 pass at 5ab6464. A directed drain phase
       in the ``stk_bank`` test would remove the dependence.

   * - The gate comparison shares the synthesis front end with its netlist
     - Verification gap
     - ``make gate`` compares the netlist with the unit's RTL as read_slang
       elaborates it and Yosys writes it after ``proc``, because Icarus 13.0
       cannot read the unit sources (``make gate-rtl-icarus`` stops at the
       configuration constants of ``stk_pkg`` for every laid-out unit). A
       fault of read_slang, such as the dropped writes to ``ref`` arguments
       of the next entry, is on both sides and passes. In the word-level RTL
       a case statement becomes a chain of ternaries, which merges an unknown
       select as gates do, where the RTL in Verilator takes one arm. A
       register that lacks its reset in the RTL as well as the netlist is
       found only if it leaves an output unknown for the whole run. A reset
       missing in the netlist alone is found only where the register reaches
       an output before the first clock edge or is not loaded with a known
       value by the zero inputs of the reset phase. In probes on the routed
       netlists, 5 of the 59 flops of stk_ref and 10 of the 60 flops of
       stk_init were caught with their reset removed one at a time. Random
       inputs move few outputs of the register groups (39 of the 634 output
       bits of ``stk_regs_map`` on seed 1) and,
       on seed 2, one of the 411 output bits of ``stk_ecc_erasure``, so those
       are compared mostly at their reset values. The whole ports and
       stk_port_axi_rest have not run the comparison and are expected to need
       input rules of their own, and ``make gate-top-x`` has not run it at
       the top level, where an Icarus compile of the RTL side alone was
       stopped unfinished after an hour (verification plan, sections 10.1,
       10.4 and 12.5).
   * - read_slang drops writes to ``ref`` arguments
     - Tool limitation, failing check (``make gate-top-ref-case``), avoided in the RTL
     - The synthesis front end (read_slang of Yosys 0.69) drops every write
       that a function makes through a ``ref`` argument, and reads a ``const
       ref`` argument as unknown, both without a warning, while Verilator
       and slang simulate and check them as written. The smallest case is
       dv/tests/cases/read_slang_ref.sv, a function that writes one element
       of a two-element list through a ``ref`` argument. Called twice on a
       list set to all ones with 4'h3 and 4'h5, it gives 8'h53 in Verilator
       and 8'hFF after read_slang. ``make gate-top-ref-case`` evaluates that
       case and fails while the tool behaves so. The RTL avoids the
       construct: a function returns the updated value instead, and ``make
       lint`` fails on any ``ref`` argument or port in the slang AST of
       either shipped build. The one such function, ``put`` of
       ``stk_bank_ready``, made every command of the synthesized timing
       checker ready in every cycle (section 2).
   * - Hold at unit inputs is timed from an ideal launch clock
     - Weakness of the layout constraints
     - The shared SDC gives every input a minimum delay of 5 % of the period
       (139 ps) from the ideal clock edge, while the flops and macros that
       take the input see the propagated clock 150 to 330 ps later. The hold
       repair after clock-tree synthesis must then delay every such input by
       the clock tree's insertion delay. This inserted 9,726 buffers in
       stk_rmw and 20,973 in stk_port_nat, and stopped stk_port_axi_rest at
       the flow's buffer limit. In the block the launching flops sit on the
       same clock tree, so these buffers guard a case that the block does
       not have. A virtual clock for the port delays with the expected
       insertion delay as its latency would model it, but it changes the
       constraints of every unit, and the layouts of the README were run
       with the present file.
   * - Verilator runs the ASAP7 sequential UDPs out of step
     - Tool limitation, failing check (``make gate-top-seq-case``), worked
       around in the netlist builds
     - Verilator 5.052 accepts the UDP tables of the platform's sequential
       cell file (asap7sc7p5t_SEQ_RVT_TT_220101.v) without a warning, but it
       does not simulate ``DFFASRHQNx1_ASAP7_75t_R``, the flop with
       asynchronous set and reset, as a flop. A flop that samples it can see
       the value it takes at the same clock edge, and it can load a value of
       the wrong cycle itself. The smallest case is
       dv/tests/cases/asap7_seq_udp.sv, in which one flop of each kind
       samples one of each kind and must show its source's value of the
       cycle before. Icarus with the same cell files passes it, and Verilator
       gets 31 of its 64 cycles wrong. ``make gate-top-seq-case`` runs both
       and fails while Verilator behaves so. In the netlist of ``make
       gate-top`` at revision bee9f94, PRDATA of ``stk_regs`` (a flop
       without reset loaded from the registers, which have one) showed the
       value written by the same APB access, where the RTL shows the value
       before it. The Verilator builds of the netlist use the behavioural
       models of dv/gate/stk_gate_seq_cells.v in place of the platform's
       sequential cell file, and ``make gate-top-seq-models`` checks them on
       the same case before every netlist build (verification plan, section
       10.2). With them the netlist of revision dedd8a4 passes smoke:1 and
       random:1 (``make gate-top``). ``make gate`` runs in Icarus and keeps
       the platform's cells.

   * - Refresh-management tests leave some cases unchecked
     - Verification gap
     - ``make test-rfm`` does not drive the observe inputs in the first cycle
       after reset, does not saturate the 32-bit tenant counts (the two lines
       of ``stk_rfm_cnt`` that saturate them are the only lines of rtl/rfm
       not reached in ``make coverage``) or the 17-bit progress, and does not
       run the bounds with T_RC below 12 DRAM clocks. A TRACK_WINDOW write
       with LOG2 above ``row_bits`` cannot be made at 15 row bits. The check
       that at most 1 + 2R clears fall in a victim's interval has not been
       seen to fail. ``make formal-rfm`` proves one channel at 2 banks and
       2 entries and leaves out the tenant and saturation events.
   * - The tracker bound is loose for a full tracking window
     - Weakness
     - With 8 entries per bank and the reference window of 8,192 refreshes,
       the floor(A / N) term of the row bound (refresh-management datasheet,
       section 5.2) reaches about 176,000 ACTs, so the tracker alone bounds
       a victim only for short windows and for hammers on few rows. The RAA
       path is the mitigation at realistic device thresholds.

2 Missed or unmeasured targets
==============================

Each target of the requirements that is not met or not yet measured is listed
below with its best figure and the make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Target
     - Best figure
     - Reason
   * - 360 MHz at the slow ASAP7 corner, whole design, after placement
     - Met before placement at 2,777 ps: stk_axi +93.1 ps and stk_nat
       +265.7 ps worst setup slack at WC (revision ec2407a, ``make
       synth-block`` and ``make synth-block-sta``, README, Measured results).
       Not laid out whole.
     - Both blocks are synthesized and timed whole before placement, and
       the paths between units meet. The margin of stk_axi is 93.1 ps at
       2,777 ps, inside each channel from the scheduler's pickers into the
       bank timers, and placement adds wire delay across the block, so the
       whole block is not known to close after layout. The blocks are laid
       out unit by unit (next row). Hold before placement was not timed for
       these netlists. Every synthesis holding
       ``stk_bank_ready`` from revision bb3cc5a to 36106aa lost its
       readiness merge and the registers of its views, because read_slang
       dropped the writes of ``put`` (section 1). The unit figures measured
       in that span, among them the stk_chan rows of the README at 0ce73cd
       and the netlist of ``make gate-top`` at e8bccb3, are therefore
       optimistic. stk_bank alone was synthesized again at 662a71e and meets
       with +915.0 ps.
   * - Every unit routed with no DRC violation and no negative slack at
       either corner (``make pnr``) at 2,777 ps
     - Passed at 2,777 ps (revision ec2407a), 28 layouts whose routed
       netlists pass the comparison of ``make gate``: stk_power, stk_ref,
       stk_init, stk_elog, stk_xbar, stk_poison_rec, stk_qos, stk_amap, the
       register groups stk_regs_err, stk_regs_ecc, stk_regs_timing,
       stk_regs_map, stk_regs_qos and stk_regs_conflict, the counter parts
       stk_regs_cnt_tenant and stk_regs_cnt_rest, the decoder stages
       stk_ecc_syndrome, stk_ecc_init, stk_ecc_erasure, stk_ecc_bm_stage and
       stk_ecc_chien, the lane unit stk_ecc_forney, stk_port_txq, and the
       layout tops stk_ecc_dec_rest, stk_regs_rest, stk_qos_tokens, stk_qos
       at eight ports and stk_chan_rsp at eight ports. Passed at 2,780 ps
       only, at the revisions of their rows (README, Layout): stk_ecc_enc,
       stk_core_wsel, stk_chan_rsp at four ports, stk_scrub, stk_rmw,
       stk_bank, stk_chan_rest, stk_port_tq and stk_port_release, with the
       reset check that ``make gate`` made at their layouts, and stk_rfm,
       whose routed netlist passes the comparison of revision 7cea706. Not
       passed: stk_sched, stk_port_axi_rest, stk_port_nat and stk_xbar at
       eight ports
     - The block is laid out unit by unit, and memory limits how many
       layouts run at once. The units that passed at 2,780 ps only were not
       laid out again at 2,777 ps for lack of time, and their setup slack at 2,780 ps
       ranges from +337.8 ps to +1,467.6 ps. At 2,777 ps the four-port
       stk_chan_rsp stopped in macro placement (MPL-0003, no valid tiling of
       its macros), and stk_xbar at eight ports (11,163 cells before
       placement, +656.7 ps setup after clock-tree synthesis) and stk_rfm
       were stopped by the kernel for memory in detailed route, at 10.9 GB
       and 13.5 GB beside other layouts. Neither was attempted again, and
       stk_xbar at eight ports has not passed a layout. stk_qos at eight
       ports meets setup by 35.4 ps on a port-to-port path from
       ``req_valid_i`` to ``enq_req_o``, as at four ports (+70.2 ps), where
       both ends carry the shared port delay of 833 ps. stk_rmw (14,281 cells with 21 register-file
       macros) stopped in clock-tree synthesis on its first attempt, where
       hold repair reached the flow's limit of inserted buffers (3,833) with
       -95.8 ps of hold slack left on the write-data pins of the macros. Those
       pins take unit inputs, whose minimum input delay of 139 ps is counted
       from an ideal launch clock, against a macro write clock about 250 ps
       late at BC and a macro hold time of 50 ps. It passed on its second
       attempt with the hold-buffer limit of that repair raised to 80 % for
       stk_rmw alone (9,726 buffers, verification plan, section 12.6), and its
       detailed route then peaked at 9.9 GB.
       stk_port_tq, stk_port_txq and stk_port_release are laid out at the
       parameters of their instances in stk_port_axi at
       ``STK_CFG_AXI_PORT_PNR``. Earlier attempts of stk_port_txq at 32
       trackers and stk_port_release at ``STK_CFG_PNR``, which are not the
       port's parameters, were stopped unfinished in detailed route after
       about an hour, txq in its first iteration with 2,980 violations left
       at 90 % and release in pin access. At the port's parameters
       stk_port_tq (20,799 cells), stk_port_release (17,212 cells) and
       stk_port_txq (8,569 cells) passed, with detailed route peaks of
       7.1 GB, 5.8 GB and 3.7 GB. The first attempt of stk_port_txq at N 8
       stopped when its floorplan could not be written to a full disk.
       stk_amap was laid out with its default side type of one bit,
       whereas the port passes a line side of 19 bits through its two
       stages, so its row does not describe the port's instance exactly.
       stk_bank passed on its first attempt (38,522 cells, revision
       bee9f94). stk_sched at ``STK_CFG_PNR`` missed on both of its attempts
       (``make pnr SYN_TOP=stk_sched``), each time on a port-to-port path
       through the column picker to ``col_cmd_o`` with no register on it.
       Both ends of such a path carry the shared port delay of 834 ps, so
       the logic has 1.1 ns of the 2,780 ps period of those attempts. The first attempt
       (revision bee9f94, 36,622 cells, 104 minutes) routed every net with
       no DRC violation and met hold (+25.4 ps at BC), and missed setup by
       83.3 ps at WC from ``bank_state_i`` through the auto-precharge choice.
       The staged entry's row hit is now registered at enqueue
       (``stage_hit_q``, channel scheduler datasheet, section 5.2), which
       takes ``bank_state_i`` off every path to ``col_cmd_o`` and leaves the
       commands unchanged cycle for cycle. The second attempt (revision
       8a9baf8, 35,148 cells, 94 minutes, detailed route peak about 11.6 GB)
       again routed every net with no DRC violation and met hold (+27.2 ps
       at BC), and missed setup by 11.7 ps at WC from ``ready_now_i`` to
       ``col_cmd_o``, the path that was already the worst before placement
       (+107.8 ps, ``make synth SYN_TOP=stk_sched`` at 8a9baf8). In the
       channel, ``ready_now_i`` is driven by stk_bank, and ``col_cmd_o``
       feeds the PHY command register and, in the same cycle, stk_bank,
       stk_bank_ready, stk_power and stk_poison_rec. A register on
       ``col_cmd_o`` would therefore change the command timing, and the path
       is timed as a whole only by the block synthesis (stk_axi +93.1 ps at
       2,777 ps, revision ec2407a, before placement). No third attempt was
       made.
       stk_ecc_correct synthesizes to 49,453 cells, 5,200.6 um^2 and
       +798.7 ps at WC before placement (``make synth
       SYN_TOP=stk_ecc_correct SYN_F=rtl/ecc/stk_ecc.f``, revision 36106aa),
       and is laid out by one of its 64 identical lane units,
       stk_ecc_forney (822 cells after layout). The logic it keeps beside
       the lanes (365 cells) is not laid out, and the lane's select input
       is timed from the shared input delay of 834 ps, whereas it reaches
       the lanes about 2.0 ns after the clock in a synthesis of that logic
       alone (verification plan, section 12.1).
       stk_regs_cnt (69,369 cells) is laid out by one of its eight identical
       tenant banks, stk_regs_cnt_tenant. The logic it keeps beside the
       banks passes ``make pnr`` as the layout top stk_regs_cnt_rest
       (10,456 cells), and the logic of
       stk_chan beside its units passes them as the layout top stk_chan_rest
       (16,323 cells, revision 9445326), after it missed hold in clock-tree
       synthesis on its pin-limited die at 1 % and passed without its
       feedthroughs at 12 % (verification plan, section 12.6). The removed units of both leave their pins as ports,
       so paths through those units are not timed there. The ports are
       synthesized at two channels and eight read and eight write trackers.
       stk_port_nat synthesizes at 37,110 cells, within the 40,000 cells of
       a layout of one unit, and is laid out whole. stk_port_axi
       synthesizes at 70,156 cells and stays above that limit at every
       configuration that keeps its structure, because its address map,
       R FIFO, AR tracker queue and write merge do not shrink with any
       configuration field. It is laid out unit by unit, as stk_amap,
       stk_port_tq, stk_port_txq, stk_port_release and the layout top
       stk_port_axi_rest (17,690 cells with the 25 register-file macros of
       the write and response buffers), so paths through the four units
       are not timed in stk_port_axi_rest (verification plan, section 12.4). At eight
       trackers the RAMs of the tenant queues, the AR tracker queue and the
       AW queue fall below the wrapper's macro limit of 4,096 bits and are
       built from flops. stk_port_axi_rest
       stopped in the hold repair after clock-tree synthesis, where 3,221
       endpoints fed from unit inputs missed hold by up to -329.6 ps and the
       repair reached the flow's buffer limit at 6,197 buffers with
       -270.8 ps left. The inputs carry the shared minimum input delay of
       139 ps from an ideal clock, while its 7,515 pins set a die of 288.5 um
       on a side and a clock tree of six buffer levels. The buffer limit
       was not raised as for stk_rmw, because about 15,000 more buffers
       (an estimate from stk_rmw's repair) would be expected to take the
       detailed route past the 8 GB that a job may take. A first attempt
       failed after global placement, when the flow's copy of that step's
       log could not be written while the disk was full.
       stk_port_nat missed on two attempts at revision 91617ff
       (``make pnr SYN_TOP=stk_port_nat``). The first stopped in the hold
       repair after clock-tree synthesis at the flow's limit of 8,923
       buffers with -158.1 ps left, on the write-data pins of the response
       buffer macros and on registers loaded straight from unit inputs. The
       second, with that limit raised to 80 % of the instances as for
       stk_rmw, repaired every hold path with 20,973 buffers (cell area
       +18.8 %) and then failed in the detailed placement of the clock-tree
       step (DPL-0036) at the core utilization of 40 %. No setup path failed
       in either. A third attempt at a lower utilization would route about
       58,000 instances, which by the figures above needs more memory than a
       job may take beside the other layouts.
       The earlier gate checks of both whole ports ran only on their
       synthesized netlists, and the comparison of ``make gate`` has not run
       on them. The native port at eight trackers granted no request
       credit at the
       reset caps (found by a copy of its unit test run at eight credits),
       because its front end cut each tenant cap to the width of its credit
       counters. The caps now saturate at the port's own depth. No test at a
       reduced depth is part of a make target.
       At 2,780 ps the four-port stk_chan_rsp passed on its third attempt,
       after earlier ones had been killed for lack of memory in detailed
       route. stk_xbar and stk_core_wsel are pin-limited and are laid out at
       a core utilization of 5 %. Detailed route took about 2.4 GB for units
       of 5,000 to 7,000 cells and 5 to 6 GB at 10,000 to 17,000 cells. The
       comparison of ``make gate`` checks every output bit against the RTL,
       so the decoder stages without a control output are compared bit for
       bit as well (verification plan, section 10.1).
   * - CI within its limit on two cores, measured at this revision
     - 50.7 minutes at e0fca22 (``.ci/run`` under ``taskset -c 0,1``)
     - CI now also runs ``make test-rfm``, ``make formal-rfm`` and eight
       more mutant rows. The eight-core run at 344f299 took 24.3 minutes
       and about 133 minutes of processor time, against 113 minutes for the
       eight-core run at e0fca22, so a two-core run is expected near 60
       minutes. No two-core run was made at this revision.
   * - stk_rfm laid out at its present RTL (``make pnr SYN_TOP=stk_rfm``)
     - Passed at revision 24466bb at one channel: 46,090 cells, +337.8 ps
       setup at WC, +21.8 ps hold at BC, no router DRC violation, and its
       netlist passes ``make gate``
     - The layout took 84 minutes. Since 24466bb, ``stk_rfm_cnt`` counts
       the tenant events in their own cycle instead of one cycle later, and
       the register block only renames a signal. The four-channel unit at the present RTL meets 360 MHz before
       placement at 2,777 ps (+78.5 ps, ``make synth SYN_TOP=stk_rfm``),
       with the worst path from ``obs_i`` into a tenant count. A layout of
       the present RTL at 2,777 ps was stopped by the kernel for memory in
       detailed route at 13.5 GB, beside other layouts, so the present RTL
       has not been laid out.

3 Features not yet built
========================

Every feature of the controller itself is built. Features whose tests are
limited are listed in section 1. Of the three companion blocks that the
requirements ask for next, the refresh-management unit (``stk_rfm``) is built
and tested alone, and the two below are not yet built or instantiated.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Refresh management in stk_axi and stk_nat
     - ``stk_rfm`` is not instantiated by either block. The PHY row lane does
       not issue RFM or DRFM, the timing set has no T_RFM or T_DRFM, the
       scheduler takes no hold mask, init issues no RFMs after a reset, and
       the top-level stack model keeps no activation counts
       (refresh-management datasheet, section 9, lists what a controller
       must do). The opcodes and the observe and request types are in
       ``stk_pkg``, and ``rfm_en`` is 0 in both shipped configurations.
   * - Cross-controller bandwidth regulator
     - Not built
   * - Die-to-die memory link adapter
     - Not built
