.. ============================================================================
.. verification.rst
.. stk_axi top-level verification plan
.. ============================================================================

#####################################
Stikine-HBMC Top-Level Verification
#####################################

1 Testbench
===========

The top-level testbench drives ``stk_axi`` through its ports only. It is
written from the interface specification and holds its own models of the
memory, the PHY and the stack, so every expected value comes from the
testbench and none from the design. It is class-based SystemVerilog without a
methodology library and runs in Verilator with timing support.

One cycle engine calls every model in a fixed order. At the falling edge of
``clk_i`` the models drive their inputs to the design, and a quarter cycle
later they sample its outputs. A transfer is therefore taken exactly when the
sampled valid and ready are both high, and the models need no clocking blocks.

The parts of the testbench are listed below.

========================= ==================================================================
Part                      Role
========================= ==================================================================
``stk_tb_axi_master``     One per AXI port. Drives AW, W, AR and the B and R ready signals
                          with random gaps and backpressure. Checks per-ID order, RLAST,
                          contiguous beats and that a stalled B or R holds its value.
``stk_tb_traffic``        Random headers for a port: burst type and size, length within
                          the 4 KiB rule, ID, tenant in AxUSER, partial strobes, addresses
                          in a region of each tenant window and a few outside it.
``stk_tb_sb``             Transaction-level memory model and scoreboard (section 2).
``stk_tb_phy_stack``      Four channel models and the training handshake (section 3).
``stk_tb_rs``             RS(72,64) encoder and syndromes, written from the code definition.
``stk_tb_map``            Address map of the specification, forward and inverse.
``stk_tb_apb``            APB master with no wait states, and the bring-up sequence.
``stk_tb_env``            Cycle engine, reset, bring-up, watchdog and end-of-test checks.
========================= ==================================================================

2 Memory model and scoreboard
=============================

The model keeps one state per host line of a tenant: a settled value with a
mask of known bytes, a poison flag, and the writes whose place in the order is
not yet settled. A write of one line enters the model when its last W beat is
taken, because the specification admits a write line only once its data is
complete.

The order between two writes of one line is known when they come from one port
(AW order) or when the B of the first was taken before the second's data was
complete. Otherwise either order is allowed. A read taken on AR records, byte
by byte, the values it may return: those of every unsettled write that no
write with an earlier B hides, and the settled value where no such write
covers the byte. A write whose data completes while the read is outstanding
adds its bytes to the allowed set. This is the free-order rule of the
specification (section 5.2) applied per byte.

The response code of every beat is checked as follows.

============================================ =======================================
Line                                         Allowed RRESP
============================================ =======================================
Outside the tenant window                    DECERR only
Settled good value, no fault injected        OKAY only, with the allowed bytes
Uncorrectable or stored poisoned             SLVERR only
Partial write merged over a poisoned line    SLVERR only
Full write after a poisoned line             OKAY once the write's B was taken
Read-valid dropped by the PHY model          SLVERR allowed for that read
Written while a reset was asserted           Any value, either code
============================================ =======================================

BRESP is DECERR when any line of the burst lies outside the window, and OKAY
otherwise. A line written since the last quiet point (no transaction
outstanding and STATUS.IDLE set) becomes unknown at a reset, because an
admitted write may not have reached the stack. A line never written reads as
the codeword of a pattern derived from its cell, so reads of fresh lines are
checked as well, through the reference address map.

At the end of every test each settled line is read from the stack model,
through the reference map, and compared with the memory model. The stored word
must be a codeword of the reference code.

The scoreboard also counts, per tenant, the lines admitted since the last
reset (read lines at AR, write lines at B, lines outside the window left out)
and one latency sample per read, from its AR handshake to the handshake of its
last R beat. At the end of every test the tenant counters are snapshot over
APB and compared with these counts. The line counts must be equal. The
histograms must equal the scoreboard's samples sorted by the HIST_EDGE values
read back, under one constant offset of -1, 0 or +1 cycle, with or without the
reads that lay wholly outside their window. Those two choices are left open
because the specification does not name the edge at which a beat counts or
whether a DECERR read is sampled, and the matching variant is printed.

3 PHY and stack model
=====================

