.. ============================================================================
.. design_review.rst
.. Faults found in the architecture and their cover
.. ============================================================================

###########################
Stikine-HBMC Design Review
###########################

1 Findings
==========

The architecture was reviewed before design work by reading it against the
requirements and working concrete cases through it. Each fault below was shown
with a failing case and the architecture was changed. A second reading of the
architecture added the cases of section 2. The cover column names the test or
run that exercises the case. Top-level tests are runs of ``make test-top``
selected by name (dv/top/unit.mk), and ECC cases are part of ``make test-ecc``.

The severity of a finding is one of deadlock, data corruption, timing
violation, specification violation or target missed.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Cover
   * - R1
     - Response slots taken as lines leave the per-channel queues. The oldest
       read waits on a congested channel while younger reads to other channels
       take all 128 slots, and in-order release frees none.
     - deadlock
     - Slots are taken at burst split in acceptance order, a read line enters
       its queue only with its slot, and the splitter stalls when none is free.
     - ``r1_busy_channel``
   * - R2
     - A write whose W beats lag sits at the head of a channel queue, and the
       read behind it, whose data the master needs to produce those beats,
       never issues.
     - deadlock
     - A write line enters its queue only once its data is complete.
     - ``r2_aw_before_w``
   * - R3
     - The row picker precharges a bank while the column picker issues a row
       hit to it in the same cycle, or an entry enqueued in the cycle of an RDA
       takes a stale row-hit bit.
     - data corruption
     - The row command is chosen a cycle ahead and its bank is masked from the
       column picker. An entry enqueued in the cycle of a bank command takes
       the bank state after it.
     - ``r3_conflict`` under the PHY model's timing checks, ``test-sched``
   * - R4
     - Five erased lanes, all wrong. Unshifted initialization reads the wrong
       discrepancy, and the word is reported uncorrectable.
     - data corruption
     - Shifted form: registers start at coefficient f + i of the erasure
       locator times the syndromes, and slots below f pass through.
     - ``test-ecc`` sweep of every (e, f) with 2e + f up to 8
   * - R5
     - A stuck lane set as an erasure makes almost every read "corrected". The
       error log overflows and a later uncorrectable address is lost.
     - specification violation
     - Corrections inside erased lanes are counted, not logged. The log
       arbiter puts uncorrectable and poison first and counts drops.
     - ``test-scrub`` log phases, ``r5_elog``
   * - R6
     - Refresh at its postponement limit while one tenant keeps reading an
       open row. Row hits keep delaying the precharge and refresh never
       issues.
     - specification violation
     - An urgent refresh also blocks new column commands to its banks.
     - ``r6_refresh_limit``
   * - R7
     - A read-valid is missing. The tag stays queued and every later line is
       returned with the wrong tag.
     - data corruption
     - Tags are popped on the RL-delayed issue strobe. A missing read-valid
       returns the line poisoned, and a spurious one is dropped. Both are
       recorded.
     - ``r7_read_valid``
   * - R8
     - A poisoned line read while an erased lane really errs is missed, and a
       partial write re-encodes it as good.
     - data corruption
     - Poison is tested on the erasure-eliminated syndromes. The limit at
       eight erasures is stated and reported.
     - ``test-ecc`` poison region, ``r8_partial_poison``
   * - R9
     - The erasure mask changes while a word is in the key-equation stages,
       which then mixes two masks and reports a false uncorrectable.
     - data corruption
     - The erasure locator is double-buffered and every word carries its
       select to the status stage.
     - ``test-ecc`` loads in flight, ``r9_erasure_commit``
   * - R10
     - A crossbar of FIFO heads blocks at the head of line, and streaming
       reads saturate near 60% per channel.
     - target missed
     - Per-port queues in the channel response buffer and a round-robin
       matching of one line per channel and per port each cycle.
     - ``r10_stream``
   * - R11
     - Random 2:1 traffic is capped by the four-activate window at 72.7% and
       by all-bank refresh at 65.7%.
     - target missed
     - Ceilings stated. Throughput tests use per-bank refresh.
     - ``random_util`` (60.4 % lowest channel on seed 1 at dfbbedd, with a
       margin below the spread between runs, known issues)
   * - R12
     - Writers fill the four-activate window and a latency-critical read waits
       behind them.
     - target missed
     - Latency-critical first in the row picker with one activate held free,
       and the tenant confined to its own banks in the isolation test.
     - ``lc_isolation`` (p99 rise 8.5 % at revision 57928f9, README,
       Measured results)
   * - R13
     - Latency histograms in a one-increment RAM drop most samples.
     - specification violation
     - Histograms in flops with multi-increment adders.
     - ``test-regs`` counter tests (``test_counters_directed``, which
       drives up to one sample per port in every cycle and checks that every
       sample is counted, and ``test_counters_random``), ``r13_counters``

