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

Findings R4 and R5 are covered by the decoder testbench and a later error-log
test, because the error log is not yet in the interface specification. R11 to
R13 are measured by the throughput, isolation and counter tests.

5 Running
=========

``make test-top`` builds the testbench into ``build/top`` and runs the CI set,
one or two seeds per test. ``make test-top-long`` adds more seeds, the all-bank
variant of ``r3_conflict`` and the per-bank and eight-period variants of
``r6_refresh_limit``. A run prints ``PASS`` or ``FAIL`` as
its last line and exits non-zero on failure. Logs are written to
``build/top/TEST.SEED.log``.

The plusargs of the binary are listed below.

=================== ==========================================================
Plusarg             Meaning
=================== ==========================================================
``+test=NAME``      Test to run (``smoke`` by default)
``+seed=N``         Seed of the testbench random source
``+txns=N``         Transactions per port in the random tests (300)
``+max_cycles=N``   Cycle limit of the run (400,000)
``+max_errors=N``   Errors before the run stops (20)
``+periods=N``      T_REFI periods of ``r6_refresh_limit`` (4)
``+window=N``       Measured cycles of ``r10_stream`` (6,000)
``+per_bank``       Per-bank refresh in ``r6_refresh_limit``
``+all_bank``       All-bank refresh in ``r3_conflict``
``+verbose``        Debug messages
=================== ==========================================================

6 Results
=========

The figures below were measured by ``make test-top`` (seed 1 of each test) on
the reference timing set.

=============================================== ============ ==========
Figure                                          Limit        Measured
=============================================== ============ ==========
Streaming-read data-bus utilization, lowest     85 %         91.0 %
channel (``r10_stream``)
Peak owed refreshes under a one-bank flood      2            1
with POSTPONE_MAX 1 (``r6_refresh_limit``)
=============================================== ============ ==========

Every run of the CI set passes at this revision. A run that fails later
stays in the set, is listed in the known issues (known_issues.rst) and is named
in ``TOP_KNOWN_FAIL`` (dv/top/unit.mk), which makes ``make test-top`` report it
as XFAIL and fail on any other failure.

Under ``+verilator+rand+reset+2`` Verilator gives class members and static
members random starting values. The stack model and the APB driver set their
members in their constructors, and the top sets the static members before use.
The other classes have not been checked for the same fault.