Each channel model stores codewords sparsely by bank group, bank, row and
column. It returns read data exactly RL cycles after each RD or RDA, with the
data of every write issued to that cell before the read, and takes write data
exactly WL cycles after each WR or WRA. Write data in any other cycle, or
missing write data, is an error. Every stored word must be a codeword or a
codeword with the poison pattern added. The testbench has its own encoder and
syndrome check for the code of the ECC specification (lane layout of section 2,
poison pattern of section 6.1), checked by the self-test against vectors
from galois and reedsolo. It never uses the design's encoder.

The model closes every bank and forgets its timing history when training
completes, because training resets the device. The stored data is kept across a
reset of the block, and a write cut by the reset leaves garbage in its cell.

The timing checker works on DRAM clocks (four per controller cycle, placed by
the slot field) and checks every rule of the timing register table (interface
specification, section 11.3) for every pair of commands, including pairs on the
two lanes of one cycle. It also checks bank state: ACT only to a closed bank,
column commands only to an open bank, REFPB, REFAB, MRS and SRE only to
precharged banks. An auto-precharge closes the bank for column commands at once
and counts as a PRE at its first legal clock. A violation names the rule and
both commands.

Refresh is checked per bank. The owed count is the number of T_REFI periods
since STATUS.INIT_DONE minus the refreshes issued, a REFAB counting for every
bank. It must never exceed POSTPONE_MAX + 1, and no bank may run more than
PULLIN_MAX refreshes ahead. INIT_DONE is polled back to back, so its cycle is
known within two cycles, and each bound is taken at the lenient end.

During a timing commit the checker holds the old and the new set. The channel
may apply the commit at any point between the COMMIT write and the clearing of
STATUS.TIMING_PENDING. Every command before that point must meet the old set
and every command after it the new set, so a command that meets only the old
set after one that meets only the new set is an error.

Spacings that the timing table does not list are not checked. These are PRE
to REFAB, REFPB to REFAB and ACT to REFPB of another bank. In per-bank mode
every bank must be refreshed once per T_REFI.

A PRE needs its bank open, so a PRE after an RDA or WRA of its bank, or to a
bank never opened, is an error. The power states are checked as listed below.

=============================== ===============================================
Command                         Check
=============================== ===============================================
PDE, SRE                        Every bank closed, T_RP after every precharge
                                (PREA and auto-precharge included) and T_RFC_PB
                                after every REFPB, as an REFPB to every bank
Any command in power-down       Only PDX
Any command in self-refresh     Only SRX
PDX                             In power-down, at least T_CKE after PDE
SRX                             In self-refresh, at least T_CKE and T_CKESR
                                after SRE
Any command after PDX or SRX    At least T_XP or T_XS later
=============================== ===============================================

PDE and SRE must also come at least max(RL, WL) + 1 cycles after the last
column command, and with at most one refresh owed, since the entry issues
every owed refresh first and one more interval may end while PDE or SRE waits
for its timing. Time in power-down counts toward owed refreshes, so a channel
must leave power-down to refresh. In self-refresh the device refreshes itself,
so the owed count restarts from zero at SRX with a new T_REFI interval
(interface specification, section 8.5).

The model attributes every data-bus cycle to the tenant that owns the cell,
from the tenants' confinement and row ranges, for the share measurements. It
can also record every RD and every write data word of chosen cells, which the
scrub race test uses to tell the scrub's write-back from the host write.

The model answers the training request after a programmed delay, or fails it,
or never answers. The request may fall unanswered only once the training
time-out has run out. After training it expects exactly the programmed MRS
table on every channel, each entry at least its WAIT after the previous one,
and no other command until the WAIT of the last entry has run out.

The model injects faults on command: garbage in given lanes, random symbol
errors in other lanes, a dropped read-valid and a read-valid where no read is
due. It can also corrupt a stored line.

4 Tests
=======

Every test is one run of the same binary, chosen by ``+test=NAME`` with a fixed
``+seed``. A watchdog fails a run that makes no AXI transfer for 20,000 cycles
with a transaction outstanding, and lists what was outstanding.

The tests are listed below.

======================= ================================================================ ==============
Test                    Stimulus and checks                                              Review finding
======================= ================================================================ ==============
``selftest``            Models without the design: RS vectors from galois, map round     None
                        trip, one broken rule per timing case, scripted scoreboard
                        cases. Each checker must flag its case.
``smoke``               One write and read, a fresh line, a partial write, a read        None
                        outside the window, an unmapped APB address.