2 Second reading
================

The cases below came from a second reading of the architecture. Each held for
the architecture as first written.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Cover
   * - S1
     - A tenant confined to four banks has its displaced bank bits moved into
       its rows, which then overlap the rows of another tenant that uses all
       banks. Both window checks pass and the tenants share lines.
     - data corruption
     - Per-tenant ROW_BASE. STATUS.MAP_CONFLICT flags overlapping row ranges
       in shared cells and keeps the ports closed. A range is sized from the
       offset bits below the window size that land in the row.
     - ``test-regs`` directed conflict cases, ``test-amap``
   * - S2
     - A poisoned line plus one symbol error decodes to a degree-one locator
       whose Berlekamp-Massey length is two, and is reported corrected.
     - data corruption
     - A word whose locator degree differs from the final Berlekamp-Massey
       length is uncorrectable.
     - ``test-ecc`` poison-plus-one-error case
   * - S3
     - With eight erased lanes every word solves, so a partial write to a
       poisoned line stores it as good.
     - data corruption
     - A per-channel poison record outside the codeword, consulted at every
       RD and updated at every WR, and an eight-lane commit refused until the
       record is complete.
     - ``test-scrub`` record phases, ``poison_record_clean``,
       ``erasure8_refused``
   * - S4
     - A commit that lengthens a spacing lets the first command after the
       drain use the old, shorter value.
     - timing violation
     - After the copy every timer restarts from its new value as if every
       command had just issued.
     - ``timing_commit``, ``test-bank`` commits under traffic
   * - S5
     - An age-capped entry can wait forever behind a stream of
       latency-critical activates to its bank.
     - deadlock
     - The oldest age-capped entry reserves its bank, and at most
       LC_PASS_MAX latency-class accesses pass it.
     - The ``bounded`` phase of ``test-sched``, ``lc_row_bound``, and the
       unbounded proof at two entries in ``make formal`` (known issues).
   * - S6
     - Tenants that share a port share its per-channel queue, so a tenant
       without tokens blocks a latency-critical tenant behind it.
     - target missed
     - Per-tenant queues in every port, queue reservations for the latency
       class and entry caps per tenant.
     - ``test-port`` held-tenant phase, ``lc_throttled``

3 Ordering model
================

The ordering model (Ordering Model Datasheet) found one more fault in the
architecture, listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Cover
   * - M1
     - An RMW holding the last old-data slot waits for its row, while the
       bank stays open for an RMW read that waits for that slot. The row is
       never precharged.
     - deadlock
     - A row hit keeps its row open only while it can issue: no outstanding
       dependency and, for an RMW read, a free old-data slot.
     - ``make model`` (pipeline model), ``test-sched`` phase ``rmwslot``

4 Review of the tenant, power and scrub changes
===============================================

