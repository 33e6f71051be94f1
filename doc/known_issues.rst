.. ============================================================================
.. known_issues.rst
.. Open faults, missed targets and features not yet built
.. ============================================================================

##########################
Stikine-HBMC Known Issues
##########################

1 Open faults
=============

The faults below are known at this revision. Each has a test or a reason, and
the failing tests stay in the suite.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason
   * - Poison at eight erasures
     - With eight erased lanes every received word solves, so a partial write
       to a poisoned line, or an RMW read that lost its read-valid, can store
       the merged line as good. STATUS.ERASURE_FULL and the interrupt report
       the state but do not prevent it. A per-line poison record outside the
       codeword is needed.
   * - Surviving mutants m03, m11, m14, m15, m18, m23, m30
     - ``make mutants`` runs them and they survive their unit tests. m14 and
       m30 (idle-close count and the column mask of a registered PRE in
       stk_sched) need directed tests, because the auto-precharge rule makes
       those paths rare. m03, m15, m18 and m23 move a loop bound one past the
       end of an array and are likely equivalent, but no eqy proof has been
       run. m11 (stk_chan_rsp free-entry search) needs a test or a proof.
   * - Ordering model counterexamples
     - The directed top-level tests for the model variants M1 to M5 and P1 to
       P4 are not written yet. Section 6 of the ordering model document gives
       the stimulus and expected outcome of each. P5 is covered by the
       ``rmwslot`` phase of ``make test-sched``.
   * - Scheduler column mask coverage
     - The mask that keeps the column picker off the bank of a registered PRE
       or REFPB is exercised almost only together with urgent refresh, which
       blocks the bank anyway. Only the RTL assertion would catch its loss.
   * - Bounded starvation
     - Not proved or tested, because age caps are not built.

2 Missed or unmeasured targets
==============================

Each target of the requirements that is not met or not yet measured is listed
below with its best figure.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Target
     - Best figure
     - Reason
   * - 360 MHz at the slow ASAP7 corner, whole design
     - Not measured
     - Units meet 2.78 ns before placement (stk_ecc_dec +1,047 ps, stk_ecc_enc
       +1,368 ps, stk_qos +341 ps, stk_regs +298 ps, stk_port_axi +670 ps with
       a RAM stand-in, stk_sched with stk_bank at 16 entries +130 ps, each by
       ``make synth``). The 64-entry scheduler did not finish synthesis within
       50 minutes. stk_bank alone takes about 1.41 ns from its registers to
       readiness, more than the budget it was given in the loop. No placement
       or routing was run (``make pnr`` is not built).
   * - RAM macros
     - Not built
     - stk_ram_1r1w does not yet map to the ASAP7 fakeram and fakeregfile
       macros, so units with RAMs above 4,096 bits synthesize only with a
       stand-in.
   * - Fair shares within 5 % over 200,000 cycles
     - Unit level only
     - ``make test-qos`` gives exactly 40/30/20/10 % at the arbiter over
       20,000 cycles. The top-level measurement is not built.
   * - Latency-critical p99 rise of at most 20 %
     - Not measured
     - The latency class is not built.
   * - Streaming reads at 85 % of the data bus
     - 91.0 % (``make test-top``, ``r10_stream``)
     - Met. Listed here only because it is measured on one seed.
   * - Random 2:1 traffic at 60 % of the data bus
     - Not measured
     - Needs write batching. Note that at the reference set four times T_RRD_S
       (24 DRAM clocks) exceeds T_FAW (22), so all-miss traffic is capped near
       66.7 % by T_RRD_S rather than 72.7 % by T_FAW.
   * - ECC pipeline at most 12 cycles
     - 8 cycles (``make test-ecc``)
     - Met.
   * - Coverage of 90 % of lines and branches
     - Not measured
     - The coverage target is not built.
   * - CI time of ten minutes for lint, elab and test
     - 9.5 minutes for lint, elab and test, 14 minutes with formal and
       mutants (``.ci/run`` on a clean clone, 8 cores)
     - The decoder makes large C++ models, and every testbench that holds it
       builds it again. On fewer cores the time grows.

3 Features not yet built
========================

The features below are required and not yet built. Their registers are absent
from the register map until they are.

* The stk_nat top and its native port.
* Token buckets, the latency-critical class with its bounded wait, starvation
  caps and queue reservations. The rule that bounds latency-critical accesses
  passing an age-capped entry is part of that work. Tenants that share a port
  also share its per-channel queue until per-tenant queues are built.
* Write batching on watermarks.
* Power-down and self-refresh entry and exit.
* The patrol scrubber, the error log and its four-to-one arbiter.
* Per-tenant bandwidth counters and latency histograms.
* ``make coverage``, ``make pnr`` and the gate-level check of the netlist.