``random``              Random traffic on all four ports, every burst type and size,     None
                        partial strobes, backpressure, AxUSER and register tenants.
``random_hot``          All four ports on 24 lines of one tenant, 40 % partial writes,   None
                        so the order rules and RMW atomicity decide most values.
``r1_busy_channel``     Three ports flood channel 0 with row misses, while port 0        R1
                        issues a read to channel 0 and then long bursts to channels 1
                        to 3. No hang, every read returns.
``r2_aw_before_w``      AW of eight writes without W data, then reads to the same        R2
                        channel, which must complete while W is held.
``r3_conflict``         Small windows, IDLE_CLOSE of 2, POSTPONE_MAX of 1 and per-bank   R3
                        refresh under random traffic, then row hits timed around the
                        idle-close of their row.
``r6_refresh_limit``    One tenant confined to one bank, four ports reading its open     R6
                        row for eight T_REFI, POSTPONE_MAX of 1.
``r7_read_valid``       Dropped and spurious read-valids, alone and under streaming      R7
                        reads. SLVERR on the dropped line only, PHY_ERROR bits,
                        IRQ_STATUS, ``irq_o`` and CNT_PHY_ERROR.
``r8_partial_poison``   Stored line made uncorrectable, read, partial write, read,       R8
                        full write, read. SLVERR, BRESP OKAY, poison stored, counters.
``r9_erasure_commit``   Streaming reads with lane 5 garbage and up to three random       R9
                        errors while the erasure mask is committed and removed.
                        No SLVERR, CNT_UNCORRECTABLE stays 0 and CNT_CORRECTED equals
                        the corrupted reads.
``r10_stream``          Four ports read 64-line bursts interleaved over four channels.   R10
                        Data-bus utilization of every channel against 85 %.
``erasure_errors``      Two erased lanes plus up to three random symbol errors under     None
                        random traffic with partial writes. CNT_CORRECTED must equal
                        the corrupted reads. Then a nine-lane commit is refused, and
                        eight erased garbage lanes give ERASURE_FULL while reads stay
                        correct.
``timing_commit``       T_RC 65 to 100 (with T_RAS, T_RCD_RD, T_FAW, T_RRD_L) and        None
                        back under traffic, checked by the commit rule of section 3.
``reset_mid``           Reset with traffic in flight, then an APB read, an AR and an     None
                        AW from the first cycle after release; reset during training;
                        old data still readable.
``init_fail``           Training error and training time-out give INIT_FAIL, the         None
                        interrupt and closed ports, then a good bring-up.
``map_rules``           A MAP write with a request outstanding and a misaligned window   None
                        base are refused. Overlapping rows set MAP_CONFLICT and the
                        ports accept nothing until it clears.
``random_init``         ``random`` from random initial state                             None
                        (``+verilator+rand+reset+2``).
======================= ================================================================ ==============

The ordering-model counterexamples (Ordering Model Datasheet, section 6) have
the tests below. The cycle of an internal event cannot be forced from the
ports, so each test sweeps its request timing across the window in which the
counterexample happens and checks the outcome of every iteration.

============================== ========================================================== =========
Test                           Stimulus and checks                                        Variant
============================== ========================================================== =========
``m1_slot_order``              Ports 1 to 3 flood channel 0. Port 0 sends ten rounds of   M1
                               one 4-line read of ID 5 to channel 0 and twelve 16-line
                               bursts of IDs 5 and 6 to channels 1 to 3. More than 128
                               lines of port 0 must wait at once, and reads of one ID
                               complete in AR order.
``m2_scrub_race``              One symbol error in a line of row 3, scrubbed on row 3     M2
                               alone. When the PHY model sees the scrub's RD, a port
                               writes the line after 0 to 23 cycles. No write of other
                               data may follow the host write in the stack, a later read
                               returns the host data, and at least one iteration must
                               accept the host write before the scrub's write-back.
``m3_partial_uncorrectable``   Nine symbol errors in a line, a one-byte write, a read.    M3
                               BRESP OKAY, poison stored, SLVERR, and the log holds one
                               uncorrectable and one poison entry at the line's address.
``m4_b_after_admission``       Ports 2 and 3 flood channel 0. Port 0 writes two lines of  M4
                               one row of channel 0, and port 1 reads the second line as
                               soon as B is taken. The read returns the new data.
``m5_rmw_then_read``           Background floods. One-byte writes, each followed after B  M5
                               by a read of the line from another port, which returns
                               the merged line.