The changes that added per-tenant port queues, the QoS arbiter, scheduler
policies, the registered PHY boundary, power states, the patrol scrubber, the
poison record, the error log, the tenant counters and the native port were
read against the requirements before the units were integrated, in the same
way as the first review. Each fault below was shown with a failing case.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Cover
   * - V1
     - At eight erased lanes a read of a recorded poisoned line issues its RD,
       then a younger good full write to the line issues and removes the line
       from the poison record before the read returns. The lookup at read
       return misses and the read returns OKAY with wrong data.
     - data corruption
     - The record is looked up at RD issue and updated at WR issue, so it
       follows DRAM command order.
     - ``v1_record_race``, ``test-scrub`` record phases and the assertion
       ``a_lookup_line_is_tag_line`` of ``stk_poison_rec``, run inside the
       channel by ``test-chan``
   * - V2
     - At seven erased lanes a poisoned line with one more symbol error decodes
       as uncorrectable rather than poison. A scrub pass that records only
       poison ends complete, and after an eight-lane commit the line reads
       OKAY.
     - data corruption
     - Every line a scrub read finds uncorrectable or poisoned is recorded.
       A pass counts only if it ran start to finish over the whole range with
       no range change and no read above seven erased lanes.
     - ``test-scrub`` complete phase, ``poison_record_clean``
   * - V3
     - A channel in power-down with no requests never leaves it for refresh,
       and owed refreshes pass the postponement limit.
     - data corruption
     - Urgent refresh is a wake event. Entry waits for the whole channel to be
       idle, and a request during entry ends it.
     - ``test-bank`` power runs, ``pwr_down``, ``pwr_self``
   * - V4
     - Four activates in four consecutive cycles: the registered readiness
       knows only three and a bypass of T_RRD alone lets a fifth issue inside
       T_FAW.
     - timing violation
     - The four-activate view is computed both with and without the previous
       cycle's activate and selected by it.
     - ``test-bank`` bypass exactness under random timing sets
   * - V5
     - A burst of a tenant at its response-slot cap stalls the splitter, and
       the bursts of every other tenant of the port wait behind it, forever if
       that tenant never progresses.
     - deadlock
     - Bursts split in acceptance order within each tenant, round robin among
       tenants. One AXI ID carries one tenant at a time.
     - ``test-port`` cap phases. Writes still split in AW order (known
       issues).
   * - V6
     - Two same-ID writes to one line from two tenants of one port sit in two
       tenant queues and are admitted out of order.
     - data corruption
     - An AR or AW is accepted only while its ID has no outstanding
       transaction of another tenant.
     - ``test-port`` one-tenant-per-ID phase
   * - V7
     - Two channels report uncorrectable lines in one cycle and the log
       arbiter keeps one. The drop counter and the specification disagreed on
       whether the other counts.
     - specification violation
     - Every event not logged is counted as a drop. Each channel queues four
       events of each group ahead of the arbiter.
     - ``test-scrub`` log phases (``elog``), ``r5_elog``
   * - V8
     - The row picker chooses again the command it issues in the same cycle,
       which is then dropped, so the row lane carries at most one command every
       other cycle and all-miss traffic cannot reach 60 %.
     - target missed
     - The bank of the row command issued in a cycle is masked from the next
       choice.
     - ``random_util``, in which the row lane carries about one command per
       cycle once the queue is full
   * - V9
     - Token levels that stop at zero let four channels each grant against one
       token, so a throttled tenant gets several times its rate.
     - target missed
     - Levels are signed and go into debt by up to four lines. A starvation cap
       still serves a throttled head after STARVE_CAP cycles, which bounds its
       leak to one line per head per STARVE_CAP cycles, and the QoS datasheet
       states it.
     - ``test-qos`` bucket rate and burst
   * - V10
     - A port shows one write head per cycle. If that tenant is never
       eligible, the port's other writes starve.
     - deadlock
     - The shown write head rotates among tenants in every cycle in which it
       is not granted.
     - ``test-port`` write-rotation phase

5 Review of the read start, error-log cap, refresh rule and boundary registers
==============================================================================

