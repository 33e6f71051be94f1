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
targets, so they run and report without failing CI.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason
   * - Random 2:1 traffic reaches 57.2 % of the data bus
     - ``random_util`` measures 57.2 % on the lowest channel (target 60 %)
       with every access a row miss. The scheduler then keeps about 60 entries
       queued and one row command per cycle, so the row cycle and the activate
       spacing of the reference set, not the queue, bound it. It is a known
       failure of ``make test-top``.
   * - Tenants that share an AXI ID stall the port
     - A port holds an AR or AW while its ID has outstanding transactions of
       another tenant (interface specification, section 4.2). AXI accepts
       requests in order, so a master that picks IDs and tenants independently
       stalls often: ``random_util`` with IDs drawn from 16 for every tenant
       measured 16.9 %, with about 2.4 entries per channel queue. The test
       gives each tenant its own IDs.
   * - ``p3_pre_rowhit`` fails its own precondition
     - The test needs at least eight explicit precharges to reach the case of
       ordering-model variant P3. With the scheduler policies it sees five, so
       it stops without exercising the case. It is a known failure of
       ``make test-top`` until its stimulus is reworked.
   * - Native shares with writes miss 5 %
     - ``fair_share_short`` of ``make test-top-nat`` gives 35.17 / 30.41 /
       22.22 / 12.20 % for quanta 4:3:2:1 when half the requests are full
       writes, and ``fair_share`` over 200,000 cycles gave 35.56 / 30.62 /
       22.05 / 11.76 % on the previous core (reads alone give 39.70 / 30.07 / 20.10 /
       10.13 %). A port presents at most one write per cycle across all
       channels, so a tenant's writes wait at one channel's arbiter at a time.
   * - Bounded-wait proof undecided
     - The ``live`` task of dv/sched/stk_sched.sby (four entries, bound of 57
       cycles) was not decided by abc pdr in 30 minutes (frame 55, no
       counterexample), and smtbmc reached depth 13 in 5 minutes. It runs
       only by ``make formal-sched-live``, outside ``make formal``. The bound
       is tested in its oldest-entry form by ``make test-sched``.
   * - Surviving mutants m03, m11, m33, m37, m44
     - ``make mutants`` runs them and they survive their tests. m03 and m44
       move a loop bound one past the end of an array (stk_amap, the port's
       write merge) and are likely equivalent. m37 changes the reset value of
       a stk_power flag that is written at every power-state entry before it
       is read, and is likely equivalent. No eqy proof has been run for any
       of the three. m11 (stk_chan_rsp free-entry search) and m33 (the line
       count of a FIXED burst, used only for the per-tenant caps) need tests,
       because the cap tests allow a margin that hides the miscount. The
       requirements allow two waived survivors, so this is a miss.
   * - Writes of a stuck tenant stall the port's later writes
     - W beats follow AW order, so write bursts are split in AW order. A
       tenant whose writes are never admitted stops every later write of its
       port once its next write is the oldest one without lines. Reads are
       split per tenant and are not affected.
   * - A started read waits for its own next line
     - Once a read transaction has begun returning beats, R waits for its
       next line. If that line's tenant is throttled, R of the whole port
       waits with it.
   * - Simultaneous uncorrectable events
     - The error log takes one event per cycle. When several channels report
       uncorrectable, poison or missing-read-valid lines in one cycle, one is
       logged and the others are counted in ELOG_DROPS. Each is still counted
       per channel and raises its interrupt. A per-channel queue ahead of the
       arbiter is not built.
   * - Poison record capacity
     - Each channel records 16 poisoned lines. An overflow clears
       RECORD_COMPLETE until reset, so an eight-lane erasure commit is then
       refused until reset. A complete record needs either a scrub pass over
       all 2^15 rows (2^23 scrub requests per channel) or POISON_CTRL.CLEAN.
   * - Starvation caps serve throttled heads
     - A head that waits STARVE_CAP cycles is served whether or not its
       tenant has tokens. The leak is at most one line per head per
       STARVE_CAP cycles (Admission Arbiter Datasheet, section 5).
   * - Native per-tenant caps through credits
     - When a native port takes its tenant from the request field, the unused
       credits are limited by the smallest room among all eight tenants, so
       one tightly capped tenant throttles the port. A lowered cap applies to
       credits granted after COMMIT.QOS.
   * - Refresh overrun untested
     - The REFRESH_OVERRUN event cannot be reached without also firing the
       owed-refresh assertion of stk_ref, so tests only check that it stays
       low.
   * - Scrub pass without a result
     - The scrub walker waits for every result of a pass before counting it
       and has no time-out. A missing read-valid still returns a result, so
       this needs a lost tag, which the design does not produce.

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
   * - 360 MHz at the slow ASAP7 corner, whole design
     - Not measured
     - A hierarchical synthesis of the whole stk_axi (``make synth
       SYN_TOP=stk_axi SYNTH_HIERARCHICAL=1``) of the revision before the
       tenant, power and scrub changes, with the RAMs on register-file macros,
       was stopped by its 170-minute limit while ABC still mapped the
       scheduler modules, so no figure was produced. The units are timed
       alone (README).
       stk_port_axi has not been synthesized since its per-tenant queues.
   * - 360 MHz, 64-entry scheduler with the timing checker
     - -140.6 ps worst setup, +266.9 ps register to register,
       174,714 cells (``make synth SYN_TOP=stk_sched_syn
       SYN_F=dv/sched/syn/stk_sched_syn.f SYNTH_HIERARCHICAL=1``)
     - Two attempts: the first gave -728.1 ps on a serial activate-window
       count, which now has its own register stage. The remaining failing
       path is harness input to output (``enable_i`` to ``col_cmd_o``)
       under the 30 % port budgets of the SDC. The row select, which filters
       by level before its age pick, holds the worst register-to-register
       path. The 16-entry harness meets (+144.9 ps).
   * - Random 2:1 traffic at 60 % of the data bus
     - 57.2 % lowest channel, 57.7 % mean (``make test-top``, ``random_util``)
     - See section 1.
   * - Native shares within 5 %
     - See section 1
     - Met for reads alone, missed with half writes.
   * - Coverage of 90 % of lines and branches
     - Not measured
     - ``make coverage`` is not built.
   * - CI time of ten minutes for lint, elab and test
     - 22 minutes for lint, elab, formal and test together, 31 minutes with
       mutants (``.ci/run`` on a clean clone, 8 cores)
     - The decoders make large C++ models, and both top-level testbenches and
       several unit testbenches build them.

3 Features not yet built
========================

The features below are required and not yet built.

* ``make coverage``, ``make pnr`` and the gate-level check of the netlist.
* A per-channel queue for uncorrectable events ahead of the error-log
  arbiter.