``p1_release_compare``         A write of a line, a read of it after 0 to 47 cycles, a    P1
                               second write (a third of them partial) and read, then a
                               read after all B. Every read completes with allowed data.
``p2_rowhit_enqueue``          A read of row R, a read of R after 0 to 39 cycles, a miss  P2
                               to row R + 1 of the same bank and a hit to it after 0 to
                               39 cycles. No column command to a closed row.
``p3_pre_rowhit``              IDLE_CLOSE 2, per-bank refresh with POSTPONE_MAX 1, for    P3
                               six T_REFI. Every port keeps up to four requests queued
                               to one bank per channel: reads of 1 to 16 lines of row 0,
                               a miss to row 1 in one of ten, and 30 % single-line
                               writes (half partial). No column command to a closed bank,
                               and at least 8 explicit PRE must be seen.
``p4_pre_after_rda``           As ``p3_pre_rowhit`` with IDLE_CLOSE 1, reads of 1 to 4    P4
                               lines only, two queued per port and frequent gaps, so the
                               last hit of a burst issues with auto-precharge next to
                               refresh and conflict precharges. No PRE to a precharged
                               bank, no ACT to an open bank, at least 8 explicit PRE.
============================== ========================================================== =========

The measured targets of the requirements have the runs below. Each prints its
figure and fails when the figure misses the target.

==================== ================================================================ ==============
Test                 Stimulus and figure                                              Review finding
==================== ================================================================ ==============
``fair_share``       Tenants 0 to 3 on ports 0 to 3 (PORT_CFG), quanta 4:3:2:1, all   None
                     confined to channel 0 so that its arbiter rather than the
                     ports' response slots limits them, reads and writes of
                     16-line bursts always queued, per-bank refresh. Each tenant's
                     share of the data-bus cycles over 200,000 cycles
                     (``+window``) must lie within 5 % of its share (38 to 42 %,
                     28.5 to 31.5 %, 19 to 21 %, 9.5 to 10.5 %), and no port may
                     run out of queued requests.
``lc_isolation``     Tenant 0 latency-critical, in bank groups 0 and 1 of every       R12
                     channel. Tenants 1 to 3 in bank groups 2 and 3 write full lines
                     to random rows. 3,000 single-line reads of tenant 0 with the
                     writers idle, then 3,000 with them running, per-bank refresh.
                     The 99th-percentile latency may rise by at most 20 %.
``random_util``      Single-line reads and writes, two to one, at random lines of     R11
                     eight 2^18-line windows over every bank and channel, per-bank
                     refresh. Lowest channel data-bus utilization over 20,000
                     cycles at least 60 %.
``r10_stream``       Streaming reads (above), at least 85 %.                          R10
==================== ================================================================ ==============

The power, scrub, QoS and counter features have the tests below.

==================== ================================================================ ==============
Test                 Stimulus and checks                                              Review finding
==================== ================================================================ ==============
``pwr_down``         PD_EN with PD_IDLE 32. Every channel enters power-down when      None
                     idle (POWER_STATUS 0x0F) and refreshes over four T_REFI. Then
                     requests after idle gaps swept across the entry, pairs of
                     requests right after PDE and within T_XP of the first, and
                     bursts of random traffic with idle gaps.
``pwr_self``         SR_EN with SR_IDLE 600. Every channel ends in self-refresh       None
                     (POWER_STATUS 0xF0) and stays there for ten T_REFI. Requests
                     around the entry and within T_XS of the first, data kept, then
                     SR_REQ held for three T_REFI and released.
``scrub_correct``    Up to four symbol errors in 16 lines of row 5, each at its own   None
                     position of the walk, one scrub pass of row 5. Each line is a
                     clean codeword of its data in the stack, each is a corrected
                     scrub entry of the log or a counted drop, SCRUB_PASS is set,
                     and host reads see OKAY with no rise of CNT_CORRECTED.
``r5_elog``          Lane 5 erased and garbage on every channel under streaming       R5
                     reads: CNT_CORRECTED equals the corrupted lines and the log
                     stays empty. One uncorrectable line on channel 2: the log
                     holds exactly it. Then up to three errors outside the erased
                     lane on every read of channel 0: the log holds 32 entries,
                     ELOG_DROPS equals the events past 32, LOG_OVERFLOW is set, a
                     write clears ELOG_DROPS.