Three faults were found in the landed design by reading it against the
requirements (T1 to T3), and each was fixed. The changes that fixed them, the
spare-cycle per-bank refresh and the register stage at the channel boundary
were then read against the requirements and the specification alone, without
the RTL, in the same way as the first review (P1 to P11). A fault that is not
closed is listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Cover
   * - T1
     - Two tenants share an AXI port through AxUSER. A read of the throttled
       tenant starts on R with its first line and then waits for each next
       line at its token rate, so the other tenant's single-line reads wait on
       R.
     - specification violation
     - A read starts on R only when every one of its lines is admitted or
       outside the window (interface specification, section 4.4).
     - ``tenant_r_isolation``, ``test-port`` admission phases
       (``phase_admit_*``) and isolation phase,
       ``formal-port`` (``a_start_admitted``)
   * - T2
     - A steady stream of uncorrectable events on any channel keeps every
       correction out of the error log.
     - specification violation
     - The second group is served after the first has passed over it eight
       times. Both wait bounds are stated (section 9.2).
     - ``test-scrub`` ``elog`` phases check both bounds for every event
   * - T3
     - A timing set with T_REFI shorter than the refresh it needs is accepted,
       refresh stays urgent and the banks it blocks wait until a reset.
     - deadlock
     - COMMIT.TIMING and REFRESH writes are refused when the set breaks the
       refresh rule of section 8.3.
     - ``test-regs`` refresh-rule phases, ``refresh_overrun``
   * - P1
     - A timing register written after an accepted COMMIT.TIMING and before
       the channels copy the set would bypass the refresh rule.
     - deadlock
     - None needed. ``stk_regs`` captures the set at the accepted COMMIT, and
       the channels copy that capture. The timing datasheet now says so.
     - ``timing_commit``
   * - P2
     - A timing commit while refresh is urgent holds every command through
       the drain and the restart (about 793 DRAM clocks in per-bank mode at
       the reference set), so the owed count passes POSTPONE_MAX + 1.
     - timing violation
     - The drain issues a PREA and every owed refresh before the copy, and
       the copy waits for an owed count of zero or below and for the channel
       to leave power-down (section 8.4). The refresh rule holds the restart
       that follows the copy.
     - ``refresh_overrun``, the ``stk_power`` test of ``make test-bank``
       (commits at POSTPONE_MAX 1 in both modes with the longest accepted
       T_XS, drain refreshes and PREA counted)
   * - P3
     - The per-bank rule charges T_RFC_PB once per interval, while the first
       REFPB of a round can wait T_RFC_PB by itself. T_RFC_PB 500 with
       T_REFI 2,600 is accepted and can pass POSTPONE_MAX + 1.
     - timing violation
     - The per-bank rule charges T_RFC_PB in every REFPB, as
       T_REFI >= 16 x (max(C + T_RREFD, T_RFC_PB + 8, T_CKE + T_XP) + 16),
       where the 8 clocks come from Q3 of section 6.
     - ``test-regs`` refresh-rule phases (T_RFC_PB 500 refused at 8,383 and
       at 2,600, accepted at 8,384)
   * - P4
     - The committed set that a REFRESH write is judged against was not
       defined while a commit is pending.
     - specification violation
     - The set captured at the last accepted COMMIT.TIMING (section 12.1).
     - ``test-regs`` refresh-rule phases, ``refresh_overrun``
   * - P5
     - The refresh rule refuses sets that keep their interval, because it
       adds the three precharge spacings and the refresh together.
     - specification violation
     - The specification states that the rule is deliberately conservative.
     - ``test-regs`` refresh-rule phases
   * - P6
     - A throttled tenant with 128 outstanding reads holds every read tracker
       of its port, so AR accepts nothing from any tenant.
     - target missed
     - None in the port, because AR is one in-order channel. Listed in the
       known issues.
     - ``tracker_hold``, which measures the AR wait of the other tenant and
       bounds it by the throttled tenant's token rate (known issues)
   * - P7
     - A read with a line admitted into a channel held in self-refresh by
       SR_REQ holds R of its port until software clears SR_REQ.
     - specification violation
     - Not built. Listed in the known issues.
     - ``self_refresh_hold``, which holds SR_REQ for two T_REFI with the
       other tenant's lines already read and measures its wait on R (known
       issues)
   * - P8
     - The specification said that a spare-cycle REFPB never takes the place
       of an ACT, while the row picker issues it whenever its registered row
       command is dropped, which a lower-ranked ACT could have used.
     - specification violation
     - The specification states the picker's rule (section 8.3).
     - ``test-sched`` phases ``refspare`` and ``refbusy``
   * - P9
     - The PHY model's pull-in count does not say how a partial T_REFI period
       or a per-bank credit is counted.
     - specification violation
     - The verification plan (section 3) counts refreshes in REFAB or REFPB
       credits of section 8.3, a part of a period earning nothing, and the
       PHY model checks that count.
     - ``pullin_zero_per_bank``, ``pullin_zero_all_bank``, and the pull-in
       cases of ``selftest``
   * - P10
     - Sections 6.6, 8.6 and 12.7 disagreed on the cycle in which the
       scheduling-policy fields of a COMMIT.QOS act.
     - specification violation
     - All three state cycle W + 2 for the registered policy fields.
     - ``qos_commit``
   * - P11
     - Power fields and IDLE_CLOSE were said to act in the cycle after their
       write, one cycle before the channel sees them.
     - specification violation
     - Section 12.9 states the added cycle.
     - ``pwr_down``, ``pwr_self``

6 Review of the commit drain and refresh rule
=============================================

