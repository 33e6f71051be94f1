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
     - Not built yet: the error log comes with the scrubber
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
     - Not built yet: the throughput measurement comes with the scheduler
       policies
   * - R12
     - Writers fill the four-activate window and a latency-critical read waits
       behind them.
     - target missed
     - Latency-critical first in the row picker with one activate held free,
       and the tenant confined to its own banks in the isolation test.
     - Not built yet: the latency class
   * - R13
     - Latency histograms in a one-increment RAM drop most samples.
     - specification violation
     - Histograms in flops with multi-increment adders.
     - Not built yet: the counters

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
     - Still open. A per-line poison record outside the codeword is needed.
       Listed as a known issue.
     - None yet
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
     - Not built yet. The rule for the latency class and age caps must bound
       the latency-critical accesses that pass an age-capped entry.
     - Not built yet
   * - S6
     - Tenants that share a port share its per-channel queue, so a tenant
       without tokens blocks a latency-critical tenant behind it.
     - target missed
     - Not built yet. Per-tenant virtual output queues and reservations come
       with the token buckets and the latency class.
     - Not built yet

3 Ordering model
================

The ordering model (ordering_model.rst) found one more fault in the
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