``erasure8_refused`` POISON_STATUS clear after reset, an eight-lane COMMIT.ERASURE    S3
                     refused, a seven-lane one taken, a commit naming a seven-lane
                     and an eight-lane channel refused whole, seven garbage lanes
                     read good.
``poison_record``    A poisoned line, a scrub pass over all 2^15 rows until           S3
                     RECORD_COMPLETE, then eight erased garbage lanes: a read
                     returns SLVERR and a one-byte write keeps the line poisoned.
``qos_commit``       Tenants 0 and 1 saturate channel 0 at quanta 1:1, then 3:1 is    None
                     committed under traffic. QUANTUM reads the shadow before the
                     commit, an illegal value is refused, and the shares are 50/50
                     and then 75/25, each within 5 %.
``qos_regs``         Reset values of the QoS page, the illegal values of every        None
                     field refused with the shadow unchanged, edge values committed
                     under traffic.
``qos_entry_cap``    Tenant 0 with ENTRY_CAP 4 floods one bank of channel 0 next to   None
                     tenant 1. Its admitted read lines (RD_LINES snapshot) less the
                     RD commands the PHY model has seen may never exceed the cap by
                     more than 2, and must reach the cap less 1.
``lc_throttled``     Tenant 1 with TOKEN_RATE 1 and TOKEN_DEPTH 1, not work-          S6
                     conserving, 32 reads queued on port 0. Tenant 0 latency-
                     critical on the same port and channel, per-bank refresh:
                     each read within its idle worst latency plus 35 cycles (the
                     admission bound R + P - 2 of a latency-class head) plus one
                     per-bank refresh (58 cycles).
``lc_row_bound``     Tenant 0 latency-critical opens a new row of bank 0 of channel   S5
                     0 every 16 cycles. Each read of tenant 1 to that bank returns
                     within the scheduler's bound W = C_max + 3 + Q S, plus
                     ceil(T_RFC_PB / 4) + S for every per-bank refresh in that
                     time, plus 64 cycles for port, admission and read return.
``r13_counters``     All ports read with RREADY always high, 85 % reads. Counters     R13
                     are snapshot and cleared under traffic, and that snapshot plus
                     the final one must equal the scoreboard's counts.
==================== ================================================================ ==============

The bounds of ``lc_throttled`` and ``lc_row_bound`` come from the Admission
Arbiter datasheet (section 5) and the Channel Scheduler datasheet (section
8.4). The refresh and pipeline allowances added to them are the testbench's
own.

Finding R4 is covered by the decoder testbench.

5 Running
=========

``make test-top`` builds the testbench into ``build/top`` and runs the CI set,
one or two seeds per test. ``make test-top-long`` adds more seeds, the all-bank
variant of ``r3_conflict``, the per-bank and eight-period variants of
``r6_refresh_limit`` and ``fair_share`` over 200,000 cycles, which takes longer
than two minutes. ``make test-top-pending`` runs ``TOP_PENDING_RUNS``, which
holds ``poison_record``, whose whole scrub pass takes about 8.4 million
cycles. A run prints ``PASS`` or ``FAIL`` as its last line and exits non-zero on
failure. Logs are written to ``build/top/TEST.SEED.log``.

Every run ends by reading the tenant line counters and latency histograms
over APB and comparing them with the scoreboard's own counts. The scoreboard
counts one line request for every run of consecutive beats in one line, as
the specification splits bursts (section 4.1). ``TOP_COUNTER_CHECK=0`` skips
the comparison, and each log then says so.

The plusargs of the binary are listed below.

===================== ==========================================================
Plusarg               Meaning
===================== ==========================================================
``+test=NAME``        Test to run (``smoke`` by default)
``+seed=N``           Seed of the testbench random source
``+txns=N``           Transactions per port in the random tests (300)
``+max_cycles=N``     Cycle limit of the run (400,000)
``+max_errors=N``     Errors before the run stops (20)
``+periods=N``        T_REFI periods of ``r6_refresh_limit`` (4)
``+window=N``         Measured cycles of ``r10_stream`` (6,000), ``random_util``
                      (20,000), ``fair_share`` (200,000) and ``qos_commit``
                      (15,000 per phase)