The specification text of the commit drain, the extended refresh rule and the
MRS hold was read on its own and worked through in DRAM clocks (Q1 to Q8). Each
finding was then checked against the RTL. Where the RTL already did what the
text needed, only the specification changed. Two findings were faults of the
RTL or the rule (Q3 and Q5), and they were fixed. Section numbers are those
of the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Cover
   * - Q1
     - A credit that lands during power-down entry after the refreshes of
       entry was not said to hold PDE. With T_XS 4,095 at the condition 2
       edge and POSTPONE_MAX 1, PDE would issue with two refreshes owed and
       the count would reach 3 before the first REFAB.
     - timing violation
     - Specification only. ``stk_power`` already issues PDE and SRE only with
       no bank open and no refresh owed, and serves a credit that lands
       during entry first. Section 8.5 now states both.
     - ``stk_power`` test of ``make test-bank`` (no PDE or SRE with a
       refresh owed, credits landing during an entry counted and required).
       A copy whose entry issues PDE once the bus is quiet with a refresh
       owed fails it.
   * - Q2
     - A shadow write after an accepted COMMIT.TIMING and before a late
       channel's copy would reach that channel unchecked if the channel
       copied the shadow.
     - timing violation
     - Specification only. ``stk_regs`` captures the committed set at the
       accepted COMMIT and every channel copies that capture. Section 8.4
       now says so, and that the committed set after reset is the reset set.
     - ``timing_commit``
   * - Q3
     - Per-bank, T_RFC_PB 232 and T_REFI 3,968 (condition 1 met with
       equality). A credit can land in every copy window of the drain at a
       steady phase, so the copy is never made and the channel stops.
     - deadlock
     - The per-bank rule adds 8 clocks (two cycles of copy) to T_RFC_PB, so
       every credit period leaves a cycle for the copy. The set needs 4,096.
       The drain is unchanged and never refreshes ahead.
     - ``test-regs`` refresh-rule phases (3,968 and 4,095 refused, 4,096
       accepted), ``stk_power`` test of ``make test-bank`` (busy per-bank
       channel with commits of that set at 4,096, every commit applied
       within 4,000 cycles). The old rule fails the ``test-regs`` phases on
       a copy. The hang itself was not reproduced. The ``stk_power`` test
       run at 3,968 also applies every commit, because its drain issues each
       REFPB sooner than the 13 clocks the hang needs, so the fix rests on
       the worked case.
   * - Q4
     - The outcome of a second COMMIT.TIMING while TIMING_PENDING is set was
       not given.
     - specification violation
     - Specification only. The newer set replaces the committed set, a
       channel that has not copied copies only the newer set, one that has
       copied drains again, and TIMING_PENDING stays set until all have the
       last set (section 8.4).
     - ``commit_while_pending``, with the PHY model holding all three sets
       of the window. The ``stk_bank`` test of ``make test-bank`` re-requests
       a commit while one is pending, on one channel only.
   * - Q5
     - A commit that shortens T_REFI below the credit phase reached (5,000 of
       5,616, then 3,000) gave a credit at once and the next about 1,000
       clocks later, so the third credit came before two new intervals and
       the restart budget of the rule did not hold. The owed count was also
       defined without the self-refresh reset, and the per-bank credit clock
       only on average.
     - timing violation
     - ``stk_ref`` earns one credit in the first cycle of the new set and
       restarts the phase from zero. Section 8.3 defines the owed count with
       the self-refresh hold and gives the cycle of every credit.
     - ``stk_ref`` test of ``make test-bank`` (credit times after the
       shortening, failing on a copy of the old ``stk_ref``)
   * - Q6
     - SR_REQ or PD_EN set before INIT_START could send SRE before training
       or hold the MRS of init.
     - specification violation
     - Specification only. Entry is disabled and the idle counts stay at
       zero until STATUS.INIT_DONE is set (sections 8.5 and 11).
     - ``stk_power`` test of ``make test-bank`` (SR_REQ and PD_EN set for 200
       idle cycles before enable, no entry)
   * - Q7
     - The first cycle of the drain and the fate of the row command that the
       picker registered a cycle earlier were not given.
     - specification violation
     - Specification only. The pickers stop from cycle W + 3, and the row
       command registered in W + 2 is dropped and its entry stays queued
       (section 8.4).
     - Assertions ``a_hold_after_commit`` of ``stk_bank`` and
       ``a_no_issue_disabled`` of ``stk_sched`` (nothing issues under hold),
       run by ``make test-bank`` and ``make test-sched``
   * - Q8
     - Whether power-down entry starts again after a PDX for a refresh or a
       commit, with the idle count already past PD_IDLE, was not given.
       Read as an event, an idle channel would never re-enter.
     - specification violation
     - Specification only. The idle counts are levels and keep running in
       power-down, so entry starts again as soon as the channel is idle
       after the PDX (section 8.5).
     - ``stk_power`` test of ``make test-bank`` (hold checked every cycle
       against the model's own idle count)

7 Review of the admission settings and the staged row hit
=========================================================

The QoS register ranges were read against the admission rule of the Admission
Arbiter datasheet (section 3.2) for settings under which a requester is never
served, and one such case was run at the top level (A1). The staged row hit of
the channel scheduler, registered at enqueue to take the bank state off the
column command output, was worked through for every command that can change
the staged entry's bank in its enqueue cycle or while it is staged (A3). Section
numbers are those of the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Cover
   * - A1
     - Tenant 1 at TOKEN_RATE 0 with WORK_CONSERVING clear is never
       admissible once its bucket is empty, whatever STARVE_CAP says. Its
       next write waits at the head of the port's AW order, and every later
       write of the port waits behind it for good. A run with STARVE_CAP 64
       held the port's writes for 15,791 cycles until the settings were
       restored.
     - hang
     - A COMMIT.QOS is refused whole while the shadow set gives a tenant
       TOKEN_RATE 0 with WORK_CONSERVING clear (sections 6.2 and 12.1).
     - ``make test-regs`` (``test_qos_admission``, every tenant, also with
       TIMING and ERASURE in the same COMMIT), ``make test-top``
       (``starve_cap_progress``)
   * - A2
     - With STARVE_CAP 0, step 1 of admission is off. A work-conserving
       tenant without tokens, or the scrubber, behind tenants with tokens
       that keep a channel busy waits as long as they do, and a write of that
       tenant at the head of its port's AW order holds the port's later
       writes with it.
     - hang, bounded by the other tenants' traffic
     - STARVE_CAP is 1 to 65,535, and a write of 0 is illegal (sections 6.4
       and 12.7).
     - ``make test-regs`` (``test_starve_cap``, random QoS writes),
       ``make test-top`` (``starve_cap_progress``, ``apb_errors``)
   * - A3
     - The staged entry's hit must count every command of its enqueue cycle
       and of the cycle it is staged in: an ACT to its bank and row or
       another row, a PRE, a refresh PREA, a power-entry PREA, a column
       command with auto-precharge, a row command dropped by a commit hold,
       and reset while staged. A hit counted wrongly changes the
       auto-precharge bit of a column command to the same row.
     - data bus loss or extra activate
     - The hit is formed at enqueue from the request and the bank state,
       takes that cycle's commands by the rule of the entry hit bits and is
       registered with the stage. The assertion ``a_stage_hit_exact`` of
       ``stk_sched_entry`` compares it with the bank state in every cycle
       the stage is valid.
     - ``make test-sched`` (the 20 staged-hit cases, with the bank model's
       power-entry close), ``a_stage_hit_exact`` in ``make test-chan``,
       ``make test-top`` and ``make test-top-nat``

8 Review of the refresh-management unit
=======================================

The plan of the refresh-management unit was read against the requirements
before its RTL, and the findings H1 to H5 below were fixed in the plan. The
unit's datasheet was then read in the same way before the RTL was brought to
it, which gave the findings D1 to D8. Runs of ``make test-rfm`` are named by
their phase, and the proofs of ``make formal-rfm`` by their property.
Findings that fall on the controller's side of the unit are covered only
when the controllers instantiate it, and the cover column says so.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - Ref
     - Failing case
     - Severity
     - Fix
     - Cover
   * - H1
     - One request slot per channel, ended only by its command. An RFM of
       bank A waits for A to empty while a tenant keeps A busy, and bank B
       reaches RAA_MMT behind it and is never shown. An age-capped entry on
       B then reserves the channel's ACTs, and every row miss waits.
     - deadlock
     - One request per bank, held banks served first, and an age-capped
       entry on a held bank reserves no ACTs.
     - ``make formal-rfm`` (``a_held_shows_request``, ``a_raa_released``,
       ``a_hold_released``), ``make test-rfm`` (every phase, with stand-ins
       that serve held banks first). The channel side is not yet built.
   * - H2
     - Estimate set to 0 at its DRFM. Rows at 998 and 999 against a
       threshold of 1,000 evict each other, and one row takes about 90 % of
       the bank's ACTs with no DRFM.
     - bound fails
     - Estimates are never lowered. A progress count per entry starts at
       one when a row enters and is cleared by the row's DRFM.
     - ``make test-rfm`` (``eviction_loop``, row bound checked at every ACT)
   * - H3
     - Hold ended by the command. RAA_MMT lowered from 128 to 32 while a
       bank holds 100, and one RFM releases it at 68.
     - stack protocol violation
     - The hold is a level on the count or progress, and RAA_RFM_DEC of 0
       is refused.
     - ``make test-rfm`` (``lowered_levels``, ``refused_writes``),
       ``make formal-rfm`` (``a_hold``)
   * - H4
     - A tracking window of 64 refreshes against a victim refreshed once per
       8,192, so many clears fall between two refreshes of it. A controller
       reset is one more clear, and the stack keeps its count across it.
     - bound fails, protocol violation
     - The window is the refresh order's full window, from one register
       that the stack model uses. A reset counts as a clear, and init brings
       the stack's counts to zero.
     - ``make test-rfm`` (``window_clear``, ``reset_mid_traffic``). The
       controller's init is not yet built.
   * - H5
     - A per-row bound checked against a victim's sum. Radius 2 with four
       aggressors gives the victim about four times the row bound.
     - guarantee misstated
     - The victim bound is 2 x radius x the row bound.
     - ``make test-rfm`` (``radius_two``, ``double_sided``, ``many_sided``)
   * - D1
     - CTRL.ENABLE cleared at a count of 190 under a hammer. The hold drops
       and the third ACT finds the stack's count at its limit.
     - stack protocol violation
     - ENABLE gates only the tracker. The RAA request and hold stay on.
     - ``make test-rfm`` (``enable_toggle``, ``estimate_saturation``),
       ``make formal-rfm`` (``a_hold``, ``a_request``)
   * - D2
     - RAA_MMT raised to 1,000 and the bank hammered to it, then a reset.
       Init from the reset registers issues three RFMs and leaves the stack
       at 808, and the unit allows 1,000 more.
     - stack protocol violation
     - A stack limit RAA_STACK_LIMIT (1,024) in the unit package. RAA_MMT
       above it is refused, and init issues ceil(limit / RAA_RFM_DEC) RFMs
       per bank.
     - ``make test-rfm`` (``refused_writes``, ``reset_mid_traffic`` with
       the stack model keeping its counts). The controller's init is not yet
       built.
   * - D3
     - A TRACK_WINDOW write between two clears moves the victim's next
       refresh under the new order, and two clears fall in one interval
       with no reset.
     - bound fails
     - A TRACK_WINDOW write restarts every window and clears every table,
       and C counts two per reset or window write.
     - ``make test-rfm`` (``window_restart``), ``make formal-rfm``
       (``a_request``, with the restart free)
   * - D4
     - BLAST_RADIUS lowered from 2 to 1 with the aggressors at two rows
       already counted.
     - bound fails
     - BLAST_RADIUS is refused while ENABLE is set, and the disturbance uses
       the radius of each ACT and DRFM.
     - ``make test-rfm`` (``refused_writes``, ``level_writes``)
   * - D5
     - In the cycle of a DRFM, the candidate skipped only the table and took
       an RFM, which then stood ahead of the DRFM that the hold needed.
     - longer hold
     - No candidate in a cycle whose command is a DRFM to the bank. A held
       bank may show none for that one cycle.
     - ``make test-rfm`` (``drfm_none``), ``make formal-rfm``
       (``a_held_shows_request``)
   * - D6
     - Two rules for the hold: high while no ACT may issue, and no ACT after
       a held cycle. A lowered RAA_MMT gives a first held cycle in which the
       channel's registered ACT still issues.
     - ambiguous specification
     - The datasheet states one rule: no ACT in a cycle after a held cycle.
     - ``make test-rfm`` (stand-in channels keep the rule)
   * - D7
     - A row taking over an entry whose progress was at the threshold counted
       no DRFM trigger at TRACK_THRESHOLD 1.
     - count wrong
     - A row entering the table counts as having had progress 0.
     - ``make test-rfm`` (``threshold_one``)
   * - D8
     - Five channels put RAA_COUNT of channel 4 on HOLD of channel 0.
     - count wrong
     - The unit is limited to 4 channels, 16 banks and 8 tenants, checked
       at elaboration.
     - Elaboration assertion of ``stk_rfm``, run in every ``make test-rfm``