``+per_bank``         Per-bank refresh in ``r6_refresh_limit``
``+lc_reads=N``       Reads per phase of ``lc_isolation`` (3,000)
``+no_counter_check`` Skip the end-of-test counter comparison
``+all_bank``         All-bank refresh in ``r3_conflict``
``+verbose``          Debug messages
===================== ==========================================================

6 Results
=========

The figures below were measured on the reference timing set, seed 1 of each
run, against the integrated RTL of this revision. Those marked long come from
``make test-top-long``.

=============================================== ============== ====================
Figure                                          Limit          Measured
=============================================== ============== ====================
Streaming-read data-bus utilization, lowest     85 %           93.7 %
channel (``r10_stream``)
Shares at quanta 4:3:2:1 over 200,000 cycles    within 5 % of  40.00, 30.00, 20.00,
(``fair_share``, long)                          each share     10.00 %
Shares at quanta 1:1, then 3:1 after a commit   within 5 % of  50.04 / 49.96 %,
under traffic (``qos_commit``)                  each share     75.00 / 25.00 %
p99 read latency rise of the latency tenant     20 %           82 to 91 cycles,
(``lc_isolation``)                                             11.0 %
Random 2:1 traffic, lowest channel over         60 %           57.2 %, missed
20,000 cycles (``random_util``)
=============================================== ============== ====================

With the four tenants of ``fair_share`` spread over channels 0 and 1 instead
of channel 0 alone, tenant 0 received 37.3 %, tenant 2 21.5 % and tenant 3
11.2 % over 200,000 cycles on the previous revision. Each port then holds its
128 response slots for thousands of cycles, so the port rather than the
arbiter limits the tenant of the largest share. That run is not part of any
target.

Runs that fail at this revision are named in ``TOP_KNOWN_FAIL``
(dv/top/unit.mk) and listed in the known issues (known_issues.rst).
``make test-top`` reports them as XFAIL and fails on any other failure.

Under ``+verilator+rand+reset+2`` Verilator gives class members and static
members random starting values. The stack model and the APB driver set their
members in their constructors, and the top sets the static members before use.
The other classes have not been checked for the same fault.

7 stk_nat testbench
===================

7.1 Structure
-------------

The ``stk_nat`` testbench (dv/top_nat) drives the eight native ports, the APB
port and the PHY interface of ``stk_nat`` and nothing else. It includes the
random source, RS(72,64) model, register offsets and bring-up configuration,
reference map, PHY and stack model and APB driver of the ``stk_axi``
testbench unchanged, so the timing, refresh, codeword and stored-data checks of
section 3 apply to ``stk_nat`` as well. The cycle engine is the one of
section 1. The native parts are listed below.

========================= ==================================================================
Part                      Role
========================= ==================================================================
``stk_nat_tb_master``     One per port. Counts read, write and response credits, sends a
                          request only against an unused credit of its kind, picks a random
                          tag that no outstanding request of that kind holds, and grants
                          response credits at a random rate, holding from 1 to 255.
``stk_nat_tb_traffic``    Random requests: read or write, tenant in the request field or
                          from PORT_CFG, partial and empty strobes, lines in a region of
                          the tenant window and a few outside it.
``stk_nat_tb_sb``         Native line model and response checks (section 7.2).
``stk_nat_tb_env``        Reset, bring-up, port opening checks, watchdog, quiet points and
                          the end-of-test stack comparison.
========================= ==================================================================

7.2 Native scoreboard
---------------------

The line model is that of section 2 with the native order of the interface
specification (section 6.5). Requests of one port to one line of one tenant
are ordered by their send cycle. A request sent after another port's write
response was delivered follows that write. Every other pair is free, so a read
accepts, byte by byte, the data of any write not yet ordered before it,
including writes of other ports sent while it is outstanding. A write enters
the model when it is sent and is settled once its response is delivered and its
order against every other open write of the line is known.

Every response is checked as listed below.

============================================ =======================================
Request                                      Expected response
============================================ =======================================
Line outside its tenant window or in a       ``NAT_DECERR``, data zero
disabled window
Write in the window                          ``NAT_OK``, data zero
Read of a good line                          ``NAT_OK`` with allowed bytes only
Read of a line stored uncorrectable or       ``NAT_POISON``
poisoned, no full write ordered before it
Read whose read-valid the PHY model dropped  ``NAT_POISON`` allowed
============================================ =======================================

The agents also check the rules below.

* A response names the kind and tag of exactly one outstanding request, so
  every request is answered once, and none is left at the end of a test.
* Every response uses a response credit granted at least two cycles earlier.
* Unused credits of a kind plus outstanding requests of that kind never exceed
  128 reads or 64 writes, and at every quiet point each port holds 128 read and
  64 write credits again.
* No credit or response is seen while ``rst_ni`` is low or in the two cycles
  after it rises. The first credit of every port comes after the last STATUS
  poll that showed the port closed plus one cycle and no later than the cycle
  after the first poll that showed it open, and the first 128 read and 64 write
  credits come in consecutive cycles.

7.3 Tests
---------

Every run is one binary chosen by ``+test=NAME`` and ``+seed``. A watchdog fails
a run that sends no request and receives no response for 20,000 cycles with a
request open, and every run has a cycle limit. The tests are listed below.

===================== ================================================================
Test                  Stimulus and checks
===================== ================================================================
``smoke``             Writes and reads with the tenant from the request and from
                      PORT_CFG, a fresh line, a partial and an empty-strobe write,
                      a read and a write outside the window, an unmapped APB address.
``random``            Random traffic on all eight ports (``+txns``, 1,000 each),
                      random tags from ranges of 8 to 256, request gaps, response
                      credits withheld at random.
``order``             One port sends read, write, read, partial write, read, write,
                      read to one line back to back, and each read must return
                      exactly the value its position gives. A read of another port
                      sent 0 to 7 cycles after a write response must return that
                      write. Then all eight ports on 16 lines with 40 % partial
                      writes.
``poison``            A line made uncorrectable in the stack: ``NAT_POISON``, a
                      partial write answered ``NAT_OK`` and stored poisoned,
                      ``NAT_POISON`` again, counters and IRQ_STATUS, then a full
                      write makes it good. Three symbol errors are corrected. A
                      dropped read-valid gives ``NAT_POISON`` for that read only and
                      sets PHY_ERROR. Random traffic with errors on channel 2.
``decerr``            Requests below and above every window and in a disabled one,
                      back to back from all ports: ``NAT_DECERR`` and no column
                      command. Writes outside a window alias filled lines, which
                      must keep their data.
``reset_mid``         Reset with traffic in flight, then reset during training. An
                      APB read of ID starts in the first cycle after ``rst_ni``
                      rises. A response credit in the first cycle out of reset
                      must count and one two cycles earlier must not. Requests
                      waiting at three ports are sent in the very cycle of the
                      first credit. Data written before the reset stays readable.
``random_init``       ``random`` from random initial state
                      (``+verilator+rand+reset+2``, 500 requests per port).
``fair_share``        Tenants 0 to 3 at quanta 4:3:2:1, each on two ports, every
                      port offering a request in every cycle, half of them full
                      writes (``+write_percent``). Each tenant's share of the
                      data-bus cycles over 200,000 cycles (``+window``) must lie
                      within 5 % of its share. ``fair_share_short`` runs it over
                      20,000 cycles, and ``fair_share_read`` and
                      ``fair_share_read_short`` send reads only.
===================== ================================================================

7.4 Running and results
-----------------------

``make test-top-nat`` builds the testbench from rtl/stk_nat.f into
``build/top_nat`` and runs the CI set. ``make test-top-nat-long`` adds more
seeds and the 200,000-cycle share runs, which take about four minutes each.
``TOP_NAT_PENDING_RUNS`` in dv/top_nat/unit.mk lists runs of features not yet
in the RTL (none at this revision) and ``TOP_NAT_KNOWN_FAIL`` the runs that
fail. A run prints ``PASS`` or ``FAIL`` as its last line and exits non-zero on
failure.

``fair_share_short`` and ``fair_share`` fail at this revision and are listed in
``TOP_NAT_KNOWN_FAIL``. The shares measured on seed 1 are listed below.

================================ =================================== ==========
Run                              Shares of tenants 0 to 3 (%)        Limit
================================ =================================== ==========
``fair_share``, half writes,     35.56, 30.62, 22.05, 11.76          Missed
200,000 cycles
``fair_share_read``, reads only, 39.70, 30.07, 20.10, 10.13          Met
200,000 cycles
================================ =================================== ==========

The following are not checked by this testbench: the per-tenant caps of
PORT_CAP through the credits, requests sent against credits held while the
port closes on a map write, the tenant counters and latency samples of native
reads, and training failure with native ports.
