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
                          Queued transfers run back to back with PSEL held high. In every
                          cycle PREADY must be low while the block is in reset, and
                          PSLVERR low outside an access phase.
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
admitted write may not have reached the stack. So does a line whose writes
the order rules leave unordered (writes of two ports, each with its data in
before the other's B), because the stack holds one of them and the
scoreboard has not learned which. A line never written reads as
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
bank. It must never exceed POSTPONE_MAX + 1. INIT_DONE is polled back to back,
so its cycle is known within two cycles, and each bound is taken at the
lenient end. A read returns STATUS as it stood in its setup phase (interface
specification, section 2.1), so the window runs from the setup phase of the
last poll that saw INIT_DONE clear to the setup phase of the first that saw it
set. A refresh issued after the early end of that window counts in the new
interval, even when it is seen before the poll completes. Every check in this
plan that times an event against a register read takes the read's setup phase
as the cycle of the value.

The pull-in check counts refreshes in the unit of the refresh mode, one REFAB
in all-bank mode and one REFPB of any bank in per-bank mode, against credits
earned as the interface specification defines them (section 8.3). A phase
gains 4 DRAM clocks per cycle in all-bank mode and 64 in per-bank mode, a
credit is earned in the cycle in which the phase reaches T_REFI, and the
remainder is kept. Part of a period therefore earns nothing, and in per-bank
mode a credit is one REFPB, earned every T_REFI / 16. The refreshes issued
since the interval started may never exceed the credits by more than
PULLIN_MAX, so with PULLIN_MAX 0 no refresh may issue before its credit. The
phase starts at the early end of the INIT_DONE window, or three cycles before
SRX, and counts one cycle ahead. It stops in self-refresh, and while a commit
window is open it uses the shortest T_REFI of the sets the channel can still
be in. Each doubt thus favours the design by at most four cycles of phase.
Which bank a REFPB goes to is not part of this check.
A test may set ``overrun_expected`` to leave out the POSTPONE_MAX check while
it records the peak. No test of this revision does, because no set that the
refresh rule accepts may pass the limit.

In per-bank mode the model also counts REFPB commands. It credits one REFPB for
every T_REFI / 16 DRAM clocks since INIT_DONE, and in every cycle the credits
less the REFPBs issued may exceed POSTPONE_MAX + 1 by at most one. The one
REFPB of slack is allowed because only the average rate is specified.

During a timing commit the checker holds the set in force and the set of
every COMMIT.TIMING accepted since, in commit order, so a second commit
accepted while TIMING_PENDING is set adds a third set. Each channel copies at
a point of its own between the first COMMIT write and the clearing of
STATUS.TIMING_PENDING, and a channel that has not copied the first set when
the second is accepted copies only the second (interface specification,
section 8.4). The checker keeps for each channel the newest set that its
commands so far have shown it to be in. A command must meet that set or a
newer one, and when it meets only a newer one the channel is in that set
from then on. A command that meets only an older set is an error, and so is
one that meets none. Every command after the setup phase of the read that
shows TIMING_PENDING clear must meet the last set, and from then on only the
last set is in force. A set that is stricter than another in every spacing shows no sign
of its copy, and the checker cannot tell whether a channel copied the first
set before or after the second COMMIT was accepted.

Spacings that the timing table does not list are not checked. These are PRE
to REFAB, REFPB to REFAB and ACT to REFPB of another bank.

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
scrub race test uses to tell the scrub's write-back from the host write. For
the same cells it logs every column command at its command cycle, so the
poison record race test can place a WR between an RD and its read data.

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
``write_trackers_full`` Port 0 takes 64 single-line writes with W held, and the 65th     None
                        AW must stay refused for 2,000 cycles with no B. Once W runs,
                        its beats must be taken while that AW waits, and the AW only
                        after a held write has its data and within 16 cycles of the
                        first B. Then 70 writes with BREADY low: 64 to 66 AWs and
                        all their W beats taken, B presented, AW then refused. Every
                        write ends with one OKAY B and reads back its data.
``r3_conflict``         Small windows, IDLE_CLOSE of 2, POSTPONE_MAX of 1 and per-bank   R3
                        refresh under random traffic, then row hits timed around the
                        idle-close of their row.
``r6_refresh_limit``    One tenant confined to one bank, four ports reading its open     R6
                        row in 16-line bursts for four T_REFI, POSTPONE_MAX of 1. The
                        owed count of channel 0 must reach the limit and never pass
                        it, and the tenant must complete a burst at least every
                        (T_WR2PRE + T_RP + T_RFC + T_RCD_RD) / 4 + 256 cycles.
``refresh_overrun``     Refresh rule of the interface specification (section 8.3).       None
                        Before init, T_REFI 256 in all-bank mode and one below each
                        rule are refused at COMMIT with TIMING_PENDING clear and the
                        shadow kept, and a per-bank REFRESH write over the reference
                        set is taken. T_REFI at the all-bank edge (623) holds the owed
                        count within POSTPONE_MAX + 1 under a row flood, and a set
                        that breaks the rule is refused under traffic with no REFAB
                        faster than the committed T_REFI. Commits of T_XS 4,095 and
                        1,128 at that T_REFI are refused, and the longest accepted
                        T_XS (1,127) is committed four times under the flood. The
                        owed count stays within POSTPONE_MAX + 1, REFRESH_OVERRUN
                        and ``irq_o`` stay clear, and the bit is clear after a
                        reset. The interrupt itself is checked by ``make
                        test-regs``.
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
``reset_apb_mid``       AXI traffic and APB shadow writes, reset between the setup and   None
                        access phase of an APB write, then an APB write of IRQ_ENABLE,
                        an AR and an AW from the first cycle after release. The write
                        completes without PSLVERR and takes effect, the QUANTUM shadows
                        and STATUS read their reset values, ``irq_o`` is low, and the
                        AXI requests complete after init.
``reset_first_cycle``   Twelve resets under traffic, each with an APB read or write       None
                        starting from three cycles before rst_ni rises to two after.
                        An access started before the block leaves reset completes
                        exactly two cycles after the rise, a later one with no wait
                        state, and the written value takes effect. An AR and an AW
                        presented from the first cycle after the rise are taken no
                        later than the STATUS read that first shows INIT_DONE. Then a
                        one-cycle reset with every R and B stalled and ``irq_o`` high:
                        ``irq_o`` low in reset, IRQ, PHY_ERROR and STATUS at reset
                        values, old data readable.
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
``p3_pre_rowhit``              IDLE_CLOSE 6, per-bank refresh with POSTPONE_MAX 1,        P3
                               AGE_CAP_RD 96, AGE_CAP_WR 128, WR_BATCH 4/1/1, for six
                               T_REFI. Scrub of row 0 every 40 cycles, whose reads carry
                               no auto-precharge. For every RD without auto-precharge
                               to row 0 seen at the PHY, a read of that row and bank
                               after 0 to 15 cycles. Background reads of 1 to 16 lines
                               and 30 % single-line writes (half partial) to row 0 of
                               every bank, a miss to row 1 in one of ten. No column
                               command to a closed bank. At least 8 explicit PRE, and
                               at least 8 whose row the next ACT of the bank opens again
                               within 64 cycles.
``p4_pre_after_rda``           As ``p3_pre_rowhit`` with IDLE_CLOSE 1, reads of 1 to 4    P4
                               lines only, two queued per port and frequent gaps, so the
                               last hit of a burst issues with auto-precharge next to
                               refresh and conflict precharges. No PRE to a precharged
                               bank, no ACT to an open bank, at least 8 explicit PRE.
============================== ========================================================== =========

The measured targets of the requirements have the runs below. Each prints its
figure and fails when the figure misses the target.

======================= ================================================================ ==============
Test                    Stimulus and figure                                              Review finding
======================= ================================================================ ==============
``fair_share``          Tenants 0 to 3 on ports 0 to 3 (PORT_CFG), quanta 4:3:2:1, all   None
                        confined to channel 0 so that its arbiter rather than the
                        ports' response slots limits them, reads and writes of
                        16-line bursts always queued, per-bank refresh. Each tenant's
                        share of the data-bus cycles over 200,000 cycles
                        (``+window``) must lie within 5 % of its share (38 to 42 %,
                        28.5 to 31.5 %, 19 to 21 %, 9.5 to 10.5 %), and no port may
                        run out of queued requests.
``lc_isolation``        Tenant 0 latency-critical, in bank groups 0 and 1 of every       R12
                        channel. Tenants 1 to 3 in bank groups 2 and 3 write full lines
                        to random rows. 3,000 single-line reads of tenant 0 with the
                        writers idle, then 3,000 with them running, per-bank refresh.
                        The 99th-percentile latency may rise by at most 20 %.
``tenant_r_isolation``  Tenants 0 and 1 on port 0 through AxUSER, each on its own IDs.   None
                        Tenant 1 at TOKEN_RATE 8 and TOKEN_DEPTH 4, not work-
                        conserving, keeps four 16-line INCR reads in flight. Tenant 0
                        sends single-line reads, one in twelve cycles on average, over
                        two windows of 10,000 cycles, tenant 1 idle and then busy.
                        Tenant 0's p99 latency may rise by at most 20 % (interface
                        specification, section 4.4), and tenant 1 must move its lines
                        at its token rate.
``tenant_w_isolation``  The same with writes, latency to the B handshake. W beats        None
                        follow AW order, so the bound adds 16 cycles for each tenant 1
                        burst in flight. The specification states no write bound.
``random_util``         Single-line reads and writes, two to one, at random lines of     R11
                        eight 2^18-line windows over every bank and channel, per-bank
                        refresh. Lowest channel data-bus utilization over 20,000
                        cycles at least 60 %.
``r10_stream``          Streaming reads (above), at least 85 %.                          R10
======================= ================================================================ ==============

The power, scrub, QoS and counter features have the tests below.

========================== ================================================================ ==============
Test                       Stimulus and checks                                              Review finding
========================== ================================================================ ==============
``pwr_down``               PD_EN with PD_IDLE 32. Every channel enters power-down when      None
                           idle (POWER_STATUS 0x0F) and refreshes over four T_REFI. Then
                           requests after idle gaps swept across the entry, pairs of
                           requests right after PDE and within T_XP of the first, and
                           bursts of random traffic with idle gaps.
``pwr_self``               SR_EN with SR_IDLE 600. Every channel ends in self-refresh       None
                           (POWER_STATUS 0xF0) and stays there for ten T_REFI. Requests
                           around the entry and within T_XS of the first, data kept, then
                           SR_REQ held for three T_REFI and released.
``scrub_correct``          Up to four symbol errors in 16 lines of row 5, each at its own   None
                           position of the walk, one scrub pass of row 5. Each line is a
                           clean codeword of its data in the stack, each is a corrected
                           scrub entry of the log or a counted drop, SCRUB_PASS is set,
                           and host reads see OKAY with no rise of CNT_CORRECTED.
``r5_elog``                Lane 5 erased and garbage on every channel under streaming       R5
                           reads: CNT_CORRECTED equals the corrupted lines and the log
                           stays empty. One uncorrectable line on channel 2: the log
                           holds exactly it. Then up to three errors outside the erased
                           lane on every read of channel 0: the log holds 32 entries,
                           ELOG_DROPS equals the events past 32, LOG_OVERFLOW is set, a
                           write clears ELOG_DROPS.
``erasure8_refused``       POISON_STATUS clear after reset, an eight-lane COMMIT.ERASURE    S3
                           refused, a seven-lane one taken, a commit naming a seven-lane
                           and an eight-lane channel refused whole, seven garbage lanes
                           read good.
``poison_record``          A poisoned line, a scrub pass over all 2^15 rows until           S3
                           RECORD_COMPLETE, then eight erased garbage lanes: a read
                           returns SLVERR and a one-byte write keeps the line poisoned.
``poison_record_clean``    A line stored poisoned by a one-byte write over an uncorrectable S3
                           line, POISON_CTRL.CLEAN on every channel, then eight erased
                           garbage lanes: a read returns SLVERR and a one-byte write keeps
                           the line poisoned.
``poison_record_overflow`` Seventeen uncorrectable lines of channel 2 written back          S3
                           poisoned by one-byte writes, one at a time, with CLEAN set.
                           The seventeenth insert overflows the record: RECORD_OVERFLOW
                           of channel 2 is set, its RECORD_COMPLETE and CLEAN clear and
                           stay clear after a CLEAN write, IRQ_STATUS.RECORD_OVERFLOW
                           and ``irq_o`` are set, and a second lost insert after a clear
                           does not set them again. An eight-lane commit of channel 2,
                           alone or with channel 0, is refused with PSLVERR, and one of
                           channel 0 alone is taken. Every line reads SLVERR, and the
                           log shows the first 16 as record hits and the last as poison
                           from its check bytes. A full write frees a place and the next
                           insert is kept. After a reset POISON_STATUS, CLEAN and the
                           interrupt bit are clear, the lines read as poison without the
                           record bit, and CLEAN and an eight-lane commit are taken.
``poison_record_scrub``    A line of row 6 of channel 1 stored poisoned before a reset,     V2
                           and one made uncorrectable in the stack after it. Host reads
                           log both without the record bit, the poisoned line twice. One
                           scrub pass of row 6 logs both as scrub results without the
                           record bit, writes neither and leaves POISON_STATUS clear.
                           Host reads then log both as poison with the record bit, and
                           so does a second pass, again without a write. At eight erased
                           garbage lanes both read SLVERR.
``v1_record_race``         Six lines of every channel stored poisoned by one-byte writes    V1
                           over uncorrectable lines, CLEAN on every channel, then eight
                           erased garbage lanes. Port 0 reads each line (ID 0x10) and
                           writes it in full (ID 0x20) 0 to 22 cycles after the AR
                           handshake, every other read behind a read of another row of
                           its bank. With the line's RD ahead of its WR at the PHY the
                           read returns SLVERR and logs one record hit, and with the WR
                           ahead it returns the written data. A later read returns the
                           written data with OKAY. A race is a WR issued after the RD
                           and before the read data reaches the PHY (RD + RL), and the
                           run fails with fewer than 4 races.
``qos_commit``             Tenants 0 and 1 saturate channel 0 at quanta 1:1, then 3:1 is    None
                           committed under traffic. QUANTUM reads the shadow before the
                           commit, an illegal value is refused, and the shares are 50/50
                           and then 75/25, each within 5 %.
``qos_regs``               Reset values of the QoS page, the illegal values of every        None
                           field refused with the shadow unchanged, edge values committed
                           under traffic.
``qos_entry_cap``          Tenant 0 with ENTRY_CAP 4 floods one bank of channel 0 next to   None
                           tenant 1. Its admitted read lines (RD_LINES snapshot) less the
                           RD commands the PHY model has seen may never exceed the cap by
                           more than 2, and must reach the cap less 1.
``lc_throttled``           Tenant 1 with TOKEN_RATE 1 and TOKEN_DEPTH 1, not work-          S6
                           conserving, 32 reads queued on port 0. Tenant 0 latency-
                           critical on the same port and channel, per-bank refresh:
                           each read within its idle worst latency plus 35 cycles (the
                           admission bound R + P - 2 of a latency-class head) plus one
                           per-bank refresh (58 cycles).
``starve_cap_progress``    A write of 0 to STARVE_CAP, and one of reserved bits only, must  None
                           get PSLVERR with the register unchanged, and a COMMIT.QOS
                           follows. A COMMIT.QOS that gives tenant 1 TOKEN_RATE 0 with
                           WORK_CONSERVING clear must get PSLVERR. Tenant 1 on port 0 then
                           runs at TOKEN_RATE 0 and TOKEN_DEPTH 1, work-conserving,
                           WR_LINES 4, STARVE_CAP 64, and sends 4-line writes, each ahead
                           of a single-line write of tenant 2 in AW order, 12 rounds, with
                           two reads of tenant 2 per round. Every write must end within L =
                           32 (S + R) = 3,104 cycles for each line it waits for (the
                           Admission Arbiter bound of S + R - 1 shown cycles, a write head
                           shown once in 32 cycles) plus 256 cycles, that is 5 L for tenant
                           2 and 8 L for tenant 1. Every line is read back once tenant 1
                           has its reset settings.
``lc_row_bound``           Tenant 0 latency-critical opens a new row of bank 0 of channel   S5
                           0 every 16 cycles. Each read of tenant 1 to that bank returns
                           within the scheduler's bound W = C_max + 3 + Q S, plus
                           ceil(T_RFC_PB / 4) + S for every per-bank refresh in that
                           time, plus 64 cycles for port, admission and read return.
``r13_counters``           All ports read with RREADY always high, 85 % reads. Counters     R13
                           are snapshot and cleared under traffic, and that snapshot plus
                           the final one must equal the scoreboard's counts.
``tracker_hold``           Tenant 1 on port 0 at TOKEN_RATE 8 and TOKEN_DEPTH 4, not work-  P6
                           conserving, capped at 64 response slots, keeps single-line reads
                           of channel 0 in flight until the port holds 128 reads. Tenant 0
                           on the same port then presents one single-line read of channels
                           1 to 3 at a time, 150 times (``+samples``). Each AR of tenant 0
                           must be taken within two token periods, its worst latency alone
                           and one REFAB (T_RFC_AB / 4), and its p99 latency from the AR
                           handshake may rise by at most 20 % over 150 reads alone. Reads
                           return their data in AR order per ID.
``self_refresh_hold``      Tenant 3 on port 1 fills channel 1 with 60 reads of one bank, a  P7
                           row each. Tenant 1 on port 0 reads a line of channel 0 and one
                           of that bank, and once its first beat is sent tenant 2 on port 0
                           reads four lines of channels 2 and 3. When the stack has read
                           them, SR_REQ is set for two T_REFI. The run fails unless tenant
                           1's read is still open with channel 1 in self-refresh. After the
                           clear every read must complete within ceil(T_XS / 4) + 64
                           (ceil(T_RC / 4) + 1) + 2 ceil(T_RFC_AB / 4) + 256 cycles with
                           OKAY and its data. The waits of tenant 2 on R are printed.
========================== ================================================================ ==============

The refresh rule of the interface specification (section 8.3) and the waits
it covers, the restart after a timing commit, the exit from self-refresh and a
commit made before init, have the tests below. Each expected outcome comes
from the testbench's own copy of both conditions of the rule. The PHY model
checks the refresh interval and every spacing throughout, so a wait that the
rule does not hold fails the run through its owed count.

=================================== ====================================================== ==============
Test                                Stimulus and checks                                    Review finding
=================================== ====================================================== ==============
``commit_urgent_refresh``           Per-bank refresh, POSTPONE_MAX 2, tenant 0 confined to P2
                                    bank 5 of channel 0 and read in one row by every
                                    port. Six COMMIT writes, at -6, -2, 0, 2, 5 and 9
                                    cycles from the credit that takes the owed count of
                                    channel 0 to POSTPONE_MAX (per-bank, once the round
                                    has reached the flooded bank), alternate between the
                                    reference set with the longest T_XS and T_XP the
                                    rule accepts and the reference set. The owed count
                                    stays within POSTPONE_MAX + 1, REFRESH_OVERRUN stays
                                    clear and every read completes with its data.
``commit_urgent_refresh_all_bank``  The same in all-bank mode.                             P2
``commit_urgent_copy_window``       As ``commit_urgent_refresh``, with T_RFC_PB at its     P2
                                    per-bank edge (327 at the reference T_REFI) in the
                                    set of the bring-up and in both committed sets, so
                                    that the drain of each commit meets the smallest
                                    copy window that the rule allows. TIMING_PENDING
                                    must clear within 2,000 STATUS reads of each
                                    commit.
``commit_rule_edges``               Before init, in per-bank and then all-bank mode: the   P2
                                    edge of T_REFI, T_XS, T_XP, T_RFC_AB, T_RFC_PB, T_RAS
                                    and T_RREFD on the reference set, and of T_XS, T_XP,
                                    T_CKE and T_MOD at the shortest accepted T_REFI. The
                                    set at each edge is taken, the set one step past it
                                    is refused with PSLVERR, TIMING_PENDING stays clear,
                                    the shadow keeps the written value, and REFRESH
                                    writes of both modes are taken exactly when the set
                                    last taken meets that mode. T_RFC_PB 500 at T_REFI
                                    2,600 and its T_REFI edge are checked the same way.
                                    After init in per-bank mode, the T_XS edge and the
                                    T_RFC_PB edge of the copy window are taken under
                                    traffic and the values past them refused.
``commit_before_init``              The reference set with the longest accepted T_XS and   None
                                    T_XP (all-bank) committed as the last write before
                                    INIT_START. No MRS before the restart, the largest of
                                    T_RFC_AB, T_XS, T_XP, T_RP, T_RFC_PB and T_RREFD
                                    after slot 0 of the cycle after the COMMIT access.
                                    Init completes, and traffic with partial writes and
                                    reads back pass.
``self_refresh_long_xs``            Per-bank refresh, POSTPONE_MAX 2, the longest accepted None
                                    T_XS committed after init, and the bank flood of
                                    ``commit_urgent_refresh``. SR_REQ is set and cleared
                                    three times, each held for about one T_REFI. Every
                                    channel enters and leaves, the owed count stays
                                    within POSTPONE_MAX + 1 through each T_XS wait and
                                    reaches POSTPONE_MAX again after each exit, and
                                    REFRESH_OVERRUN stays clear.
``self_refresh_long_xs_all_bank``   The same in all-bank mode.                             None
``self_refresh_quiet_entry``        As ``self_refresh_long_xs``, with the flood drained    None
                                    before each SR_REQ and started again once every
                                    channel is in self-refresh, so the exit alone meets
                                    queued work.
``pullin_zero_per_bank``            PULLIN_MAX 0 and per-bank refresh. Three idle T_REFI,  P9
                                    then 16 bursts of random traffic with idle gaps and
                                    one more idle T_REFI, under the pull-in check of
                                    section 3, which fails as soon as a REFPB issues ahead
                                    of its credit. Then a reset and PULLIN_MAX 2: over
                                    three idle T_REFI every channel must run at least one
                                    refresh ahead and never more than two.
``pullin_zero_all_bank``            The same in all-bank mode.                             P9
``commit_while_pending``            Per-bank refresh under random traffic on every port.   Q4
                                    Six rounds each commit the next of three sets and, 0
                                    to 150 cycles after that COMMIT, the set after it,
                                    writing only the fields that differ in between. The
                                    sets are the reference set, T_RC 100, T_RAS 70 and
                                    T_RCD_RD 14, and T_RCD_RD 30, T_FAW 40, T_RRD_L 16 and
                                    T_RP 16, so each is the shortest in some spacing. Each
                                    channel may step to a newer set of the window and
                                    never back (section 3), TIMING_PENDING must read set
                                    after the second COMMIT and clear within 2,000 polls,
                                    and every command after that must meet the last set.
                                    The cycle in which each channel first shows each set
                                    is printed.
=================================== ====================================================== ==============

The bounds of ``lc_throttled`` and ``lc_row_bound`` come from the Admission
Arbiter datasheet (section 5) and the Channel Scheduler datasheet (section
8.4). The refresh and pipeline allowances added to them are the testbench's
own.

Finding R4 is covered by the decoder testbench.

The rules of the interface specification below had no top-level test of
their own and have the tests below. Each expected outcome is taken from the
rule, never from the design's output.

=========================== ====================================================== ==========
Test                        Stimulus and checks                                    Section
=========================== ====================================================== ==========
``map_settle``              Every map register of tenants 0 and 1, the global map  3.4
                            registers and every PORT_CFG rewritten with its value
                            at rest, twice. Two STATUS reads sample W + 1 and
                            W + 3 of the write access W in the first round and
                            W + 2 and W + 4 in the second, and an AR or AW is
                            presented from W + 1. MAP_CONFLICT must read 1 at
                            W + 1 and W + 2 and 0 at W + 3 and W + 4, and the
                            request must not be taken before W + 3.
``init_start_repeat``       CTRL.INIT_START written again during a training of     12.1, 11
                            400 cycles, four times under random traffic and once
                            at rest. No PSLVERR, CTRL reads 0, STATUS keeps
                            INIT_BUSY and then INIT_DONE, one training request
                            in the whole run, and the PHY model fails any MRS
                            after the sequence.
``id_tenant_switch``        Port 0 with R (then B) stalled for 1,500 cycles holds  4.2
                            a 4-line read (write) of tenant 0 on one ID. A second
                            request of that ID and tenant must be taken in the
                            stall. One of tenant 1 on the ID must not be taken
                            earlier than two cycles before the first response of
                            the ID is valid. Four rounds of each kind, and the
                            three complete in order with their data.
``erasure_commit_held``     Two COMMIT.ERASURE of channel 0 four cycles apart      9, 9.2,
                            (lane 3, then lane 9, and lane 5, then none), then 16  12.2
                            reads with garbage in one lane. A lane of the last
                            mask gives corrections and no log entry, any other
                            lane one log entry (corrected, one error) per line.
                            Then eight-lane masks on channels 0 and 1:
                            IRQ_STATUS.ERASURE_FULL is set by each rising flag,
                            not again while a flag is held after a clear, and
                            not by a falling flag.
``window_straddle``         Tenant 5 with a window of 16 lines. 24 INCR bursts,    4.1
                            half writes with 20 % partial lines, from a line of
                            the window past its end. Read beats are OKAY inside
                            the window and DECERR outside, writes are answered
                            DECERR, and read-backs of the window check through
                            the scoreboard that the lines inside were written.
=========================== ====================================================== ==========

The APB timing of the interface specification (sections 2.1, 11 and 12.1) has
the tests below. Each runs its transfers as scripts queued whole, so every
setup phase follows the previous access phase in the next cycle, and every
transfer must complete in the cycle after its setup phase. Expected values come
from the specification's reset values, the bring-up values and the writes of
the script. Reserved bits are written with random values in about half of the
writes and must read 0.

========================== ======================================================= ==========
Test                       Stimulus and checks                                     Section
========================== ======================================================= ==========
``apb_write_read``         Each write is read back in the next transfer. T_RC and  2.1, 8.4,
                           T_RAS shadows, then COMMIT.TIMING, whose next transfer  12.2, 12.6,
                           must read TIMING_PENDING set, and a T_RC shadow write   12.7
                           right behind it. Random traffic of 100 transfers per
                           port follows, which the PHY model checks against the
                           committed T_RC of 100. QUANTUM, TOKEN_RATE and
                           TENANT_QOS shadows with COMMIT.QOS. ROW_BASE and
                           WIN_CTRL of tenant 7 at rest, STATUS clear of
                           MAP_CONFLICT in the second transfer after the ROW_BASE
                           write, and tenant 7 lines read and written at the new
                           rows. IRQ_ENABLE cleared and set with
                           IRQ_STATUS.PHY_ERROR pending, and ``irq_o`` low or high
                           in the access phase of the read-back. W1C clears of
                           IRQ_STATUS and PHY_ERROR.
``apb_back_to_back``       75 registers of the testbench's model (ID, CONFIG,      2.1, 12.1
                           IRQ_ENABLE, the timing shadows, IDLE_CLOSE, the QoS
                           shadows of a single field, PD_IDLE, SR_IDLE,
                           SCRUB_INTERVAL and HIST_EDGE) read in random order back
                           to back after bring-up, given new legal values and read
                           again. Then random scripts of 300 transfers at rest and
                           four of 150 under random traffic on every port, 60 %
                           reads and a write often read in the next transfer.
                           Every read must return its own register's value.
``apb_counter_snapshot``   Tenants 1, 4 and 6 read and write a known number of     12.11
                           lines in each of five rounds. CNT_CTRL is written at
                           rest, and the next transfer reads RD_LINES_LO,
                           WR_LINES_LO or bin 14 of one of them, followed back to
                           back by every counter of every tenant. With edges 0 to
                           13 at 0 and edge 14 at 65,535 every read lands in bin
                           14, so every value is known. The counts grow from round
                           to round, round 2 sets CLEAR and round 3 must count
                           from zero.
``apb_errors``             Unmapped reads (0x79C, 0xFF0, 0x1000, 0xFFFC, 0x102,    10, 12.1
                           0x011) answered PSLVERR with data 0, unmapped writes,
                           timing writes of zero (T_RC 0, and T_REFI 0x10000 and
                           T_RFC_AB 0xFFFFF000 with only reserved bits set),
                           TOKEN_DEPTH 0, LC_RESERVE 33, writes of ID and CONFIG,
                           LATENCY, REFRESH and INIT_LEN after init, and a
                           WIN_CTRL write with reads outstanding. Each is refused
                           with the register unchanged in the next transfer, and
                           each is followed by a good read or write. Then random
                           scripts of the ``apb_back_to_back`` model with 30 %
                           refused accesses, each followed by a good one, at rest
                           and under traffic.
``apb_setup_value``        A map register of tenants 5 to 7 or MAP_CTRL written    2.1, 3.4,
                           with the value it holds in access phase W, and STATUS   12.1
                           read with its setup phase at W + 1, W + 2, W + 3 and
                           W + 4, 56 writes in all. MAP_CONFLICT must read 1 when
                           the setup phase falls in one of the two cycles after
                           the write and 0 after them. The read set up at W + 2
                           has its access phase at W + 3, so it returns 1 only if
                           it takes the value of its setup phase.
========================== ======================================================= ==========

The tests other than ``apb_setup_value`` read only registers whose value does
not change between the setup and the access phase of the read, so they would
pass whether a read took the value of its setup or of its access phase.
``apb_setup_value`` failed on the earlier APB slave, whose read returned the
value of its access phase, and passes on the present one.

An APB access started during reset and one started in the first cycle after
``rst_ni`` rises have no new test, because ``reset_first_cycle`` (above, and
its ``stk_nat`` counterpart, section 7.4) starts a read or a write at every
cycle from three before the rise to two after it, requires it to complete
exactly two cycles after the rise when it started earlier, and reads the
written IRQ_ENABLE in the next transfer. ``reset_apb_mid`` and ``reset_mid``
start an access in the first cycle after the rise under traffic. The PREADY
check of ``stk_tb_apb`` (section 1) runs through every reset of every test,
and its PSLVERR check in every cycle. The STATUS read in the transfer right
after a map write is checked by ``map_settle``, and the end-of-run counter
check of every run reads RD_LINES_LO of tenant 0 as the transfer after its
CNT_CTRL write. No ``stk_nat`` test was added, because both tops use the same
``stk_regs`` and the ``stk_nat`` testbench runs the same APB driver and its
checks.

5 Running
=========

``make test-top`` builds the testbench into ``build/top`` and runs the CI set,
one or two seeds per test. ``make test-top-long`` adds more seeds, the all-bank
variant of ``r3_conflict``, the per-bank and eight-period variants of
``r6_refresh_limit`` and ``fair_share`` over 200,000 cycles, which takes longer
than two minutes. ``make test-top-pending`` runs ``TOP_PENDING_RUNS``, which
holds ``poison_record``, whose whole scrub pass takes about 8.4 million
cycles. A run prints ``PASS`` or ``FAIL`` as its last line and exits non-zero on
failure. Logs are written to ``build/top/TEST.SEED.log``. The model carries
the coverage points of section 8, and each run writes its coverage data to
``build/top/TEST.SEED.dat``.

Every run ends by reading the tenant line counters and latency histograms
over APB and comparing them with the scoreboard's own counts. The scoreboard
counts one line request for every run of consecutive beats in one line, as
the specification splits bursts (section 4.1). ``TOP_COUNTER_CHECK=0`` skips
the comparison, and each log then says so.

The plusargs of the binary are listed below.

======================== ==========================================================
Plusarg                  Meaning
======================== ==========================================================
``+test=NAME``           Test to run (``smoke`` by default)
``+seed=N``              Seed of the testbench random source
``+txns=N``              Transactions per port in the random tests (300)
``+max_cycles=N``        Cycle limit of the run (400,000)
``+max_errors=N``        Errors before the run stops (20)
``+periods=N``           T_REFI periods of ``r6_refresh_limit`` (4)
``+window=N``            Measured cycles of ``r10_stream`` (6,000), ``random_util``
                         (20,000), ``fair_share`` (200,000), ``qos_commit``
                         (15,000 per phase) and the tenant isolation tests (10,000
                         per window)
``+per_bank``            Per-bank refresh in ``r6_refresh_limit``
``+lc_reads=N``          Reads per phase of ``lc_isolation`` (3,000)
``+throttled_bursts=N``  Bursts of the throttled tenant in flight in the tenant
                         isolation tests (4)
``+samples=N``           Reads of tenant 0 per phase of ``tracker_hold`` (150)
``+no_counter_check``    Skip the end-of-test counter comparison
``+all_bank``            All-bank refresh in ``r3_conflict``
``+xs=N``                T_XS of the long set of ``commit_urgent_refresh``,
                         ``commit_before_init`` and the self-refresh tests (the
                         longest the refresh rule accepts)
``+verbose``             Debug messages
======================== ==========================================================

6 Results
=========

The measured figures of the targets, with the make target and run that
measured each, are kept in one place, the Measured results table of the
README. The limits are those of the requirements. ``qos_commit`` and
``tenant_r_isolation`` check the limits of the interface specification
(sections 6.6 and 4.4) and are listed there too.

With the four tenants of ``fair_share`` spread over channels 0 and 1 instead
of channel 0 alone, tenant 0 received 37.3 %, tenant 2 21.5 % and tenant 3
11.2 % over 200,000 cycles on a revision before 1700ea8. Each port then
holds its 128 response slots for thousands of cycles, so the port rather than the
arbiter limits the tenant of the largest share. That run is not part of any
target.

Runs that fail at this revision are named in ``TOP_KNOWN_FAIL``
(dv/top/unit.mk) and listed in the known issues.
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
``stk_nat_tb_counters``   Reference model of the tenant line counters and latency
                          histograms, snapshots over APB and their checks (section 7.3).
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
  after it rises. The first credit of every port comes no earlier than two
  cycles after the setup phase of the last STATUS poll that showed the port
  closed and no later than the cycle after the setup phase of the first poll
  that showed it open, and the first 128 read and 64 write credits come in
  consecutive cycles.

7.3 Tenant counters and histograms
----------------------------------

The counter model keeps, for every request sent since the last reset, its
tenant, kind, whether it lies in its window, its send cycle and its response
cycle. A read gives one latency sample, whether or not it lies in its window,
equal to its response cycle minus its send cycle and limited to 65,535. The
sample is taken one cycle after the response (interface specification,
section 7.6). It is binned with the HIST_EDGE values in force in that cycle,
and the model records the access phase of every HIST_EDGE write for that
purpose. A line in its window counts once, as a read or a write line of its
tenant.

A snapshot written at access phase A covers the events from the access phase
of the last CLEAR (or the reset) to A - 1 (section 12.11). Its histograms must
equal the model's exactly. The admission of a line cannot be seen at the
ports, and it lies after the send cycle and no later than the response cycle.
Each line count must therefore lie between the lines whose whole span lies in
the interval and the lines whose span meets it.

At the end of every run, once every request has its response, a final
snapshot is taken without CLEAR and the HIST_EDGE registers are read back.
The intervals closed by a CLEAR and the final one must then sum exactly to the
model's line counts and histograms. Snapshots taken before a reset are checked
against the responses seen before it, and the model starts again at the
reset. ``+no_counter_check`` (``TOP_COUNTER_CHECK=0``) skips the end-of-run
comparison, and each log then says so.

7.4 Tests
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
``reset_first_cycle`` Twelve resets under traffic. Every port sends a read or write
                      request in each cycle of reset and of the two cycles after
                      rst_ni rises, and no response may carry one. An APB read or
                      write starts from three cycles before the rise to two after
                      it, completes exactly two cycles after the rise when it
                      started earlier, otherwise with no wait state, and the
                      written value takes effect.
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
``lc_isolation``      The ``stk_axi`` run of section 4 on the native ports. Tenant 0
                      is latency-critical (TENANT_QOS.LATENCY_CLASS, committed), in
                      bank groups 0 and 1 of every channel, on port 0. Tenants 1 to
                      3 are in bank groups 2 and 3, on ports 1, 4 and 7, 2 and 5,
                      and 3 and 6 (PORT_CFG), and write full lines to random rows,
                      every port with a write queued in every cycle. 3,000
                      single-line reads of tenant 0 (``+lc_reads``), one every 1 to
                      24 cycles, with the writers idle, then 3,000 more from 2,000
                      cycles after the writers start, per-bank refresh. The
                      99th-percentile latency from send to response may rise by at
                      most 20 %. Every read must be answered ``NAT_OK`` and have
                      its 64 bytes compared. Each writing tenant must be answered
                      at least half of its third of the row-miss rate of the
                      writer banks, 32 banks each taking one ACT per T_RC (0.33
                      line a cycle at the reference set).
``r13_counters``      Every port sends 96 reads of tenant 2, one in sixteen outside
                      the window, while response credits are withheld. Then all
                      eight ports receive a response credit in every cycle from
                      one cycle on, so eight read responses are delivered together.
                      The edges put every sample in one bin (a middle bin, the same
                      bin with a snapshot and CLEAR inside the burst, bin 15, then
                      bin 0 with tenants 2 and 5 in every cycle). The bin must hold
                      exactly the phase's reads, summed over both snapshots where
                      the burst is split, and every other bin zero. In one more
                      phase the bin's edge is lowered inside the burst, and the
                      samples must split between it and the next bin exactly as
                      the model bins them. At least half of each phase's cycles
                      must carry eight read responses, and the snapshot and the
                      edge write must each fall between samples.
``counters_snap``     Random traffic on all ports while CNT_CTRL is written at
                      random gaps of 0 to 200 cycles plus the read-out: snapshot
                      with CLEAR, snapshot alone, CLEAR alone (the snapshot must
                      stay as it was) and HIST_EDGE writes, some with reserved bits
                      set. Writes to the snapshot registers must be refused. Every
                      snapshot is checked for its interval (section 7.3), and at
                      least one must change if the samples were taken one cycle
                      earlier and one if one cycle later.
``counters_reset``    Edges programmed, snapshot under traffic, reset with traffic
                      in flight. The snapshot registers must read 0 and the edges
                      their reset values, a snapshot taken before init must be
                      zero, and the run after a new bring-up is checked exactly.
``latency_limit``     Four reads per port held for 66,000 cycles. With edges 0 to 13
                      at 65,534 and edge 14 at 65,535 every sample must land in
                      bin 14. It runs in ``make test-top-nat-long`` only.
``counters_closed``   A ROW_BASE write runs tenant 3 past the last row, so
                      MAP_CONFLICT closes the ports while the fabric holds its
                      credits. Reads and writes sent against them must be answered
                      ``NAT_DECERR``, each read must give one latency sample of its
                      tenant and no line may be counted. Then ROW_BASE is restored
                      and traffic runs again.
===================== ================================================================

7.5 Running and results
-----------------------

``make test-top-nat`` builds the testbench from rtl/stk_nat.f into
``build/top_nat`` and runs the CI set. ``make test-top-nat-long`` adds more
seeds and the 200,000-cycle share runs, which take about four minutes each.
``TOP_NAT_PENDING_RUNS`` in dv/top_nat/unit.mk lists runs of features not yet
in the RTL (none at this revision) and ``TOP_NAT_KNOWN_FAIL`` the runs that
fail. A run prints ``PASS`` or ``FAIL`` as its last line and exits non-zero on
failure. Every run ends with the counter check of section 7.3, and
``counters_snap`` takes ``+actions=N`` (40) CNT_CTRL and HIST_EDGE accesses.

``TOP_NAT_KNOWN_FAIL`` is empty at this revision. The shares of the stk_nat
share runs are in the Measured results table of the README.

The following are not checked by this testbench: the per-tenant caps of
PORT_CAP through the credits, requests sent against credits held while the
port closes on a map write beyond the counts of ``counters_closed``, the
saturation of the tenant counts, and training failure with native ports.

8 Coverage
==========

8.1 Measurement
---------------

Both top-level testbenches are built with Verilator's ``--coverage-line``
and ``--coverage-user`` and with the cover points of section 8.4, so every
run of ``make test-top`` and ``make test-top-nat`` writes coverage data.
``dv/top/run_top.sh`` gives each run, under ``TOP_COVERAGE=1``, its own data
file ``TEST.SEED.dat`` next to its log. ``make coverage`` depends on both
targets and merges the data of the CI list of each top (``TOP_CI_RUNS``
without ``selftest``, which holds no design, and ``TOP_NAT_CI_RUNS``) and of
every run of ``TOP_KNOWN_FAIL`` and ``TOP_NAT_KNOWN_FAIL``, on the seeds of
the lists. A known-failure run that is not in a CI list is run by
``make coverage`` itself. The files are merged with ``verilator_coverage``
into ``BUILD/cov/merged.dat``, and ``dv/cov/cov_report.py`` writes the
figures to ``BUILD/cov/coverage.txt`` and to the console. A data file that is
missing, empty or older than its model fails the target.

A run that stops on ``$fatal`` or a failed assertion would exit before its
data is written. ``dv/cov/stk_cov_keep.cpp`` registers an exit callback that
writes the data first, and the run still exits with its error status. A run
stopped by its time-out writes no data, and the target then fails.

Only points in files under ``rtl/`` count. The points of every instance of a
module and of both tops are merged, so a line or arm counts as hit when any
instance reached it in any run. ``COV_RTL_ROOT`` names the folder whose
``rtl/`` tree is built and measured (the working tree by default). For any
other folder both tops are built and run again into ``BUILD/cov/top`` and
``BUILD/cov/top_nat``. ``TOP_JOBS`` and ``TOP_NAT_JOBS`` set the runs in
parallel (section 11). The report also lists every line and branch that was
not reached.

8.2 Lines and branches
----------------------

Verilator places a point of type ``line`` on every procedural block and on
some statement arms (``if``, ``else``, ``elsif`` and every ``case`` item).
It places a point of type ``branch`` on the arms of the other ``if``
statements, where an ``if`` without ``else`` has an implicit ``else`` point,
and on both arms of every ``?:`` operator, in procedural and continuous
code. The report counts them as listed below and prints the number of points
of each type and kind.

=========== ====================================================================
Figure      Counted item
=========== ====================================================================
Line        A source line of ``rtl/`` named in the line span of at least one
            ``line`` point. It is hit when one of those points was reached.
            Declarations, port lists and continuous assignments carry no
            point and are not counted.
Branch      A ``branch`` point, or a ``line`` point of kind ``if``, ``else``,
            ``elsif`` or ``case`` (each case item and ``default``). It is hit
            when the arm was taken at least once.
=========== ====================================================================

Code that Verilator does not elaborate in either top (an unused generate
branch, the ``STK_RAM_MACROS`` side of the RAM wrapper) carries no point and
is in neither figure. The report lists every RTL file without any point.

The target is 90 % of the lines and 90 % of the branches over all of
``rtl/``. The figures of each unit folder are printed as well and are not
checked on their own.

8.3 Exclusions
--------------

Every exclusion is a line of ``dv/cov/exclusions.txt`` with its files, what
it leaves out and its reason. A point is left out when the line it starts on
is excluded, and the report prints how many points each exclusion removed.
The exclusions at this revision are listed below. Nothing is excluded
because it was not reached.

=============== ===================== =====================================================
Files           Excluded              Reason
=============== ===================== =====================================================
``rtl/*/*.sv``  ``ifndef SYNTHESIS``  Assertions and the logic that only feeds them, which
                regions               are not part of the netlist
=============== ===================== =====================================================

8.4 Cover points
----------------

The cover points are ``cover property`` statements in the checker modules of
``dv/cov`` (``stk_cov_*.sv``). Each file binds its checker into one RTL
module by ``bind``, and the files are compiled only into the coverage build,
so neither the RTL nor the testbench tops change. ``stk_cov_axi_resp.sv``
goes into the ``stk_axi`` build only and ``stk_cov_nat_resp.sv`` into the
``stk_nat`` build only. A point counts as hit when any instance hit it at
least once. The points are listed below.

==================== ============================== ===========================================================================
Bound into           Point                          Event
==================== ============================== ===========================================================================
``stk_power``        ``c_pwr_down_entered``         PDE issued
``stk_power``        ``c_pwr_down_left``            PDX issued
``stk_power``        ``c_pwr_self_entered_idle``    SRE issued after SR_IDLE idle cycles
``stk_power``        ``c_pwr_self_entered_request`` SRE issued on SR_REQ
``stk_power``        ``c_pwr_self_left``            SRX issued
``stk_power``        ``c_pwr_entry_aborted``        An entry given up before PDE or SRE
``stk_power``        ``c_pwr_entry_refresh``        A refresh owed issued during an entry
``stk_ref``          ``c_ref_all_bank``             REFAB issued in all-bank mode
``stk_ref``          ``c_ref_per_bank``             REFPB issued in per-bank mode
``stk_ref``          ``c_ref_urgent``               A refresh issued while urgent (POSTPONE_MAX owed)
``stk_ref``          ``c_ref_postponed``            A refresh issued with two or more owed
``stk_ref``          ``c_ref_pulled_in``            A refresh issued with none owed (pull-in)
``stk_ref``          ``c_ref_before_power_state``   A refresh issued for a power-state entry
``stk_sched``        ``c_col_level_aged``           Column command of level 3 (age-capped)
``stk_sched``        ``c_col_level_lc``             Column command of level 2 (latency class)
``stk_sched``        ``c_col_level_direction``      Column command of level 1 (batch direction)
``stk_sched``        ``c_col_level_rest``           Column command of level 0
``stk_sched``        ``c_row_entry_lc``             Row picker takes an entry of the latency class
``stk_sched``        ``c_row_entry_aged``           Row picker takes an age-capped entry, no latency-class candidate
``stk_sched``        ``c_row_entry_oldest``         Row picker takes the oldest entry, no latency-class or age-capped candidate
``stk_sched_row``    ``c_row_urgent_refresh``       Row picker chooses an urgent refresh command
``stk_sched_row``    ``c_row_refresh``              Row picker chooses a refresh command that is not urgent
``stk_sched_row``    ``c_row_entry_act``            Row picker chooses ACT for an entry
``stk_sched_row``    ``c_row_entry_pre``            Row picker chooses PRE for an entry (conflict)
``stk_sched_row``    ``c_row_idle_close``           Row picker chooses PRE of an idle row (IDLE_CLOSE)
``stk_sched_row``    ``c_row_prea_issued``          PREA issued
``stk_sched_policy`` ``c_batch_start_high``         Write mode entered with writes at WR_BATCH.HIGH
``stk_sched_policy`` ``c_batch_start_no_read``      Write mode entered with no read pending
``stk_sched_policy`` ``c_batch_start_aged``         Write mode entered for an age-capped write
``stk_sched_policy`` ``c_batch_end_empty``          Write mode left with no write pending
``stk_sched_policy`` ``c_batch_end_low``            Write mode left at WR_BATCH.LOW after MIN_BATCH
``stk_sched_policy`` ``c_batch_end_lc_wait``        Write mode ended by a latency-class read past LC_WAIT
``stk_sched_policy`` ``c_act_held_for_lc``          ACTs held for a latency-class miss
``stk_rmw``          ``c_scrub_write_back``         Scrub writes back a corrected line
``stk_rmw``          ``c_scrub_skip``               Scrub read needs no write-back
``stk_rmw``          ``c_rmw_good_line``            Partial write merged over a good line
``stk_rmw``          ``c_rmw_poisoned_line``        Partial write merged over a poisoned line
``stk_poison_rec``   ``c_record_write_insert``      Poisoned write entered in the poison record
``stk_poison_rec``   ``c_record_write_remove``      Good write issued, its line leaves the record
``stk_poison_rec``   ``c_record_scrub_insert``      Scrub result entered in the poison record
``stk_poison_rec``   ``c_record_read_hit``          Read returned on a line held in the record
``stk_poison_rec``   ``c_record_overflow``          Insert lost because the record is full
``stk_elog``         ``c_elog_stored``              Error log entry stored
``stk_elog``         ``c_elog_drop``                Error log event dropped (log full)
``stk_elog``         ``c_elog_full_pop``            Full error log read
``stk_elog``         ``c_elog_drops_clear``         ELOG_DROPS cleared
``stk_poison_rec``   ``c_ecc_clean``                Host read decoded clean
``stk_poison_rec``   ``c_ecc_corrected``            Host read corrected
``stk_poison_rec``   ``c_ecc_corrected_erasures``   Host read corrected with erased lanes
``stk_poison_rec``   ``c_ecc_uncorrectable``        Host read uncorrectable
``stk_poison_rec``   ``c_ecc_poison``               Host read of a stored poisoned line
``stk_poison_rec``   ``c_ecc_read_valid_missing``   Read data missing (read-valid dropped)
``stk_poison_rec``   ``c_ecc_scrub_result``         Scrub read decoded
``stk_init``         ``c_init_done``                Bring-up done
``stk_init``         ``c_init_train_error``         Training answered with an error
``stk_init``         ``c_init_train_timeout``       Training time-out
``stk_port_axi``     ``c_bresp_okay``               BRESP OKAY
``stk_port_axi``     ``c_bresp_decerr``             BRESP DECERR
``stk_port_axi``     ``c_rresp_okay``               RRESP OKAY
``stk_port_axi``     ``c_rresp_slverr``             RRESP SLVERR
``stk_port_axi``     ``c_rresp_decerr``             RRESP DECERR
``stk_port_nat``     ``c_nat_read_ok``              Read answered NAT_OK
``stk_port_nat``     ``c_nat_read_poison``          Read answered NAT_POISON
``stk_port_nat``     ``c_nat_read_decerr``          Read answered NAT_DECERR
``stk_port_nat``     ``c_nat_write_ok``             Write answered NAT_OK
``stk_port_nat``     ``c_nat_write_decerr``         Write answered NAT_DECERR
==================== ============================== ===========================================================================

EXOKAY and a BRESP of SLVERR have no point, because the ports never return
them.

8.5 Verdict
-----------

The target fails when a tool, file or data file is missing, when any run
fails other than those of the known-failure lists, when a line of the data
cannot be parsed, or when the figures miss. A total under 90 % or a missed
cover point prints a ``FAIL`` line, or ``FAIL-but-known`` when its name
(``lines``, ``branches`` or the point's name) is in ``COVERAGE_KNOWN_MISS``
(dv/cov/unit.mk), and only misses so listed let the target pass. Each name
in that list stands in the known issues.

8.6 Results
-----------

The figures below were measured by ``make coverage`` inside ``.ci/run`` at
revision d4b5d7a (section 11.3), merging 75 ``stk_axi`` runs and 15
``stk_nat`` runs. The target passed with ``COVERAGE_KNOWN_MISS`` empty. The
coverage of each unit folder is listed below.

========== =========== ======== ============== ========
Unit       Lines       Lines    Branches       Branches
           hit / all   %        hit / all      %
========== =========== ======== ============== ========
amap       56 / 56     100.0    24 / 24        100.0
bank       470 / 470   100.0    85 / 85        100.0
chan       91 / 91     100.0    60 / 60        100.0
common     22 / 22     100.0    25 / 25        100.0
core       41 / 41     100.0    30 / 30        100.0
ecc        168 / 168   100.0    36 / 36        100.0
init       34 / 38     89.5     23 / 27        85.2
port       261 / 261   100.0    280 / 283      98.9
qos        99 / 99     100.0    33 / 33        100.0
ref        119 / 119   100.0    85 / 88        96.6
regs       538 / 551   97.6     339 / 353      96.0
rmw        29 / 29     100.0    39 / 39        100.0
sched      368 / 368   100.0    172 / 173      99.4
scrub      62 / 64     96.9     61 / 67        91.0
Total      2358 / 2377 99.2     1292 / 1323    97.7
========== =========== ======== ============== ========

All 66 cover points were hit. ``c_record_overflow`` is reached only by
``poison_record_overflow`` (twice, at the seventeenth insert and at the second
lost insert), and ``c_record_scrub_insert`` only by ``poison_record_scrub``
(once for each of its two lines).

The RTL of d4b5d7a differs from that of this revision in ``stk_bank_ready``,
``stk_power``, ``stk_xbar``, ``stk_chan_rsp``, ``stk_port_nat_front`` and
rtl/regs, and the stk_axi list has gained ten APB runs since.
``make coverage`` passed inside ``.ci/run`` at a702cb5, whose RTL is that of
this revision, with ``COVERAGE_KNOWN_MISS`` empty, so by section 8.5 both
totals reached 90 % and every cover point was hit there. The figures of that
run were not recorded.

9 Formal proofs
===============

``make formal`` runs ``formal-sched``, ``formal-port``, ``formal-chan-rsp``,
``formal-rmw`` and ``formal-rfm``. ``formal-sched``
runs the tasks ``prove``, ``cover``, ``live_k`` and ``live_cover`` of
dv/sched/stk_sched.sby one after the other and fails on any result other than
a pass. The bounded wait is proved there at two entries and one old-data
slot without a depth bound, by k-induction (section 9.3). The task ``live``
runs the same properties by abc pdr as a second engine. It runs only by
``make formal-sched-live``, because it has not ended within 45 minutes.
Every property of the bounded-wait harness is also a concurrent assertion
that Verilator checks in ``make test-sched`` (section 9.5). ``formal-port`` proves the read release of the AXI port
(section 9.7), ``formal-chan-rsp`` the channel response buffer and the
response crossbar (section 9.8), and ``formal-rmw`` the old-data slots and
poison of ``stk_rmw`` (section 9.9). ``formal-rfm`` proves the channel engine
of the refresh-management unit (section 9.10) and is listed in that section
with its own tasks.

The tasks are listed below, with the results and times of one run of
``make formal`` at revision 9dc80b2, as processor time with the elapsed time
in parentheses. The scheduler RTL and its harnesses have changed since
9dc80b2. ``make formal`` passed as a whole inside ``.ci/run`` at revision
a702cb5 (section 11.3), whose RTL and harnesses are those of this revision,
and that run did not record the time of each task. Other
jobs held the machine at a load average of 29 to 45 during the 9dc80b2 run,
and its memory was full
while ``live_cover`` ran, which stretched the elapsed time of that task. The
whole run took 21.4 minutes elapsed and 9.1 minutes of processor time. An
earlier run at a load average of 26 to 28, with RESV_LIMIT 20 (section 9.3),
took 8.0 minutes elapsed and 6.8 minutes of processor time.

============== ==================== =================== ============ ============== ============================ =============== ==========================
Task           Harness              Size                Engine       Depth          Result at 9dc80b2            Time            Target
============== ==================== =================== ============ ============== ============================ =============== ==========================
``prove``      stk_sched_fv         4 entries, 2        abc pdr      Unbounded      Proved                       26 s (34 s)     ``make formal``
                                    old-data slots,
                                    2 response credits
``cover``      stk_sched_fv         as ``prove``        smtbmc       16             Every cover point reached    14 s (17 s)     ``make formal``
                                                        yices
``live_k``     stk_sched_live_fv    2 entries, 1        smtbmc       k = 22,        Proved (section 9.3)         4.2 min         ``make formal``
                                    old-data slot,      yices        unbounded                                   (4.8 min)
                                    1 response credit
``live_cover`` stk_sched_live_cover as ``live_k``       btormc       52, searched   Every cover point reached    3.6 min         ``make formal``
                                                                     from step 25   (section 9.3)                (15.6 min)
``live``       stk_sched_live_fv    as ``live_k``       abc pdr      Unbounded      Not decided (section 9.3)    45-minute limit ``make formal-sched-live``
============== ==================== =================== ============ ============== ============================ =============== ==========================

9.1 Bounded-wait harness
------------------------

dv/sched/formal/stk_sched_live_fv.sv drives the scheduler with free requests
and checks that a request issues its final command, or is skipped, within
the bound W of the channel scheduler datasheet (section 8.4) after its
enqueue. The free input ``track_i`` chooses the request at its enqueue, in any
cycle in which no chosen request is pending. The harness's own counter starts
at that enqueue and counts every cycle in which the request is pending,
including the cycle of its final command, and ``a_bounded_wait`` asserts that
it never exceeds W. Because ``track_i`` is free, the proof covers every
request of every run. The problem is reduced to the smallest configuration
in which requests still collide, and the environment meets the conditions of
the bound. The choices are listed below.

========================== ==================================================================
Item                       Setting
========================== ==================================================================
Queue                      2 entries, 1 old-data slot, 1 response credit
Addresses                  Banks 0 and 1 of bank group 0, rows 0 and 1, columns 0 and 1, so
                           entries meet on a line, on a row and on a bank
Requests                   Free in every cycle: read, write, RMW or scrub, latency class or not
Timing                     Every command ready in every cycle (G = R = D = 0), T_FAW 8 (F = 2)
Bank state                 Follows the issued ACT, PRE, PREA, RDA and WRA. ``a_model_row_bank``
                           and ``a_model_col_bank`` prove that no command reaches another bank
                           or row.
Refresh, hold, power       None. ``enable_i`` high, ``hold_i`` low, ``idle_close_i`` 0
Response credit            Returned in the cycle after its read
Old line, write-buffer     Returned within 2 cycles of being owed, once, only for an RMW whose
line                       read has issued (old line) or an entry whose write has issued (line),
                           and a skip only for a scrub
Policy                     AGE_CAP_LC 2, AGE_CAP_RD 4, AGE_CAP_WR 6, LC_WAIT 3, LC_PASS_MAX 1,
                           WR_BATCH 3, 1, 2, ``rl_i`` 2
Bound                      S = (1 + 1)(0 + 1) + 0 + 0 + 2 + (2 + 2 + 1) + 3 = 12 cycles,
                           W = 6 + 3 + 2 · 12 = 33 cycles
========================== ==================================================================

The environment rules are assumptions in the proof and assertions
(``a_env_legal``) in simulation. The harness assumes nothing about the
scheduler's own state.

9.2 Strengthening invariants
----------------------------

The harness proves, together with the bounded wait, the invariants below.
They tie the scheduler's state to the harness's own record of each entry and
to the waits, so that an induction step cannot start from a state that no run
reaches. None of them is assumed. The invariants take the wait of every
entry from the scheduler's age counter, which ``h_track`` ties to the
counter of the chosen request. The constants of the reservation limits are
listed after the table.

================================= ===========================================================
Invariants                        Statement
================================= ===========================================================
``h_pend``, ``h_alloc``,          Pending and allocated bits, kind, scrub flag and phase of
``h_pend_held``, ``h_kind``,      every entry equal the harness's record
``h_phase``, ``h_rmw_flags``,
``h_written``
``h_fields``, ``h_stage``         Entry and staged fields lie in the modelled banks, rows and
                                  columns and match the entry
``h_track``                       The chosen request is pending while its counter runs, and
                                  the counter equals the age counter of its entry
``h_aged``                        The age-capped bit of a pending entry is set exactly past
                                  its cap
``h_age_order``, ``h_age_upper``  The age matrix orders pending entries as their waits do,
                                  and holds zero at and below its diagonal
``h_settled``, ``h_dep_exact``,   An entry is settled except in its staging cycle, its
``h_dep_unsettled``,              dependency vector is exactly the older pending entries of its
``h_dep_issued``                  line, and an RMW that has read has no dependency
``h_hit``                         The row-hit bit of a settled entry matches the bank state
``h_credit``                      Response credits plus reads owed a credit equal the credits
``h_slot_busy``,                  An old-data slot is busy exactly when one RMW that has read
``h_slot_single``,                holds it
``h_slot_range``
``h_resv_onehot``,                The reservation names one entry, which is past its cap, holds
``h_resv_self``, ``h_resv_aged``, its bank, and marks exactly the younger pending entries
``h_resv_bank``,
``h_resv_younger``
``h_pass_ok``, ``h_window``,      Registered pass limit, activate-window mask, urgent mask and
``h_no_urgent``,                  registered row command are in range
``h_row_choice``
``h_enq_free``, ``h_owed``        The offered entry is free, and the environment's delay
                                  counters run only for events still owed
``h_row_act_closed``,             A registered ACT targets a closed bank, and the entry behind
``h_row_owner``                   the registered row command is pending, settled and misses
``h_pass_exact``,                 The registered pass limit equals passes below LC_PASS_MAX,
``h_resv_passes``                 and the passes are at most LC_PASS_MAX + 1 and at most the
                                  cycles since the reservation started
``h_new_staged``, ``h_read_wait`` A pending entry with wait 0 is the staged one, and an RMW
                                  that has read has waited at least 2 cycles (3 once merged)
``h_other_older``,                An older entry has waited at most its cap + 1 + the cycles
``h_other_younger``,              since the reservation started, a younger one at most the
``h_other_fresh``,                reserved entry's cap + 1 + those cycles, and the reserved
``h_resv_wait_low``               entry at least its cap + 2 + those cycles
``h_other_aged``                  Any other pending entry has waited at most its own cap + 2 +
                                  the cycles since the reservation started, because a younger
                                  entry past its cap before the load would have been reserved
                                  first
``h_resv_time``                   A reservation lasts at most RESV_LIMIT cycles
``h_resv_fresh``                  After RESV_FRESH cycles of a reservation, every other
                                  pending entry has waited fewer cycles than the reservation
``h_resv_load``                   The reserved entry had waited at most RESV_LOAD cycles when
                                  the reservation started
``h_wait``                        A pending entry has waited fewer than W cycles
================================= ===========================================================

The reservation limits are stated for two entries, the only size proved.
Their values are listed below. In the cycle of its final command, an entry
reserved at the earliest load has waited at most C_max + 2 + RESV_LIMIT - 1 =
20 cycles, and one reserved later at most RESV_LOAD + RESV_LIMIT - 1 = 32.
Counting that cycle gives at most W = 33.

============== ============================ ======
Constant       Formula                      Value
============== ============================ ======
``RESV_LIMIT`` S + 1                        13
``RESV_FRESH`` S                            12
``RESV_LOAD``  C_max + 2 + S                20
============== ============================ ======

9.3 Bounded-wait results
------------------------

The bounded wait is proved at two entries without a depth bound. It is not
proved at any other queue depth.

``live_k`` is a k-induction of the harness of section 9.1 by smtbmc with
yices at k = 22, with every assertion of sections 9.1 and 9.2. The base case
is a BMC from reset to depth 22, and the induction step shows that 22
consecutive states that satisfy every assertion are followed by one that
does too. Both pass, so no reachable state violates an assertion, and the
chosen request, which can be any request of any run, issues its final command
or is skipped within W = 33 cycles of its enqueue. The harness assumes only
the environment rules. The run times are given in the table of section 9.

``live_cover`` shows that the harness reaches long waits and that the
environment rules leave long runs open. It runs
dv/sched/formal/stk_sched_live_cover.sv, which places the harness under the
cover points below, and it fails if one of them is not reached within 52
steps. The search starts at step 25, three steps before the first 20-cycle
wait that a BMC of the harness sees, because proving the earlier steps empty
is most of the cost of the run.

==================== ================================================================
Cover point          Shows
==================== ================================================================
``c_long_wait``      A wait of the chosen request of at least 20 cycles (W - 13)
``c_resv_blocks``    A reservation in force with a younger pending entry
``c_resv_served``    A reservation that ends with the final command of its entry
``c_last_cycle``     A final command in state 50
==================== ================================================================

At revision 856a32e ``c_resv_blocks`` and ``c_resv_served`` are reached in step
25, ``c_long_wait`` in step 28 and ``c_last_cycle`` in step 51. Before the
change of section 9.6 the cover point asked for a 25-cycle wait, which was
reached in step 35. After the change no 25-cycle wait was reached up to step
36, so the point was lowered to 20 cycles.

The runs that led to the proof are listed below, in order. Each k-induction
ran with yices unless stated, and every abc pdr run used ``--keep-going``, so that each
assertion is reported on its own. Other jobs raised the load average of the
machine from 4 to 28 over these runs, so the times are rough.

============================================== ===========================================
Run                                            Result
============================================== ===========================================
abc pdr, chosen request and waits from the age 59 of 73 proved after 6 minutes (107 s
counters, with ``h_wait`` and ``h_resv_time``  of processor time). The bound, ``h_wait``,
(RESV_LIMIT 16)                                ``h_resv_time`` and the invariants that
                                               compare waits were open. Stopped.
k-induction, k = 20, same assertions           Base case passed. The induction step failed
                                               on ``h_wait`` after 1.6 minutes (below).
k-induction, k = 20, with ``h_resv_fresh``,    Base case passed. The induction step failed
``h_resv_load`` and ``h_resv_late``, which     on ``h_resv_time`` after 2.0 minutes
limited a reservation loaded behind another to (below).
S + 1 cycles
k-induction, k = 22, with ``h_other_aged`` and Proved, in 3.7 minutes elapsed
RESV_LIMIT 20
The same with bitwuzla                         Proved, in 2.2 minutes elapsed
abc pdr, the assertions of the k = 22 run      60 of 79 proved after 17 minutes (573 s of
                                               processor time), the bound and the waits
                                               open. Stopped to free the machine.
k-induction, k = 22, bitwuzla, RESV_LIMIT 14   Proved, in 2.1 minutes elapsed
k-induction, k = 22, bitwuzla, RESV_LIMIT 13   Proved, in 2.5 minutes elapsed
k-induction, k = 22, RESV_LIMIT 13 without     Proved, in 4.8 minutes elapsed
``h_resv_late``, which it implies: ``live_k``
The same with bitwuzla                         Proved, in 1.9 minutes elapsed
abc pdr, ``live`` with the assertions of the   Timed out after 45 minutes (30.5 minutes of
RESV_LIMIT 20 run                              processor time) with 60 of 79 proved. The
                                               bound, ``h_wait``, the reservation limits
                                               and the invariants that compare waits were
                                               open, so ``make formal-sched-live`` failed.
============================================== ===========================================

The first induction step started seven cycles into a reservation of a
write-capped RMW (cap 6) that had waited 15 cycles. The other entry, a
younger latency-class RMW (cap 2), had waited 14 cycles, so it had passed its
own cap before the reserved entry reached its cap and would have been
reserved first. ``h_other_aged`` excludes that state. The second step started
with no reservation in force. An RMW that had waited 4 cycles had read, held
the only old-data slot and no longer had its row open, and a new
latency-class RMW went to the other bank. The reservation of the new entry
waited for the slot while the first entry reopened its row, wrote and freed
the slot, and lasted 17 cycles. The row of an RMW that has read is closed
only under a reservation of an older entry of its bank (channel scheduler
datasheet, sections 7.3 and 8.4), and such a reservation cannot have started and ended
in the few cycles since the read, so the start state is taken to be
unreachable. RESV_LIMIT was raised to 20, and with ``h_other_aged`` and
k = 22 the proof passed. Lowering RESV_LIMIT again then showed that the limit
holds at S + 1 = 13 cycles, the length reached from reset below, so the
longest reservation at two entries is exactly 13 cycles.

The reservation limits were checked against runs from reset before they were
used. A BMC of a copy of the harness that asserts a reservation of at most
S = 12 cycles failed in step 20: a latency-class RMW reserved while the
other entry held the old-data slot lasted 13 cycles. No reservation of 15
cycles or more was found up to step 32 and none of 17 or more up to step 41.
The harness with RESV_LIMIT 16 and the other reservation limits, before
``h_other_aged`` was added, had no failure up to step 44 (abc bmc3, 8
minutes). Random runs of a copy of
``tb_sched_live`` with 7 of 8 requests writes and 7 of 8 writes partial, 22
million cycles on 14 seeds, showed reservations of at most 13 cycles and
waits of at most 20.

Two copies show that the proof can fail. With the reservation's column and
row blocks tied off in a copy of stk_sched_resv, the base case passes to
depth 22 and the induction step fails on ``h_resv_time``, so the task ends
undecided (bitwuzla, with the committed harness). With ``a_bounded_wait``
lowered to 19 cycles, below the 20-cycle wait that ``live_cover`` reaches,
the base case passes and the induction step fails on ``a_bounded_wait``
after 1.9 minutes. With RESV_LIMIT 20 and yices, both copies were also left
undecided.

Before this revision the harness kept its own wait counter per entry, which
stopped at 63, while the scheduler's age counter counts to 4,095. The
invariant that tied the two (``h_age``) could then only be proved with a
bound on the wait, and abc pdr left it open after 33 minutes, with the bound.
k-induction failed at k = 18, 22 and 28 from start states that the
invariants of that revision did not exclude. The bound was proved by BMC to
depth 52 (``live_bmc``), which checked the whole wait only of entries enqueued
in the first 15 cycles after reset. That task is no longer run, because the
k-induction covers every depth.

No task runs at three or more entries. A BMC at three entries (W = 45) had
not ended step 50 after 3.5 minutes, and the reservation limits and
``h_other_aged`` are stated for two entries only. The bound is checked at
three entries in simulation by ``test-sched-live`` (section 9.5) and, in its
oldest-entry form, by the ``bounded`` phase of ``test-sched``.

9.4 Old-data slot livelock
--------------------------

The bounded-wait harness found a run in which two RMW entries trade a bank
for ever. It needs one bank, two rows and every old-data slot held. One RMW
entry has read its old line and holds the slot, and the reservation of a
latency-class RMW to the other row of the bank closed its row while it waited
for the line. Its write now needs its row. The latency-class RMW waits for a
slot. It wins every ACT, because the row picker serves the latency class
first, but it cannot issue its read, so it does not keep the row, and the
slot holder precharges the bank and asks for an ACT again. No column command
issues.

The case is dv/sched/formal/tb_sched_slot_livelock.sv, at three entries and
one old-data slot, with the environment of section 9.1. The requests are
listed below, all to bank 1. Old lines return in the cycle after their read
is seen, and write-buffer lines are freed at once.

===== ======================================== ======
Cycle Request                                  Entry
===== ======================================== ======
1     Read, row 0, column 1                    0
2     Latency-class RMW, row 1, column 0       1
3     RMW, row 0, column 0                     2
7     Latency-class RMW, row 1, column 1       0
===== ======================================== ======

Expected: every request issues its final command within W = 45 cycles and
the queue is empty after 200 cycles. Seen with the scheduler before the
change: entries 0 and 2 read in cycles 5 and 6, and from cycle 8 the bank
alternates between a PRE and an ACT of row 1 every two cycles with no column
command, until ``a_bounded_wait`` fails for entry 1 about 50 cycles after
reset. ``+verbose`` prints the commands.

The change is in the row candidates of ``stk_sched_cand``: an RMW read asks
for no ACT or PRE while no old-data slot is free. The slot holder then opens
its row, writes and frees the slot. With the change the case passes.

9.5 Simulation of the formal properties
---------------------------------------

``test-sched-live`` is a prerequisite of ``make test-sched``. It runs the
slot case of section 9.4 and dv/sched/formal/tb_sched_live.sv, which drives
stk_sched_live_fv with random requests that follow the environment rules, in
alternating 2,000-cycle periods of 95 % and 40 % request rate. It runs at two
entries (the size of the proof) and at three, each with one old-data slot and
one credit, for 50,000 cycles on seeds 1, 2 and 3. ``track_i`` is high for
one enqueue in four, so the chosen request changes through the run, and it is
held high in the directed cases. Every property of sections 9.1 and 9.2 is a
concurrent assertion checked in every cycle, the properties stated for two
entries only at that size, and a run fails with fewer than 1,000 final
commands. The results recorded at revision 9dc80b2 are listed below. The
longest wait is taken from the age counters of all entries.

======= ============================= ============== =====
Entries Final commands per run        Longest wait   W
======= ============================= ============== =====
2       About 11,000                  17 to 18       33
3       About 14,900 to 15,000        22 to 24       45
======= ============================= ============== =====

Before the change of section 9.4, every seed at three entries failed
``a_bounded_wait``. The properties of stk_sched_fv run in simulation as the
scheduler's own assertions (a_col_no_dependency, a_dep_complete,
a_col_pending, a_enq_entry_free).

9.6 Reservation held by a latency-class pass
--------------------------------------------

A BMC of the harness with a bound of S = 12 on the cycles since the
reservation started failed in step 27. A latency-class RMW read to the other
bank passed the reserved RMW read as its one latency-class pass and took the
only old-data slot. The reserved entry had its row one cycle later but could
not read until the slot was freed after the other entry's write, so the
reservation lasted 13 cycles. A latency-class RMW or scrub read no longer
passes a reserved RMW read (channel scheduler datasheet, section 8.4).

The case is dv/sched/formal/tb_sched_resv_service.sv, part of
``test-sched-live``, at two entries with the environment of section 9.1. All
requests are partial writes, listed below. The two scrubs are skipped in the
cycles given, and every other old line and write-buffer line comes back as
late as the environment rules allow. Before the change the reservation lasted
14 cycles and the test failed, and after it the reservation lasts at most 8.

===== ============================================ ===== ==============
Cycle Request                                      Entry Skipped in
===== ============================================ ===== ==============
1     Scrub, bank 0, row 0, column 0               0     Cycle 6
4     Latency-class scrub, bank 1, row 0, column 1 1     Cycle 11
8     Latency-class RMW, bank 1, row 1, column 1   0
13    Latency-class RMW, bank 0, row 0, column 0   1
===== ============================================ ===== ==============

S still does not count a reserved RMW read that waits for a slot held by an
older RMW or by one whose read issued before the reservation (channel
scheduler datasheet, section 8.4). Random runs of a copy of
``tb_sched_live`` with request mixes weighted to RMWs, about 50 million cycles
in all, showed reservations of up to 15 cycles and waits of up to 22 of the
33 cycles of W, before the change. After it, 22 million cycles of such runs
showed reservations of up to 13 cycles (section 9.3).

9.7 Read release of the AXI port
--------------------------------

dv/port/formal/stk_port_release_fv.sv places ``stk_port_split``,
``stk_port_rbuf`` and ``stk_port_release`` (with its ``stk_port_tracker``,
``stk_port_id_order`` and ``stk_port_admit``) under a harness at a small
``stk_cfg_t``. They are connected as in ``stk_port_axi``: a line takes its
slot at split, and the map stage can be taken by a write line in any cycle.
The AR queue, the address map, the tenant queues, admission and the channels
are replaced by free inputs under the environment rules below, so the proof
holds for any order and delay of grants and returns that the rules allow.
The glue of ``stk_port_axi`` itself is not part of the proof.

The harness keeps its own record of every transaction, line and issued beat.
Each ID numbers its transactions at AR. Each line records its transaction, its
place in the burst, its beats, and a 4-bit tag that the channel returns as the
low bits of the line data. Each beat taken from the response buffer is queued
in the harness until its R handshake. The configuration and environment are
listed below.

========================== ==================================================================
Item                       Setting
========================== ==================================================================
Sizes                      4 response slots and 4 read trackers (``rd_outstanding`` 4),
                           2 channels, IDs 0 and 1, R output queue of 4
Bursts                     Any tenant, ARLEN 0 to 7. A burst enters the splitter as the
                           oldest waiting burst of its ID, in any order between IDs, with
                           INCR, WRAP or FIXED, AxSIZE 0 to 6, start offsets below 256 and
                           1 to 8 line requests, so a burst can have more lines than slots
Grants and refusals        Every held line is granted once by one of the two channels (two
                           grants per cycle at most, to different lines) or found outside
                           the window once, in any cycle after its split
Returns                    A granted line comes back once from its channel, OKAY or SLVERR,
                           in any later cycle and in any order
R                          RREADY free in every cycle
Reset                      Held in the first cycle, free afterwards
========================== ==================================================================

The environment rules are assumptions in the proof and an assertion
(``a_env_legal``) in simulation. The properties are listed below.

========================== ==================================================================
Property                   Statement
========================== ==================================================================
``a_id_order``             The first beat of a transaction belongs to the oldest transaction
                           of its ID that has not started
``a_contiguous``           Once a transaction has started, every beat belongs to it until its
                           last beat
``a_first_line``,          Lines are sent in split order, each line whole, starting with the
``a_line_whole``,          first
``a_line_next``
``a_start_admitted``       A transaction starts only when every line it holds is granted or
                           refused, and it is fully split or holds every slot
``a_issue_landed``         A beat is read only from a slot whose line has landed
``a_txn_beats``            A transaction sends exactly ARLEN + 1 beats, and the last ends
                           its last line
``a_r_id``,                Every R beat matches the oldest beat issued and not yet taken:
``a_r_last``,              ID, RLAST, RRESP (DECERR for a refused line) and the line tag
``a_r_resp``,              (zero for a refused line)
``a_r_data``
``a_link_free``            A line takes a slot that no other line holds
``a_free_sent``            A slot is freed only after every beat of its line is read
``a_slot_used``,           The response buffer's used, arrived and DECERR bits equal the
``a_slot_landed``          harness's record of held lines
``a_ar_free``,             A tracker is reused only after its transaction ended, lines belong
``a_link_owner``,          to a transaction being split, and the beats split add up to
``a_link_beats``           ARLEN + 1
``a_idle``                 ``idle_o`` is high only with no transaction, line or beat left
========================== ==================================================================

Together these show that every line split is sent on R exactly once, in its
place, before its slot is reused. The harness also states 38 named strengthening
invariants (``h_*``), which tie the trackers, ID lists, split state, line
lists, slot owners, admission counts, active and next transaction and the R
queue to the harness's record. None of them is assumed.

The ``prove`` task of dv/port/formal/stk_port_release.sby is a k-induction by
smtbmc with bitwuzla at k = 3, which gives an unbounded proof. ``cover`` runs
smtbmc with yices to depth 16 and fails on an unreached point. The results are listed
below, from two runs of ``make formal-port`` recorded at revision da4f257,
while other jobs held the machine at a load average of 30 to 45. The harness
has since taken its environment rules from dv/formal/stk_fv_env.sv, and the
target passed inside ``.ci/run`` at a702cb5 (section 11.3) without recording
its task times. In the last run ``prove`` took 69 s and
``cover`` 13 s elapsed. The whole target took 14.5 minutes elapsed, 12 of
them in the Verilator build of ``test-port-fv``, and 4.2 minutes of processor
time. In the earlier run ``prove`` took 6.2 minutes elapsed.

==================== =============== ===================================== ============
Task                 Engine          Result                                Time
==================== =============== ===================================== ============
``prove``            smtbmc          Proved, k = 3, unbounded              69 s to
                     bitwuzla                                              6.2 min
``cover``            smtbmc yices    Every cover point reached, depth 16   13 to 32 s
==================== =============== ===================================== ============

The cover points are listed below with the step in which ``cover`` reaches
them.

==================== ================================================================ =====
Cover point          Shows                                                            Step
==================== ================================================================ =====
``c_two_ids``        Transactions of both IDs outstanding and split                   5
``c_out_of_order``   A line lands while an earlier line of its transaction has not    7
``c_slots_full``     Every slot held                                                  8
``c_partial_start``  A transaction starts part way through its split, holding every   10
                     slot
``c_id_pass``        A transaction ends while a transaction of the other ID accepted  10
                     before it is outstanding
``c_r_full``         The R output queue full with RREADY low                          14
==================== ================================================================ =====

The proof does not show that every line is eventually sent, because it
checks safety only. ``test-port-fv`` drains the port at the end of each run
and fails unless it is idle. The RTL's own concurrent assertions in the
``|->`` form are not read by the Yosys front end, so they are checked only in
simulation. The data check covers the 4 tag bits of each line, and the
rest of the word is checked by ``test-port``. At 8 slots and trackers the
induction step had not ended after 25 minutes, so no 8-slot task is part of
``make formal``. An earlier run of abc pdr on the harness without the
invariants had not ended after 8 minutes.

``test-port-fv`` runs every property and invariant of the harness as a
concurrent assertion in Verilator. dv/port/formal/tb_port_release_fv.sv drives
the harness with random stimulus that follows the environment rules, with the
AR, grant, return and RREADY rates changed every 1,000 cycles, for 20,000
cycles on seeds 1, 2 and 3, and then grants and returns every line. A run
fails on any assertion, if the port is not idle after the drain, with fewer
than 1,000 transactions, or if a line landing ahead of an earlier line, a full
slot set, a start part way through a split or one ID passing the other does
not occur. It is a prerequisite of ``test-port`` and ``formal-port``. The counts
recorded at revision 5235368 are listed below.

==== ============ ======= ============== ================= =========== =========
Seed Transactions R beats Early landings Cycles slots full Part starts ID passes
==== ============ ======= ============== ================= =========== =========
1    1,623        7,257   715            12,541            467         1,389
2    1,402        6,238   493            13,951            371         1,218
3    1,559        7,038   601            12,865            442         1,325
==== ============ ======= ============== ================= =========== =========

Two faults were planted in copies of ``stk_port_release``, never in the
design. With the ID order dropped from the pick, the simulation failed on
seed 1 at about cycle 100 and the induction failed, both at ``h_nxt``. With the admission condition dropped from the pick, the
simulation failed at about cycle 17 on the RTL's ``a_pick_admitted``, and with that
assertion also removed, on ``h_nxt_admitted``. The induction failed at
``h_nxt_admitted``.

9.8 Response buffer and crossbar
--------------------------------

``make formal-chan-rsp`` proves the channel response buffer alone and behind
the response crossbar. dv/chan/formal/stk_chan_rsp_fv.sv drives one
``stk_chan_rsp`` and keeps the scheduler's credit count, the lines issued and
not yet pushed, and a push and a delivery sequence number for every port.
The line type parameter is a small struct of channel, port and sequence
number in place of slot, RESP and data, which the buffer stores without
looking at. dv/chan/formal/stk_xbar_fv.sv places two such harnesses behind
one ``stk_xbar``, whose takes then replace the free takes. The sizes and the
environment are listed below.

========================== ==================================================================
Item                       Setting
========================== ==================================================================
Buffer (``rsp`` task)      4 lines, 4 ports, takes free in every cycle for any port that
                           holds a line, so every back-pressure pattern is included
Crossbar (``xbar`` task)   2 channels of 4 lines each, 4 ports. 4 lines keep up a take per
                           cycle, because a credit comes back 4 cycles after its read.
Reads                      Issued only against a credit. The scheduler starts with one
                           credit per line.
Pushes                     Once per issued read, to any port, after any delay of one cycle
                           or more
Reset                      Held in the first cycle, free afterwards
========================== ==================================================================

The environment rules are assumptions in the proof and assertions
(``a_env_legal``, with the take rule when the crossbar is absent) in
simulation. The properties are listed below. Every one is proved unboundedly.

==================================== ================================================================
Property                             Statement
==================================== ================================================================
``a_credit_range``,                  Credits never exceed the buffer size. Credits, lines owed, lines
``a_credit_conserved``,              held and lines in the output register add up to the buffer size,
``a_push_has_line``,                 every push finds a free line, and a credit returns exactly one
``a_credit_per_line``                cycle after each take.
``a_line_follows_take``,             A line leaves exactly one cycle after its take, belongs to the
``a_own_port``, ``a_push_order``     port taken and to this channel, and carries the next sequence
                                     number of that port, so no line is lost, repeated or misrouted
                                     and every port keeps push order.
``a_avail``, ``a_empty``             A port shows a line exactly when one is held for it in the
                                     next cycle, and ``empty_o`` is set exactly when none is held.
``a_take_legal``                     With the crossbar, every take names a port with a line.
``a_port_valid``, ``a_one_source``,  With the crossbar, every taken line reaches its port alone in
``a_routed_line``, ``a_own_port``,   the next cycle, unchanged, and each port receives the lines of
``a_port_order``                     each channel in push order.
``a_bounded_wait``                   With the crossbar, a port shown by a channel goes at most
                                     ``num_channels`` times ``num_ports`` matchings (8) unmatched.
==================================== ================================================================

The strengthening invariants walk every port's list from its head: the
k-th line is in use, holds the port's next sequence number plus k and lies
in no other list, the tail is the last line, and the counts match
(``h_line``, ``h_tail``, ``h_distinct``, ``h_used``, ``h_free_count``,
``h_held_sum``, ``a_port_count``, ``a_port_seq``). For the crossbar they tie
the route registers to the takes, and bound a waiting line's count plus the
turns until its channel is first plus ``num_channels`` for every port ahead
of it in the channel's pointer order by 7 (``h_wait``). None of them is
assumed.

The results of one run of ``make formal-chan-rsp`` at revision 4325a79 are
listed below, as elapsed time with processor time in parentheses. The machine
ran at a load average of about 30 during the run. The crossbar has since
registered its take (548bcc1) and both harnesses follow it (d4bd43c). The
target passed on that RTL inside ``.ci/run`` at a702cb5 (section 11.3),
which did not record its task times.

============== ================= ============ ============================================ ===============
Task           Harness           Engine       Result                                       Time
============== ================= ============ ============================================ ===============
``rsp``        stk_chan_rsp_fv   smtbmc       Proved, k-induction with k = 3, unbounded    73 s (25 s)
                                 yices
``rsp_cover``  stk_chan_rsp_fv   smtbmc       All five cover points reached at depth 16,   16 s (8 s)
                                 yices        a full buffer and one port holding every
                                              line in step 7, a sequence number wrap in
                                              step 12
``xbar``       stk_xbar_fv       smtbmc       Proved, k-induction with k = 3, unbounded    6.6 min (2.2 min)
                                 yices
``xbar_cover`` stk_xbar_fv       smtbmc       All four cover points reached at depth 16,   7 s (3 s)
                                 yices        a wait of 7 cycles without a take in step
                                              12
============== ================= ============ ============================================ ===============

Before the proofs, the target runs dv/chan/formal/tb_chan_rsp_fv.sv, which
drives both harnesses at the proof sizes with random traffic in phases of
full and light load, slow takes and one busy port, and a reset under traffic,
for 40,000 cycles on seeds 1, 2 and 3. Every property is a concurrent
assertion there, together with the assertions of the two modules. Each run
delivers about 25,000 lines from the buffer and about 52,000 through the
crossbar, and a run with fewer than 2,000 fails.

Two planted faults were run on copies of the RTL, outside the target. With
the head of a queue no longer taken from the push when a take empties the
queue, BMC fails ``h_line`` and ``h_tail`` in step 5. With the crossbar
pointer moved on every take instead of only when first, BMC (abc bmc3) of the
crossbar harness fails ``h_wait`` in step 9. The run stops at the first
failure, so it does not show whether ``a_bounded_wait`` itself fails at this
size. At 3 lines per channel the same fault gave no failure within 30 steps,
because a channel then cannot take a line in every cycle.

9.9 RMW old-data slots and poison
---------------------------------

``make formal-rmw`` proves ``stk_rmw`` against a harness
(dv/chan/formal/stk_rmw_fv.sv) that plays the scheduler and the read path.
It keeps the state of every entry (free, plain write, RMW waiting for its
read, read, filled, merged, written) and of every old-data slot (free,
owned by one entry, released by a skipped scrub). The sizes and the
environment are listed below.

========================== ==================================================================
Item                       Setting
========================== ==================================================================
Size                       4 entries, 2 old-data slots
WL                         Any static value from 4 to 7, chosen by the proof
Enqueue                    Any free entry, as a plain write, a partial write or a scrub.
                           The line follows one cycle later, with every strobe set for a
                           plain write and free strobes otherwise.
RMW read                   Once per partial write or scrub, into any free slot
Old line                   Once per read, after any delay of one cycle or more, with any
                           decoder class, ``outside`` and missing bit, and free data
WR                         A plain write from the cycle after its enqueue, an RMW from the
                           cycle after its ``rmw_done``
Release                    The harness frees an entry at ``wbuf_free``, a skipped scrub at
                           its ``rmw_done``, and a slot at ``rmw_free``
========================== ==================================================================

The environment rules are assumptions in the proof and assertions
(``a_env_legal``) in simulation. The properties are listed below.

==================================== ================================================================
Property                             Statement
==================================== ================================================================
``a_release_range``,                 A slot is released only while its owner's write is due to
``a_release_owned``                  release it or its scrub was skipped, so it is never released
                                     before the owner's old line has been read and never twice.
``a_release_at_write``,              The slot and the line of a written RMW are released in cycle
``a_line_release``                   W + WL - 2, and a line only then.
``a_skip_release``                   The slot of a skipped scrub goes at most 2 cycles without its
                                     release after its ``rmw_done`` (``h_skip_wait`` shows 1).
``a_done``, ``a_done_entry``         ``rmw_done`` follows every old line by one cycle, with its
                                     entry and with ``skip`` exactly for a scrub whose line is not
                                     ECC_CORRECTED with ``outside`` set, or is bad.
``a_wr_poison``                      ``wr_poison_o`` is set exactly at the WR of an RMW whose old
                                     line was uncorrectable, poison or missing.
``a_merge_due``, ``a_merge_poison``  The merged line reaches the encoder in cycle W + WL - 1, with
                                     its poison flag set exactly for such an RMW.
``a_word_due``                       The codeword is driven in cycle W + WL and in no other cycle.
``a_word_poison``                    The codeword's check bytes differ from those of its data by
                                     the poison pattern exactly for such an RMW, and are those of
                                     its data otherwise (simulation only).
==================================== ================================================================

The proof checks the poison flag at the encoder input and not in the
codeword, because the check bytes of a free 512-bit line made each step of
the solver take minutes. ``a_word_poison`` is compiled out of the proof
(WORD_CHECK 0) and runs in the simulation below. The strengthening
invariants tie the old-data poison flags and the poison bit of the
old-data buffer to the owner's old line, the skip mask to the released
slots, every stage of the issue delay line and the buffer read register to
the written entry of the right age, and the entry and slot records to each
other. None of them is assumed.

The results of one run of ``make formal-rmw`` at revision 4325a79 are listed
below, as elapsed time with processor time in parentheses, at a load average
of about 30. The harness has since taken its configuration from the shared
formal package (eb765e5), and the target passed inside ``.ci/run`` at
a702cb5 (section 11.3) without recording its task times.
With WL from 4 to 31 the induction step had not ended when the 600-second
limit stopped it, so the proof is limited to WL 4 to 7 and WL 8 to 31 is
checked only in simulation (known issues).

============== ================= ============ ============================================ ===============
Task           Harness           Engine       Result                                       Time
============== ================= ============ ============================================ ===============
``prove``      stk_rmw_fv        smtbmc       Proved for WL 4 to 7, k-induction with       1.9 min (1.2 min)
                                 yices        k = 4, unbounded
``cover``      stk_rmw_fv        smtbmc       All six cover points reached at depth 20,    10 s (7 s)
                                 yices        both slots held at a WR in step 5, a
                                              skipped slot waiting in step 9, a poisoned
                                              codeword in step 10
============== ================= ============ ============================================ ===============

Before the proofs, the target runs dv/chan/formal/tb_rmw_fv.sv with the
codeword check for 40,000 cycles at WL 4 (seed 1), WL 31 (seed 2) and a
random WL (seed 3, WL 5). The runs write about 14,400, 3,500 and 12,100
codewords, of which about a quarter are poisoned, and skip 700 to 3,100
scrubs. A run fails without a poisoned codeword, without a skip or with
fewer than 1,000 codewords.

The merged data itself is not checked by these harnesses. It is checked
against the old line and the strobes by the write path test of
``make test-chan`` (section 8 of the data path datasheet).

9.10 Refresh-management channel
-------------------------------

``make formal-rfm`` (dv/rfm/formal.mk) checks ``stk_rfm_chan`` against the
refresh-management unit datasheet. dv/rfm/formal/stk_rfm_chan_fv.sv places
the channel engine at 2 banks (one bank group of 2) and 2 table entries per
bank, with the full widths of counts, estimates, progress and rows, beside a
model of datasheet sections 3.1 to 3.3. The model keeps per bank the RAA
count with its floor and saturation, the table with its three update rules,
the refresh count with the window clear and the TRACK_WINDOW restart, and
the candidate, request and hold of the next cycle. Rows, tenants and commands
are free, so an ACT can come in every cycle to either bank, and the unit can
be reset in any cycle. The properties are listed below.

========================== ==================================================================
Property                   Claim
========================== ==================================================================
``a_raa_count``            RAA_COUNT of each bank equals the model's count, so every ACT,
                           REFAB, REFPB and RFM is counted exactly once
``a_hold``                 ``hold_o`` in cycle t + 1 is RAA(t) >= RAA_MMT, or ENABLE and
                           P(t-1) >= TRACK_THRESHOLD + TRACK_SLACK, with P from the model's
                           table
``a_request_stable``       A shown request stays until its naming command, or until a DRFM
                           request meets ENABLE clear
``a_held_shows_request``   A held bank shows a request, except in the cycle after a DRFM to it
``a_rfm_cause``            A newly taken RFM request had RAA >= RAA_IMT in the cycle it was
                           taken
``a_drfm_cause``           A newly taken DRFM request had ENABLE and P >= TRACK_THRESHOLD, and
                           names ROW, in the cycle it was taken
``a_request_form``         The kind is legal, and the row is 0 except in a DRFM request
``a_request``              ``req_o`` equals the model's request in every cycle
``a_raa_released``         Under the channel conditions below, RAA stays at or above RAA_MMT
                           for at most 2 x K cycles in a row
``a_hold_released``        Under the same conditions, ``hold_o`` stays high for at most
                           3 x K + 2 cycles in a row
========================== ==================================================================

The environment keeps the registers as the register slave accepts them
(refresh-management unit datasheet, section 7.3, with ``threshold_slack`` equal to
TRACK_THRESHOLD + TRACK_SLACK), changes TRACK_WINDOW only with its restart
pulse and only with ENABLE clear, and names a bank of the channel in every
bank command. Any register can change in any cycle. The progress harness
adds the channel conditions of datasheet section 9 with K = 3: no ACT to a
bank in a cycle after a held cycle, ACTs of a bank at least three cycles
apart, RFM and DRFM only as the shown request names them, every request
served by its third cycle, and registers that stay constant after reset.

The tasks of dv/rfm/formal/stk_rfm_chan.sby are listed below. Each has a
limit of 240 s, and a limit reached is a failure. The strengthening
invariants (``h_`` names) tie the unit's table RAM, update stage, summary
registers and refresh counts to the model, so that an induction step starts
from a reachable table. Those of the progress harness bound, for each
shown request, the cycles that the count and the hold can still last, and
keep at most one entry at the hold level while ENABLE is set. The
reachability tasks show a count run of the full 2 x K cycles and a hold of
2 x K + 1 cycles, which needs the table part. A hold of the full
3 x K + 2 cycles was not reached within depth 19, and the search at depth
20 was stopped after about four minutes.

=============== ======================== ============== ===================== ====================
Task            Settings                 Engine         Depth                 Target
=============== ======================== ============== ===================== ====================
``prove``       Registers in full range  smtbmc yices   k = 4, unbounded      ``make formal-rfm``
``bmc``         RAA_MMT and T + S at     smtbmc yices   8, keeps going after  ``make formal-rfm``
                most 6, windows of at                   a failure, bounded
                most 4 refreshes
``progress``    Channel conditions,      smtbmc yices   k = 4, unbounded      ``make formal-rfm``
                K = 3
``cover``       As ``bmc``               smtbmc yices   16                    ``make formal-rfm``
``cover_serve`` As ``progress``, levels  smtbmc yices   16                    ``make formal-rfm``
                and windows as ``bmc``
=============== ======================== ============== ===================== ====================

Before the tasks, the target runs tb_rfm_chan_fv.sv in Verilator on seeds
1 to 3, 40,000 cycles each, with every property as a concurrent assertion.
One harness takes free commands, register writes, ENABLE changes and
TRACK_WINDOW writes, and the other follows the channel conditions and also
checks ``a_hold_released``. A seed passes only when no assertion fails,
including those inside the RTL, and a minimum of holds, served DRFMs,
window clears, restarts and served mitigations was seen.

At this revision ``make formal-rfm`` fails, because ``stk_rfm_chan``
predates the revision of the datasheet that the properties follow. The
failures fall into the four cases below. The first three were each seen in
a short BMC trace, the candidate case in a variant of ``bmc`` with ENABLE
held set and no TRACK_WINDOW write, which is not part of the target.

============================================ ==================================================
RTL behaviour                                Properties that fail
============================================ ==================================================
ENABLE clear also removes the count hold     ``a_hold``, ``a_request``, ``a_raa_released``,
and the RFM requests                         ``a_request_stable``, ``h_raa_budget``,
                                             ``h_raa_level``, ``h_raa_no_act``, and
                                             ``c_disabled_held`` is unreached
Candidate 1 covers only the table, so a      ``a_request``, ``h_none_after_drfm``
DRFM cycle can take an RFM request
``window_restart`` is not used, so a         ``h_table``, ``h_summary``, ``h_ref_count``,
TRACK_WINDOW write clears neither the tables ``h_empty``, ``a_drfm_cause``, ``a_request``,
nor the refresh counts                       ``a_hold``
RTL assertions ``a_disabled`` and            Simulation only
``a_hold_level`` state the old ENABLE rule
============================================ ==================================================

The RTL assertion ``a_request_stable`` of bank 1 also fails in Verilator
while ``req_o`` of that bank is steady (seed 1, from the first cycles), and
the harness's ``a_request_stable`` of the same bank holds. This looks like
a sampling fault of Verilator for ``$stable`` of that struct, which was not
pursued. It fails the simulation step whatever the RTL.

At this revision the whole target ends in 37 s. A copy of the two RTL
files with the four changes of the revision passed every task, run one
after the other (``prove`` in 35 s, ``bmc`` 11 s, ``progress`` 59 s,
``cover`` 3 s, ``cover_serve`` 7 s), and every harness property in
simulation. The proofs do not cover the tenant and saturation events
(``evt_o``), the register slave, the tenant counts, sizes other than 2
banks and 2 entries, or register and ENABLE changes during the progress
bounds. The RTL's own concurrent assertions are not part of the proofs,
because they sit under ``ifndef SYNTHESIS`` and read_slang defines
SYNTHESIS. Only simulation checks them.

``make formal-rfm`` passed at revision 88cfa88, with the channel RTL brought to
the reviewed datasheet: the three simulation seeds, then ``prove`` in 41 s,
``bmc`` in 11 s, ``progress`` in 135 s, ``cover`` in 4 s and ``cover_serve``
in 7 s of elapsed time, 3.5 minutes in all beside a layout on the same
machine. The properties do not cover the tenant and saturation events of
``evt_o``, the register block or the tenant counts, other sizes than 2 banks
and 2 entries, or register changes during the progress bounds. The RTL's own
assertions under ``ifndef SYNTHESIS`` are not part of the proofs, because
read_slang defines SYNTHESIS, and run only in simulation. The progress
assumptions drop a trace in which two banks' service deadlines fall in one
cycle, because the channel issues one row command per cycle.

10 Gate-level checks
====================

10.1 Comparison of a unit's netlist with its RTL
------------------------------------------------

``make gate SYN_TOP=<module>`` runs the netlist of one unit beside its RTL in
Icarus, from X, and compares every output bit in every cycle. The netlist is
the routed one of ``make pnr`` unless ``GATE_NETLIST`` names another, and a
missing netlist fails the target. ``make pnr`` runs the check after every
layout (README, Layout). The check is the same for every unit and holds no
expected value of its own, because the RTL gives every reset value.

The RTL side is the unit as the synthesis flow reads it. dv/gate/stk_gate_rtl.tcl
reads the unit's file list with read_slang, with ``SYNTHESIS`` and
``STK_RAM_MACROS`` defined and the top parameters of ``VERILOG_TOP_PARAMS``
(``PNR_PARAMS_<unit>`` of syn/pnr.mk unless the command line sets it), applies
syn/stk_rest.tcl to a layout top, and writes the result after ``proc`` and
``flatten`` as one word-level module ``<unit>_rtl``. No flop or memory of it
has an initial value, so the RTL side also starts from X and a register
without reset stays unknown until it is loaded. The top module of the
netlist is renamed ``<unit>_gate``. Both sides instantiate the same
register-file macros, which run on the models of dv/ram, and the netlist runs
on the platform's cell files (``*RVT*.v`` and empty.v). Icarus does not time
their specify blocks.

The word-level RTL is used because Icarus 13.0 cannot read the unit sources.
``make gate-rtl-icarus SYN_TOP=<module>`` compiles a unit's own file list in
Icarus, and at revision 72a1e33 it failed for every one of the 32 units of
the layout table with the same first error, a syntax error at the named
assignment pattern of the configuration constant ``STK_CFG_AXI`` in
``stk_pkg``. Icarus stops at that error, so later constructs it would refuse
were not looked for. The layout tops exist only after syn/stk_rest.tcl in any
case. The word-level module keeps the registers, resets and memories of the
RTL, and every case statement in it becomes a chain of ternaries, so that an
unknown select merges both arms as the gates do, where a Verilog case
statement would take its default arm. Both sides come from the same
read_slang elaboration, so a fault of that front end is on both sides and is
not found by this check (Known Issues, section 1).

dv/gate/stk_gate_ports.py reads the ports of both modules, fails unless they
are equal in name, direction and width, and writes the declarations, the two
instances and the input task that the testbench dv/gate/stk_gate_tb.sv
includes. Every input is driven into both sides. A run has the three phases
below, and the cycle counts and seed can be set on the command line.

========== ===================== ==============================================================
Phase      Cycles                Inputs
========== ===================== ==============================================================
Reset      5 (GATE_RESET_CYCLES) Zero. ``rst_ni`` falls 1 ns after time zero, so cycle 0 is
                                 compared with only the asynchronous reset applied
Idle       20 (GATE_IDLE_CYCLES) Zero, with ``rst_ni`` high
Random     500                   Random, seed GATE_SEED (1 by default). In every cycle each
           (GATE_RANDOM_CYCLES)  input takes a new value with a chance drawn every 50 cycles
                                 from 100, 25, 5 and 1 %, so that settings hold long enough
                                 for timers and state machines to move
========== ===================== ==============================================================

Inputs change at the falling edge, and every cycle is compared 1 ns before
its rising edge (cycle 0 at 4 ns). Each output bit is judged as follows.

=============================== ========================= ==============================
RTL bit                         Netlist bit               Result
=============================== ========================= ==============================
0 or 1                          The same value            Passes
0 or 1                          The other value, X or Z   Fails
X or Z                          Any                       Not compared in that cycle
X or Z in every cycle of a run  Any                       Fails, unless the run has no
                                                          random phase
=============================== ========================= ==============================

A data register without reset is therefore compared from the cycle in which
the RTL loads it, and a missing reset in the netlist shows as an X where the
RTL is known. A register that lacks its reset in the RTL as well is found
only if it leaves an output unknown for the whole run. The log gives the bit-cycles
compared, the output bits never known in the RTL, the bit-cycles in which a
bit that had been known was unknown again in the RTL, and the output bits
seen both at 0 and at 1, which shows how much of the unit the random phase
moved.

Three units read storage without reset that their interface never lets them
read before writing, and random inputs would make them read it. Each has an
include under dv/gate/rules that holds the inputs to the rules of its
parent. Without it, on seed 1 and the synthesized netlists, 529 of the 558
output bits of ``stk_port_release`` were never known in the RTL and its
netlist was unknown at two bits where the RTL was known, ``stk_port_tq``
failed in 1,381 bit-cycles from cycle 320 on, after random grants had popped
lists that held nothing, and ``stk_rmw`` passed with 124,992 of its bit-cycles
unknown again from lines read before they were written. The rules are listed
below. Icarus cannot read ``stk_pkg``, so each include gives the bit places of
the packed fields it drives, and it stops the run with a failure when the
port widths differ from those it was written for. A field moved inside a port
of unchanged width would not be noticed.

===================== ================================================================
Unit                  Rule in the random phase
===================== ================================================================
``stk_rmw``           ``wl_i`` stays at 6, the reset value of WL. A WR is issued only
                      for a write-buffer line that an enqueue has written, and an RMW
                      WR only for a slot that has been filled (Data Path datasheet,
                      sections 2.1 and 2.4)
``stk_port_tq``       An entry is pushed only while it is not queued, with a slot below
                      the eight trackers of ``STK_CFG_AXI_PORT_PNR``. Each channel
                      grants at most one presented head, at 50 %
``stk_port_release``  The read path of the AXI port (AXI host port datasheet, sections
                      6.4 and 7), as listed in the next table
===================== ================================================================

The rules of ``stk_port_release`` are given below. The AR and R ready rates
are drawn every 100 cycles.

============================== =========================================================
Inputs                         Rule in the random phase
============================== =========================================================
``alloc_*``                    An AR is attempted at a rate of 2 to 31 % and taken only
                               while ``alloc_avail_o`` is high and its ID, one of four,
                               has no read outstanding of another tenant. Seven in
                               eight ARs of an ID with a read outstanding carry that
                               read's tenant. Bursts are of 1 to 8 beats of a random
                               size and start, one in eight of up to 16 one-beat lines
                               and one in 32 of up to 64 one-beat lines, more than the
                               eight response slots
``link_*``                     One burst is split at a time, the oldest waiting burst
                               of a random tenant first. A line is linked in four of
                               five cycles while a slot is free, into the lowest free
                               slot
``admit_*``                    Each channel grants at 40 % a line that is linked and
                               has not been granted or refused
``arrive_b_*``                 Such a line is refused at 4 % and lands as DECERR
``arrive_a_*``                 A granted line that has not landed lands at 60 %
``arrived_i``, ``decerr_i``    Kept as the response buffer keeps them
``r_ready_i``                  Asserted at a rate of 30 to 100 %
``rd_resp_i``, ``rd_data_i``   Random
============================== =========================================================

The deliberate test bugs of dv/gate/faults.tsv are listed below. They are
planted faults for checking the check, never a switch in the product.
``make gate-faults SYN_TOP=<module>`` first runs ``make gate`` on the unit as
it is, which must pass, then applies each row of the unit to a copy of the
netlist or of the RTL file and runs the comparison again. A row counts as
caught only when the comparison fails on it, so a build error or a fault that
was not applied fails the target.

==== ========= ================ ======================================= ==================================
Row  Unit      Kind             Fault in the copy                       Caught on the routed netlist
==== ========= ================ ======================================= ==================================
g01  stk_ref   Netlist          RESETN of the flop ``owed_o[0]`` tied   Cycle 0 in reset, ``owed_o[0]`` X
                                high                                    against 0 in the RTL
g02  stk_ref   Netlist          ``overrun_o`` inverted at the top of    Cycle 0, 1 against 0
                                the netlist
g03  stk_ref   RTL only         Reset value of ``owed_q`` changed from  Cycle 0, ``owed_o[0]`` 0 in the
                                ``'0`` to ``'1`` (line 97 of            netlist against 1 in the RTL
                                stk_ref.sv)
g04  stk_init  Netlist          RESETN of the flop ``state_q[2]`` (one  Cycle 0, ``busy_o`` X against 0
                                bit of the one-hot state) tied high
g05  stk_init  Netlist          ``done_o`` inverted at the top of the   Cycle 0, 1 against 0
                                netlist
g06  stk_init  RTL only         Reset state changed from ``INIT_IDLE``  Cycle 0, ``done_o`` 0 in the
                                to ``INIT_DONE`` (line 129 of           netlist against 1 in the RTL
                                stk_init.sv), an enum field
==== ========= ================ ======================================= ==================================

stk_ref clears its counts while ``enable_i`` is low, so the flop of g01 loads
0 at the first clock edge in reset, and g01 shows only in cycle 0, before any
edge. A probe run outside the tree removed the reset of each of the 59
flops of the routed stk_ref netlist in turn (``make gate-faults`` with
``GATE_FAULTS`` set to a table of all of them). Only the five flops of
``owed_o`` were caught, all in cycle 0. The other 54 load a known value at
the first clock edge in reset, because stk_ref clears its phase, count and
round state while ``enable_i`` is low and loads ``pending_q`` and ``over_q``
in every cycle, so no output differs after that edge. A missing reset is
therefore found only where it reaches an output before the first edge or
leaves a register that the inputs of the reset phase do not load. The same
probe on the routed stk_init netlist caught 10 of its 60 flops, the five
bits of ``index_q`` and five of the six bits of the one-hot state. The
other 50 (the idle bit of the state, the timer, the wait count and the
time-out enable) changed no output in the run.

The comparison was run at revision e06b635, whose RTL is that of 72a1e33,
on seeds 1 and 2. The five small units below were laid out again by ``make
pnr SYN_TOP=<module>`` for it (section 12.6), and their routed netlists
pass ``make gate`` on both seeds. ``make gate-faults`` passes for stk_ref
and stk_init on their routed netlists at revision 68d14e4, with every row
caught.

================ =========== ======================== ========================
Unit             Output bits Seen at 0 and 1, seed 1  Seen at 0 and 1, seed 2
================ =========== ======================== ========================
stk_power        32          7                        7
stk_ref          13          13                       13
stk_init         31          19                       19
stk_regs_err     139         113                      125
stk_ecc_forney   8           8                        8
================ =========== ======================== ========================

The 28 layouts of the layout table at 2,777 ps (revision ec2407a) ran the
comparison on seed 1 inside ``make pnr``, and their routed netlists pass it.
The routed netlist of stk_rfm passes the comparison of revision 7cea706
(section 12.7). The routed netlists of the nine units laid out at 2,780 ps
only have not run it. Every unit of the layout
table was synthesized at this revision (``make synth-netlist
SYN_TOP=<module>``, one at a time) and passes ``make gate
SYN_TOP=<module> GATE_NETLIST=build/syn/<module>/results/asap7/<module>/base/1_2_yosys.v``
on seeds 1 and 2, with no output bit left unknown in the RTL. The synthesized
netlists and the output bits that the random phase moved are listed below.

==================== ====== =========== ================= =================
Unit                 Cells  Output bits Seen at 0 and 1,  Seen at 0 and 1,
                                        seed 1            seed 2
==================== ====== =========== ================= =================
stk_power            730    32          7                 7
stk_ref              881    13          13                13
stk_init             2,420  31          19                19
stk_elog             7,189  77          52                53
stk_ecc_enc          9,271  578         578               578
stk_xbar             5,542  2,100       2,100             2,100
stk_regs_err         1,491  139         113               125
stk_regs_ecc         1,910  140         115               114
stk_regs_timing      5,058  274         178               145
stk_regs_map         3,727  634         39                50
stk_core_wsel        5,087  581         581               581
stk_poison_rec       3,980  7           6                 6
stk_regs_qos         4,885  579         295               298
stk_regs_conflict    5,264  1           1                 1
stk_ecc_init         5,729  290         277               277
stk_ecc_erasure      6,286  411         252               1
stk_ecc_bm_stage     10,636 289         289               289
stk_ecc_syndrome     10,172 65          65                65
stk_chan_rsp         2,447  528         528               528
stk_qos              10,473 82          81                81
stk_scrub            16,747 249         136               133
stk_amap             13,587 28          27                27
stk_regs_cnt_tenant  7,498  128         29                23
stk_rmw              14,281 599         599               599
stk_ecc_chien        14,933 1,109       1,109             1,109
stk_regs_cnt_rest    9,186  514         116               151
stk_ecc_forney       862    8           8                 8
stk_bank             35,488 992         508               569
stk_chan_rest        6,430  2,885       2,884             2,884
stk_port_tq          20,575 667         516               442
stk_port_release     16,187 558         544               545
stk_port_txq         8,520  658         657               631
==================== ====== =========== ================= =================

The counts show where random inputs reach little. The register groups take
few well-formed APB writes, so most of their outputs keep their reset values
(``stk_regs_map`` 39 of 634 bits), and on seed 2 the erasure bank
``stk_ecc_erasure`` moved one output bit in the whole run. A bit that never
moves is still compared in every cycle, but only at its reset value. In
``stk_port_tq`` 103,727 bit-cycles became unknown again on seed 1, against
200,605 compared. In a sample of every 50th cycle they were all bits of
``adm_req_o`` and ``wr_index_o``, the data of the heads and of the write
index, which the RTL loads from list entries without reset. stk_sched, stk_port_axi_rest and the whole ports
stk_port_axi and stk_port_nat, which have no row in the layout table, were
not run.

10.2 Top-level test of the synthesized netlist
----------------------------------------------

``make gate-top`` (dv/gate/unit.mk, outside CI) runs the stk_axi top-level
testbench of section 1 on a netlist of the synthesis flow. The netlist of the
shipped configuration holds about 2.7 million cells, which does not build in
Verilator in the memory and time of the team's machine, so the test uses a
reduced configuration, ``stk_gate_pkg::STK_CFG_GATE``
(dv/gate/stk_gate_pkg.sv). Its ports, channels, tenants, widths and bank
geometry are those of ``STK_CFG_AXI``, because the testbench is written for
them, and only depths that the configuration struct lets vary are smaller. The fields that differ are listed below.

==================== ============= ============= ====================================
Field                STK_CFG_AXI   STK_CFG_GATE  Effect in the testbench
==================== ============= ============= ====================================
``queue_depth``      64            16            The write-batch high watermark (32
                                                 at reset) is never reached, so write
                                                 mode is entered only when no read
                                                 waits, besides the age caps
``rd_outstanding``   128           16            Bursts longer than 16 lines hold
                                                 every response slot of the port
``wr_outstanding``   64            16            Fewer write lines in flight per port
``chan_rsp_depth``   32            8             Fewer response credits per channel
``rmw_depth``        16            4             Fewer partial writes merged at once
``init_table_depth`` 32            8             The testbench programs 4 entries
==================== ============= ============= ====================================

The testbench is not changed. The build substitutes a module ``stk_axi`` of
its own (dv/gate/stk_axi_gate.sv) for the RTL file list. It takes the CFG
parameter and ignores it, packs the struct ports and connects them to
``stk_gate_axi`` (dv/gate/stk_gate_axi.sv), which is the synthesis top: the
RTL ``stk_axi`` at ``STK_CFG_GATE`` behind packed ports. The testbench reads
the scheduler's row command, held ACT and entry state and the admission
requests by hierarchical name for the lane breakdown of ``random_util``. The
netlist has no such names, so the wrapper gives that probe an idle lane and
an empty queue. No check of ``smoke`` or ``random`` reads it. The wrapper
with the entry-state names passes a Verilator lint of the file set of ``make
gate-top-rtl`` (revision dfbbedd), and has not been built against a netlist.

Elaboration gives every instance its own copy of its module, so a
hierarchical synthesis alone would still synthesize each channel. Before
synthesis, dv/gate/stk_gate_share.tcl points every copy whose body equals
another one, up to the numbering of generated names, at a single module. The
1,169 elaborated modules become 312, and the four channels become one
``stk_chan`` module instantiated four times. The flow's hierarchy pass then
keeps the modules above 1,000 gate equivalents (the platform default) and
flattens the rest into them, which leaves 70 modules in the netlist.

The netlist is too large for one Verilator build on the team's machine, so
dv/gate/stk_gate_split.py writes each netlist module to its own file under a
plain name. The channel and each of the four ports are built first as
Verilator libraries (``--lib-create``), and the testbench build links them.
Verilator finds the module files through ``-y``, so each build reads only
the modules below its own top. dv/gate/stk_gate_guard.sh runs every build in
a session of its own and stops it when less than 2 GB of the machine's
memory remains available (``GTOP_MIN_AVAIL_GB``), and it reports the peak
resident memory of the build.

The steps of ``make gate-top`` are listed below. Each step is a make target
of its own (``make gate-top-build``, for example), and each one fails
``make gate-top`` if it fails. The synthesis first waits for 8 GB of
available memory (``GTOP_MEM_GB``), and every Verilator build of the netlist
for 9 GB (``GTOP_BUILD_MEM_GB``), which is the channel library's peak and
3 GB to spare.

======================== ================================================================
Step                     Action
======================== ================================================================
``gate-top-synth``       ``make synth-netlist SYN_TOP=stk_gate_axi`` with
                         ``VERILOG_TOP_PARAMS="CFG stk_gate_pkg::STK_CFG_GATE"``,
                         ``SYN_CORES=1`` and ``SYNTH_HIERARCHICAL=1``, identical
                         modules shared, RAMs above 4,096 bits on the register-file
                         macros. The step fails unless ``stk_chan`` is one module
                         instantiated four times and ``stk_ecc_dec`` one module
                         instantiated once, and it reports the cell count.
``gate-top-build``       ``make gate-top-seq-models``, then Verilator libraries of
                         ``stk_chan`` and the four ``stk_port_axi`` modules, then the
                         build of the testbench, the wrapper and the rest of the
                         netlist, with the platform's combinational RVT cell models,
                         empty.v, the sequential cell models of dv/gate and the
                         register-file models of dv/ram, ``--x-initial unique`` and
                         ``--x-assign unique``, C++ at -O1
``gate-top-run``         ``smoke:1`` and ``random:1`` (``GTOP_RUNS``) by
                         dv/top/run_top.sh, with a limit of four hours per run
======================== ================================================================

The platform's fakeregfile Verilog models have a single address and clock
(``addr_in``, ``clk``), while the macros' Liberty views, and so the netlist,
have separate read and write ports. The register-file models of dv/ram follow
the Liberty pins and are used instead.

``make gate-top-rtl`` builds the same wrapper and configuration on the RTL,
with ``STK_RAM_MACROS`` and the same register-file models, and runs the same
tests. The RTL ``stk_axi`` is compiled from a copy renamed ``stk_axi_rtl``,
because the wrapper takes its name. A netlist failure that the RTL run does
not show is a fault of the netlist or of the wrapper.

``make gate-top-elab`` runs the design as the synthesis step reads it. It
runs the flow's elaboration with the modules shared, writes the result as
word-level Verilog (Yosys ``proc``, ``memory -nomap`` and ``bwmuxmap``,
before any technology mapping) and passes it through ``gate-top-build`` and
``gate-top-run`` with the same split, library boundaries, flags and runs as
the netlist. It needs about ten minutes and 1 GB, and it waits for 3 GB of
available memory (``GTOP_ELAB_MEM_GB``). When it passes and the netlist
fails, the fault lies in technology mapping, the cell models or the
simulation of the cells. When both fail, it lies in how synthesis reads the
RTL, in the module sharing, in the split or in the library flow, and the
word-level design can be changed and rebuilt in minutes to find it.

``read_slang`` drops every write to a ``ref`` argument of a function and
reads a ``const ref`` argument as unknown, without a warning. ``make lint``
therefore searches the slang AST of each shipped build for ``ref`` arguments
and ports (syn/stk_ref_args.py) and fails on any. ``make gate-top-ref-case``
reads the smallest such case (dv/tests/cases/read_slang_ref.sv) and fails
while the tool still drops the writes (Known Issues, section 2).

Verilator 5.052 simulates the UDP of the platform's flop with asynchronous
set and reset (``DFFASRHQNx1_ASAP7_75t_R``) out of step with the other
flops, so a flop that samples it, or that it samples, can take a value of
the wrong cycle. The Verilator builds of the netlist therefore leave out the
platform's sequential cell file and use dv/gate/stk_gate_seq_cells.v, which
models each of its cells with an ``always`` block under the same name and
pins. A cell of the netlist without a model stops the build. The model of
``DFFASRHQNx1_ASAP7_75t_R`` leaves set or reset only at a clock edge, and a
run in which SETN and RESETN are both low stops, because the netlist ties
one of them high. ``make gate-top-seq-models`` runs the smallest case
(dv/tests/cases/asap7_seq_udp.sv), in which every flop of a chain of both
kinds must show its source's value of the cycle before, in Icarus with the
platform's cell files, which checks the case, and in Verilator with the
models. ``gate-top-build`` runs it first, and it removes libraries that were
built with other cell or macro models. ``make gate-top-seq-case`` adds the
Verilator run with the platform's UDPs and fails while Verilator runs them
out of step (Known Issues, section 1).

10.3 Results
------------

The first runs were made on revision e8bccb3 and are listed below. The
machine was shared with CI, layouts and other builds.

====================== ================================================= =========================
Target                 Result                                            Time
====================== ================================================= =========================
``make gate-top-rtl``  ``smoke:1`` and ``random:1`` passed             3 min with the build,
                                                                         runs 1 s and 8 s
``gate-top-synth``     Passed. 1,668,446 cells, of which 200 are         39 min
                       register-file macros. ``stk_chan`` is one module
                       instantiated four times
``gate-top-build``     Passed. Channel library and four port libraries,  Channel 31 min of
                       then the testbench build                          verilation, ports 8 to
                                                                         14 min each at 4.3 to
                                                                         4.5 GB, testbench
                                                                         11 min
``gate-top-run``       ``smoke:1`` and ``random:1`` failed right after   Seconds
                       init. Every channel issued REFAB every two
                       cycles, and ACT and RD closer than T_RCD_RD
====================== ================================================= =========================

Two changes made the build fit. Verilator by default joins the C++ files of
a model into one unit per build job, and one such unit of the channel took
cc1plus past 3 GB within two minutes, so every file is now compiled on its
own (``--output-groups 0``, about 0.35 GB each). The channel library's
earlier attempt had also been stopped by the memory guard while its first
compile units grew. A library whose archive exists is kept, and one whose
C++ was written but not compiled is only compiled, so a build stopped by the
guard goes on from where it stopped. Several steps above were stopped that
way beside CI and resumed. The testbench build leaves out the coverage files
of the top-level testbench, whose binds name RTL modules that the netlist
does not hold.

Verilator's time on this netlist grows faster than the cell count. In
``--stats`` runs of single netlist modules outside the target, with the
library build's flags, module inlining took 14 s of 46 s for ``stk_ecc_chien``
(14,823 cells) and less than 0.9 s of 13 s for the first
``stk_ecc_bm_stage`` (7,367 cells).

The synthesis without module sharing was not tried. The flat synthesis of
the earlier revision was stopped by the out-of-memory killer at 6.0 GB after
59 minutes.

The cause of the failure was found on revision 36106aa, whose
``stk_bank_ready`` is that of e8bccb3, with the elaborated design in place of
the netlist. The steps are listed below in the order they were run. Times
are elapsed, and memory is the peak resident size of the largest process.
Steps 2 to 4 were run by hand with the commands that ``make gate-top-elab``
now runs, step 4 without the sharing script.

==== ================================================== ============================= ======================
Step Build                                              Result                        Time and memory
==== ================================================== ============================= ======================
1    Three small tops, each with a ``--lib-create``     The library saw every value   Seconds
     library: a register reset to a nonzero value       as the plain build did, in
     feeding the library, the same with ASAP7           and after reset
     ``DFFASRHQNx1`` flops set and reset on both
     sides, and inputs of 8, 64 and 300 bits
2    Elaborated design with sharing, split, channel     ``smoke:1`` and ``random:1``  Elaboration 45 s at
     and port libraries                                 failed as the netlist did,    1.05 GB, channel
                                                        REFAB every two cycles from   library 44 s at
                                                        cycle 348 of ``smoke``        0.58 GB, each port
                                                                                      20 to 28 s at 0.30 GB,
                                                                                      testbench 60 s
3    The files of step 2 in one build, no libraries     Failed in the same way        5.5 min at 2.3 GB
4    Elaborated design without sharing, eight           Failed in the same way        Channel libraries 50
     libraries                                                                        to 81 s, testbench 92 s
5    Step 2 with prints in the word-level channel       The committed set and the     Minutes per change
                                                        refresh credit were right,
                                                        and the REFAB spacing of 500
                                                        clocks reached the channel
                                                        timer, but ``stk_bank_ready``
                                                        showed REFAB ready in every
                                                        cycle
6    Step 2 with ``stk_bank_ready`` fixed (5078359)     Both runs passed              Channel library 56 s,
                                                                                      testbench 125 s
==== ================================================== ============================= ======================

Verilator passes every non-clock input of a library in one call, from an
``always_comb`` block that runs at time zero and on every change, so a value
set in reset reaches the library (step 1). Steps 3 and 4 cleared the library
boundary and the module sharing as causes. The cause was in how synthesis
reads the RTL. ``stk_bank_ready`` merged its readiness views through a
function ``put`` that wrote two slot lists through ``ref`` arguments, and
``read_slang`` dropped those writes. Every list therefore kept its free
value, and every command was ready in every cycle, whatever the timers held.
The function now returns the updated lists. No other ``ref`` argument is in
the RTL (``make lint``). After the fix, ``random:1`` of the elaborated design
counted the same 4,304 read lines, 4,236 write lines, 264,605 compared bytes
and 99 DECERR beats as ``make gate-top-rtl``.

With the error limit lifted, ``random:1`` of step 2 reported 11,964 errors,
every one of them a PHY timing error, and no response that the scoreboard
refused. The DECERR inside a tenant's window that the netlist of e8bccb3
returned was therefore not reproduced, and its cause was not traced.
The netlist run with the sequential cell models below passes without it.

The runs after the fix are listed below.

====================== ======== ============================================== ==========================
Target                 Revision Result                                         Time and memory
====================== ======== ============================================== ==========================
``make gate-top-rtl``  5078359  ``smoke:1`` and ``random:1`` passed            3.9 min with the build
``make gate-top-elab`` 5078359  ``smoke:1`` and ``random:1`` passed            7.5 min, of which 2 min
                                                                               waiting for memory.
                                                                               Elaboration 1.06 GB,
                                                                               each build below 1.5 GB
``make gate-top-elab`` 66ff357  Run in a copy with the ``stk_bank_ready`` of   9 min
                                36106aa. Both runs failed as in step 2, with
                                REFAB every two cycles from cycles 348 and
                                340
``gate-top-synth``     66ff357  Passed. 1,677,169 cells, of which 200 are      19 min after 39 min of
                                register-file macros. ``stk_chan`` is one      waiting for 12 GB. Yosys
                                module instantiated four times                 16 min at 1.41 GB, the
                                                                               database step 48 s at
                                                                               4.19 GB
``gate-top-build``     66ff357  Channel library and the libraries of ports 0   Channel 19.5 min of
                                and 1 built. The build was stopped during the  verilation at 6.2 GB,
                                library of port 2 to leave the machine to CI,  ports 6 min each at
                                and it was not finished                        4.2 GB
``gate-top-run``       66ff357  Not reached
====================== ======== ============================================== ==========================

The first run of ``make gate-top-elab`` was made from the working tree of
5078359 with the target as it was then committed in 66ff357. The RTL change
was also checked by ``make test-bank``, ``make lint``, ``make elab``, ``make
test-top`` (75 runs, 25 min with the build) and ``make test-top-nat`` (15
runs, 12 min with the build), which all passed on the RTL of 5078359.

The netlist of bee9f94 (``make gate-top`` outside this clone) passed reset,
the APB set-up and init, and then ``random:1`` failed. From cycle 346 the
first reads inside a tenant's window returned DECERR on every port, and from
cycle 478 the PHY model saw write data off WL after the WR on every
channel, followed by read data mismatches. The steps that found the cause
are listed below.

==== ================================================== ==================================
Step Build                                              Result
==== ================================================== ==================================
1    ``make gate-top-elab`` at bee9f94                  ``smoke:1`` and ``random:1`` passed
2    The netlist's testbench build with the RTL         The outputs of both agreed up to
     ``stk_regs`` beside the netlist's, its inputs      cycle 162, where the print limit
     taken from the netlist's instance, and every       ended the comparison, except PRDATA
     output compared in every cycle (libraries of the   and ``map_conflict_o``. PRDATA
     netlist run, 12 min build)                         differed in the access phases of map
                                                        writes, several times holding the
                                                        value being written where the RTL
                                                        held the one before
3    dv/tests/cases/asap7_seq_udp.sv, a chain of        Icarus passed. Verilator got 31 of
     DFFHQx4 and DFFASRHQNx1 cells, in Icarus and       64 cycles wrong with the platform's
     Verilator with the platform's cell files, and in   cells and passed with the models
     Verilator with dv/gate/stk_gate_seq_cells.v
==== ================================================== ==================================

PRDATA comes from a flop without reset that is loaded from registers with
an asynchronous reset, which the netlist maps to DFFHQx4 and DFFASRHQNx1.
Verilator 5.052 evaluates the UDP of DFFASRHQNx1 out of step with the other
flops, so the netlist ran with flops that took values of the wrong cycle,
and the word-level design, which has no cells, did not. The Verilator builds
of the netlist now use the models of dv/gate/stk_gate_seq_cells.v (section
10.2). The netlist was not synthesized again for that step, because the
fault lies in its simulation.

The run with the models is listed below. It was made with ``make gate-top``
at revision dedd8a4 in a clean clone, with nothing else running on the
machine.

======================= ====================================================== =====================
Step                    Result                                                 Time and memory
======================= ====================================================== =====================
``gate-top-synth``      Passed. 1,697,047 cells, of which 200 are              15 min, about 4 GB
                        register-file macros. 1,437 elaborated modules         (lowest available
                        shared into 315, and ``stk_chan`` is one module        memory 19.2 GB)
                        instantiated four times
``gate-top-build``      Passed. ``gate-top-seq-models`` passed in Icarus       Channel 8 min at
                        and Verilator, 73 netlist modules in 5 blocks, the     5.3 GB, ports 3 min
                        channel library, four port libraries and the           each at 2.9 to
                        testbench build                                        3.2 GB, testbench
                                                                               5 min at 4.3 GB,
                                                                               24 min in all
``gate-top-run``        ``smoke:1`` passed (5 read and 3 write lines, 1,371    4 s and 28 s, at
                        cycles). ``random:1`` passed (4,495 read and 4,373     49 MB and 65 MB
                        write lines, 277,950 bytes compared, 98 DECERR beats
                        expected by the scoreboard, 8,306 cycles)
======================= ====================================================== =====================

The whole target took 39 minutes. The DECERR beats are those of reads and
writes outside the tenants' windows that the random test sends on purpose,
and none falls inside a window. The DECERR inside a window that the netlist
of bee9f94 showed came from the cell simulation. Whether the one of e8bccb3
came from the ``ref`` fault or from the cell simulation, both removed since,
was not traced.

10.4 Reset from X of the whole netlist
--------------------------------------

``make gate-top-x`` (dv/gate/unit.mk, outside CI) runs the comparison of
section 10.1 on the netlist of ``gate-top-synth``: the word-level RTL of
``stk_gate_axi`` at ``STK_CFG_GATE`` beside the netlist in Icarus from X,
with the cell files and register-file models of ``make gate``, the
platform's sequential UDPs included. Every input is held at zero, which is
the idle value of each, for 16 cycles in reset and 256 after, and there is
no random phase. Every output bit that the RTL shows as known must be the
same in the netlist in every cycle, so ready stays low and no valid rises on
either side. Data, address, ID and response fields that the RTL never
loads stay unknown on both sides and are counted, not failed. Each step of
``make gate`` runs under a limit of GTOP_X_MEM_KB of virtual memory, 20 GiB
by default, and the target first waits for GTOP_X_MEM_GB (17 GB) of
available memory, so it runs alone on this machine, outside CI.

The comparison has not been run at the top level. The netlist alone needed
16 GiB to compile in Icarus, and the RTL side adds its own compile, so
whether both fit in the limit is not known. Only the RTL side was tried, at
revision e06b635 and outside the target. dv/gate/stk_gate_rtl.tcl wrote
``stk_gate_axi_rtl`` (one flattened module, 51 MB of Verilog) in 183 s at a
peak of 4.4 GB under a limit of 12 GiB. With ``flatten`` ahead of the
memory pass, as the script first had it, the same step stopped in that pass
at a limit of 6 GiB. An Icarus compile of that module alone, with the macro
models and without the netlist, had not finished after 60 minutes (47
minutes of processor time at 2.8 GB) and was stopped. The compile of the
comparison would therefore take at least that long beside the 3 to 4
minutes of the netlist, and its memory is not known. Until a run passes, the earlier check of the same
netlist stands as the top-level result. It held every input at zero as now
and checked named control fields of the netlist against fixed values
(ready, valid, PSLVERR, the interrupt and the training request at 0 in reset
and after, the PHY command fields known after reset). It was first run on
the netlist of revision 055ee58 (1,697,047 cells). At a limit of 7 GB it
stopped in elaboration (``std::bad_alloc`` 22 s into the compile at
7.00 GB), so no cycle was simulated, and at a limit of 16 GiB it passed
(compile 3 min 44 s at 15.95 GB, run 5 min 56 s at 6.65 GB). The run at
revision 2ca5599, whose RTL is that of the release, used the default limits
and is listed below. The machine was shared with other builds in every run.

==================== ==================================================== =====================
Step                 Result                                               Time and memory
==================== ==================================================== =====================
``gate-top-synth``   Passed. 1,697,158 cells, of which 200 are            23 min, beside
                     register-file macros. ``stk_chan`` is one module     the CI run
                     for four instances
Port layout          Passed. Every port of the netlist top at the width   Seconds
                     of its type
Icarus compile       Passed. Icarus reports that it does not support      3 min 10 s at
                     ``ifnone`` with an edge-sensitive path in the        15.95 GB
                     specify blocks of the sequential cells, and the
                     cells are simulated without their timing
Icarus run           Passed. 16 cycles in reset and 256 after, 576 field  4 min 34 s at
                     checks in reset and 13,312 after, no X, Z or wrong   6.65 GB
                     value
==================== ==================================================== =====================

11 Continuous integration
=========================

``.ci/run`` installs the Python packages, installs ccache when it is absent
(``apt-get``, through ``sudo`` when not run as root), checks that every tool is
present and runs ``make ci``, the test command of the README. A missing tool
fails the run. ``make ci`` runs ``lint``, ``elab``, ``test``, ``formal``,
``mutants`` and ``coverage`` in one make, so every model is built once. The
runs of ``make test-top`` and ``make test-top-nat`` are run once, on the
models that carry the coverage points, and ``make coverage`` merges their
data (section 8.1). Every run list, seed and check is the one of the
targets run alone.

The two top-level models are started first. The longest top-level runs
(``TOP_FIRST`` in dv/top/unit.mk and ``TOP_NAT_FIRST`` in dv/top_nat/unit.mk)
start ahead of the others, and the report keeps the order of the list. The
mutant rows (``make mutants-rows``) wait for the tests that they use
(``MUTANT_TESTS``, read from dv/mutants/mutants.tsv) to pass on the unchanged
tree, because a kill means nothing when the test fails without the mutant.
The rows then run beside the equivalence proofs, the rows of the costliest
tests first, and are reported in the order of the table. Each row builds in
its copy only the models of its own test (``TEST_MODELS_<test>``, set beside
each test) and then runs the test, which must build nothing more. A model
that does not build is no kill, as before, and fails the run.

11.1 Job counts
---------------

The job counts follow the number of cores reported by ``nproc``, so the same
command runs on two cores and on eight. Each count can be set on the make
command line. The counts are listed below.

=================== ================================== =================================
Setting             Value                              Sets
=================== ================================== =================================
``CI_JOBS``         The cores, at least 2              Jobs of ``make ci``
``TOP_BUILD_JOBS``  Half the cores, at least 2         C++ jobs of each top-level model
``TOP_JOBS``        Half the cores, at least 2         ``stk_axi`` runs in parallel
``TOP_NAT_JOBS``    A quarter of the cores, at least 1 ``stk_nat`` runs in parallel
``MUTANT_JOBS``     Half the cores, at least 2         Mutant rows in parallel
``MUTANT_TIMEOUT``  1,200 s                            Wall-clock limit of a row's test
=================== ================================== =================================

Every other Verilator model builds with two C++ jobs. ``make coverage`` runs
its own runs, when it has any, with ``TOP_JOBS`` and ``TOP_NAT_JOBS``, which
take the place of ``COV_TOP_JOBS`` and ``COV_NAT_JOBS``. The time-out of a
mutant row covers the build of its models in the copy, so it was raised from
600 s to allow for two cores shared with other work. A row past it is still
no kill and fails the run.

11.2 Build reuse
----------------

Every C++ compile of a Verilator model runs through ccache (Verilator's
``OBJCACHE``) when ccache is installed. The cache is ``BUILD/ccache``
(``CCACHE_DIR``), so an empty HOME works, and ``CCACHE_BASEDIR`` is the top of
the tree, so paths below it are hashed relative to it. The mutant copies
under ``BUILD/mutants`` and clones at other paths that are given the same
``CCACHE_DIR`` therefore hit the same objects. ccache reuses an object only
when the compiler, its arguments and the preprocessed source are the same.
``make clean`` removes the cache. Without ccache the models build uncached,
and ``.ci/run`` fails instead.

The unit models compile each C++ file of Verilator on its own
(``--output-groups 0``), so a mutant copy compiles again only the files that
its change reaches.

The models that hold the decoder (both tops, ``test-chan`` and ``test-ecc``)
split their functions and files (``--output-split-cfuncs 2000
--output-split 20000``) and compile the fast path at -O1 and the rest at
-O0. The top-level models group their files into ``TOP_GROUPS`` (8) C++
files, so that they compile in parallel with a count that does not depend on
the machine, and ccache hits on any machine. ``test-scrub`` holds no decoder.
The scheduler models of ``test-sched`` also compile at -O1 and -O0 instead
of Verilator's default -Os, because their runs take seconds and each of the
ten scheduler mutant rows builds them again.

11.3 Measured times
-------------------

The targets were timed alone on the shared machine of 8 cores, with two C++
jobs per build, while two block syntheses, a layout run and other work held
a load average of 10 to 20. Processor time (user and system) is given, with
the elapsed time in parentheses. The After column was recorded at revision
ef03896 and its two mutant rows at 8bdd7b6, and the revisions of the Before
column were not recorded. The times are listed below.

=================================== ============================= ===============================
Step                                Before                        After
=================================== ============================= ===============================
``stk_axi`` top-level model         Built twice, without and with Built once, with coverage,
                                    coverage (``make coverage``)  708 s (16.2 min), empty cache
``stk_nat`` top-level model         Built twice, as above         Built once, with coverage
Top-level runs                      Run twice, 1,391 s and        Run once, with coverage
                                    1,638 s summed, ``stk_axi``
``test-chan`` model                 255 s (4.5 min)               About 248 s (5.2 min), empty
                                                                  cache
``test-chan`` runs                  19 s (52 s)                   18 s (34 s)
``test-ecc`` model                  56 s (33 s)                   65 s (2.2 min), empty cache
``test-ecc`` decoder run            1.6 s                         2.1 s
Mutant row m12 (``test-ecc``)       161 s (4.4 min)               131 s (6.1 min), 45 of 53
                                                                  compiles from the cache
Mutant row m04 (``test-sched``)     More than 323 s, stopped by   194 s (8.9 min), 79 of 88
                                    the 600 s time-out (14.6 min) compiles from the cache, killed
=================================== ============================= ===============================

The summed top-level run times are the elapsed times that the runs
reported in two earlier CI runs at four runs in parallel, without and with
coverage. Both included the time lost to the load, so they show only that a
run with coverage is not much slower. The ``test-chan`` model was also built
with its fast path at -O0. Its build then fell to about 149 s, but its runs
took 133 s instead of 19 s, and each of its two mutant rows runs them again,
so the fast path stays at -O1. The decoder runs of ``test-ecc`` take a few
seconds at any level, and most of that target is the Python vector
generation, so the level of the ``test-ecc`` model matters little. Of the
131 s of the mutant row m12, about 89 s were the Verilator lint of the whole
``stk_axi`` build that told a build error from a kill. That lint ran in
every row and has since been replaced by the build of the row's own test
models (section 11.4).

The row m04 of the unchanged tree ran past the 600 s time-out of that
revision on the loaded machine, which would fail ``make mutants`` as a row
that is no kill, and the time-out is now 1,200 s (section 11.1).

The whole of ``.ci/run`` was then timed on a clean clone with an empty HOME
at each revision below. The runs of 0ce73cd and e4a8d6e shared the machine
with block syntheses, layouts and other tests (load average 12 to 22, free
memory at times below 1 GB), and the load of the later runs is given in the
table. The results are listed below.

========= ========== ========== =======================================================
Cores     Revision   Elapsed    Result
========= ========== ========== =======================================================
2         0ce73cd    224 min    Failed at one top-level run, ``commit_rule_edges``, whose
(taskset)                       copy of the refresh rule in the testbench lacked the 8
                                clocks of the per-bank copy window (fixed since). Every
                                other target passed. ``test-top`` ended after 119 min,
                                the mutant rows ran on to the end, and ``coverage`` was
                                not started.
8         e4a8d6e    83 min     Passed
8         d4b5d7a    72 min     Passed, beside two layouts and the netlist build of
                                ``make gate-top``
8         7ecb9e7    Stopped    Stopped after 29 min. lint, elab, test, formal and
                                coverage had passed, and the mutant rows m20 and m24
                                (``test-bank``) ran on towards the 1,200 s limit,
                                because the commit wait of the new commit sweep of the
                                ``stk_power`` test had no cycle bound. The wait is now
                                bounded at 4,000 cycles (a702cb5), and both rows are
                                killed in seconds.
8         a702cb5    26.4 min   Passed. The machine was otherwise idle but for one core,
                                on which a block synthesis ran, and a stopped netlist
                                build that held 4 GB of memory
8         eef869d    16.2 min   Passed, alone. Every other job of the machine (two
                                layouts, a netlist run and a netlist build) was stopped
                                for the length of the run. 7,378 s of processor time,
                                3.9 GB peak
2         eef869d    58.3 min   Passed, under ``taskset -c 0,1``. Two to three layouts
(taskset)                       and a netlist build ran on the other six cores, and
                                available memory was below 8 GB in 58 of 118 samples
                                taken every 30 s (lowest 2.7 GB). 6,955 s of processor
                                time, 3.9 GB peak
8         e0fca22    14.6 min   Passed, alone. No other build, test or layout ran.
                                6,758 s of processor time, 3.8 GB peak, lowest
                                available memory 17.0 GB
2         e0fca22    50.7 min   Passed, under ``taskset -c 0,1``, with no other build,
(taskset)                       test or layout on the machine. 6,064 s of processor
                                time, 3.9 GB peak, lowest available memory 18.8 GB
8         8beba5b    19.6 min   Passed, beside the synthesis of ``make gate-top``, one
                                top-level run of ``make test-top-pending`` and, in
                                its first minutes, an Icarus netlist run. 7,794 s of
                                processor time, 3.8 GB peak
8         17eb72f    14.6 min   Passed, alone. No other build, test or layout ran.
                                6,856 s of processor time, 3.9 GB peak, lowest
                                available memory 16.1 GB
8         344f299    24.3 min   Passed, with ``make test-rfm``, ``make formal-rfm``
                                and the mutant rows m47 to m54 added, beside the
                                whole-block synthesis of stk_axi. 7,970 s of
                                processor time. No two-core run was made
========= ========== ========== =======================================================

The eight-core runs of eef869d and e0fca22 had the machine to themselves and
meet the aim of about half an hour. The two-core runs of both revisions meet
the aim of about 70 minutes, within the limit of 120. The one of e0fca22 had
the machine to itself and took 7.6 minutes less than the one of eef869d,
which shared the machine with layouts. Between eef869d and e0fca22 only the
documents and the recipe of ``make gate-top`` with its cell models (dv/gate)
changed, which ``make ci`` does not run. 8beba5b changes the RTL of stk_sched
and stk_regs and adds two top-level runs and 20 scheduler cases. Its run
shared the machine, so its time is not comparable. 17eb72f has the same RTL
and tests, and its run, alone on the machine, took the same 14.6 minutes as
the one of e0fca22. No two-core run was made at either revision. In the two-core run of 0ce73cd the mutant rows, two at a time, ran on
for 105 minutes after ``test-top`` had ended.

11.4 Processor time on one core
-------------------------------

The processor time of ``.ci/run`` at a702cb5 was 9,810 s (user and system)
on eight cores, which is about 82 minutes on two cores even with both kept
busy. Two changes cut it without changing a run, seed, cycle count, mutant
or proof. Each mutant row now builds only the models of its own test in its
copy, and no longer lints the whole ``stk_axi`` build, which cost about 55 s
of processor time in every row. The scheduler models build at -O1 and -O0
(section 11.2). Every figure below was measured on one core (``taskset``) of
the shared machine. The mutant rows were run by ``run.py --rows`` one at a
time, each form of ``run.py`` from its own copy of the same object cache, and
the row results were the same in both. The times are listed below.

================================== ============ ============ ==============================
Target                             Before       After        Result
================================== ============ ============ ==============================
``make test-sched``                147.7 s      120.3 s      Passed, with the same figures
                                   (bee9f94)    (41a5d36)    printed
Six mutant rows together           589.5 s      259.6 s      All six killed, before and
                                   (bee9f94)    (c6d9e1b)    after
Mutant row m06 (``test-sched``)    210.7 s      166.6 s      Killed
Mutant row m13 (``test-bank``)     75.6 s       23.6 s       Killed
Mutant row m08 (``test-amap``)     62.6 s       7.7 s        Killed
================================== ============ ============ ==============================

The six rows are m06, m08, m13, m22, m25 and m35. The ``make test-sched``
times include the build of its five models, whose objects were not in the
cache either time.

``make mutants-rows`` at 41a5d36 then ran all 37 rows on one core with
``MUTANT_JOBS=1``. It killed 34 rows, and m03, m37 and m44 survived as
proved equivalent, the same result as the CI run of a702cb5. It took 970 s
of processor time (18 min), the runs of its nine tests on the unchanged
tree included. The objects of 20 of the rows were already in the cache from
an earlier run of the same target that was stopped from outside after those
rows, so this figure is lower than that of an empty cache.

Over the 37 rows the lint alone accounted for about 2,000 s, so the
processor time of ``.ci/run`` should fall from 9,810 s to about 7,750 s, or
about 65 minutes on two cores with both kept busy. This is an estimate from
the figures above. The whole of ``.ci/run`` was not run at these revisions.

12 Layout
=========

The block is laid out unit by unit by ``make pnr``, and the units that pass
are listed with their cells, slack, router violations and run times in the
layout table of the README (Measured results, Layout). Units past about
50,000 cells are laid out by their own submodules, by layout tops that hold
the logic beside those submodules, or from the same RTL at the reduced
depths of syn/stk_pnr_pkg.sv (queue_depth 16, rd_outstanding 32,
wr_outstanding 16). syn/pnr.mk sets the file lists and parameters of these
units, so their make targets need no further arguments.

12.1 Units laid out by their submodules
---------------------------------------

The decoder stk_ecc_dec is laid out by its stages and by the lane units of
its correction stage, stk_regs by its register groups, stk_regs_cnt by its
tenant banks and the AXI port by its queues and read release (section 12.3).
The four Berlekamp-Massey stages of the decoder are represented by the last
of them (FIRST_SLOT 6), which holds the most multipliers.

The correction stage stk_ecc_correct (49,453 cells and +798.7 ps at WC
before placement, ``make synth SYN_TOP=stk_ecc_correct``, revision 36106aa)
holds one ``stk_ecc_forney`` for each of the 64 data lanes. Each lane unit
contains the inverse table, the multiplier, the correction and the data
register of its lane, so one lane stands for all 64 (``make pnr
SYN_TOP=stk_ecc_forney``). The lane synthesizes to 862 cells with
+1,305.0 ps setup slack at WC before placement (``make synth
SYN_TOP=stk_ecc_forney``, revision d05b5a2).

The logic beside the lanes (root count, checks, class and the 11-bit status
register) comes to 365 cells and is not laid out as a top of its own. With
the lanes removed by syn/stk_rest.tcl the stage synthesizes to 2,540 cells,
of which 2,175 are buffers on the lane pins. That synthesis was run at
revision d05b5a2 as ``make synth SYN_TOP=stk_ecc_correct BUILD=build/rest``,
with ``PNR_REST_UNITS=stk_ecc_forney`` and ``SYNTH_CANONICALIZE_TCL`` set in
the environment to the full path of syn/stk_rest.tcl. It misses by 53.2 ps
from ``root_i`` to the lanes' ``correct_i``, because both ends of a path
inside the stage then take 30 % of the period as port delay. In that
synthesis the select reaches the lane pins 2.0 ns after the clock, ahead of
a single multiplexer into the data register, whereas the lane layout times
``correct_i`` from the shared input delay of 834 ps. The margin of the
select in the stage rests on that figure and was not measured in a layout.

The counter group stk_regs_cnt holds eight identical banks
(``stk_regs_cnt_tenant``). Each bank holds the line counters and the 16
histogram bins of one tenant with their snapshot copies, so one bank stands
for all eight (``make pnr SYN_TOP=stk_regs_cnt_tenant``). A bank synthesizes
to 7,498 cells with +706.9 ps setup slack at WC before placement (``make
synth SYN_TOP=stk_regs_cnt_tenant``, revision 7217655). The logic that
stk_regs_cnt keeps beside its banks is laid out as the layout top
stk_regs_cnt_rest (section 12.4).

The logic that stk_core holds beside its units is laid out as
``stk_core_wsel``, the write-data steering and bandwidth event register of
one channel. The core has one instance per channel, and the unit is laid out
once from its default parameters, the stk_axi configuration of four ports.
Its 2,961 pins set the die size, so it takes a core utilization of 5 %, as
stk_xbar does. The stk_nat configuration of eight ports was not laid out,
nor the idle reduction that stays in stk_core (an AND of the port and
channel idle flags).

12.2 Host ports
---------------

The host ports are laid out from the same RTL at two channels and eight read
and eight write trackers (``STK_CFG_AXI_PORT_PNR`` and
``STK_CFG_NAT_PORT_PNR`` in syn/stk_pnr_pkg.sv). Widths, tenants and every
feature are those of the shipped configurations, and every submodule and
every RAM wrapper of the full port is present.

Only num_channels, rd_outstanding and wr_outstanding size the port. Two
channels halve the tenant queues and their RAMs, and still leave a queue per
channel and tenant, a channel field in the map and a channel index in every
queue push. One channel does not elaborate, because the write choice of the
tenant queues takes the channel from the bits above the tenant. num_tenants
sizes only the per-tenant map registers of stk_amap, while the queues,
admission ports, caps and held counts are sized by the package constant
NUM_TENANTS. A smaller num_tenants would therefore map tenants 4 to 7 with
the windows of tenants 0 to 3 while keeping their queues. id_width sizes
nothing in the port, which uses the package constant ID_W.

Eight trackers are kept because they are the smallest depth at which the
write buffer (8 x 576 bits) and the response buffer (8 x 514 bits) stay
above the 4,096 bits from which the RAM wrapper maps to macros (13 and 12 of
fakeregfile_32x46). At four trackers both are built from flops, and the
native port grows from 37,110 to 55,777 cells (``make synth-netlist`` at
revision bee9f94 with the configuration in a scratch package). At eight
trackers the RAMs of the tenant queues (16 x 40 bits per channel), of the AR
tracker queue and of the AW queue (8 x 72 bits) are built from flops,
whereas they sit on macros at full size.

Both ports elaborate in the Yosys run of ``make synth``. Verilator
``--lint-only -Wall`` with the project's waivers was run through a wrapper
outside the tree that sets the configuration. For both ports it reports the
configurations of syn/stk_pnr_pkg.sv that the wrapper does not use
(UNUSEDPARAM). For the AXI port it also reports bits 5:3 of ``wfill_index``
in stk_port_axi as unused, because the write-buffer index is three bits wide
at eight lines. That warning comes from the tracker depth and was also given
at four channels. Neither warning is waived.

The native port comes to 37,110 cells, under the 40,000 of a layout, and is
to be laid out whole at ``STK_CFG_NAT_PORT_PNR`` with its front end, line
split, address map, tenant queues, reorder and response buffers and their
register-file macros (``make pnr SYN_TOP=stk_port_nat``). Both attempts at
revision 91617ff missed, first in the hold repair and then in the detailed
placement after it, because of the minimum input delay of the shared SDC
(Known Issues, sections 1 and 2).

The AXI port comes to 70,156 cells and stays above the limit at every
configuration that keeps its structure. A hierarchical synthesis at the
layout configuration (``make synth-netlist SYN_TOP=stk_port_axi
SYNTH_HIERARCHICAL=1`` into its own work folder, revision bee9f94 with the
same configuration) gives 76,949 cells, shared out as listed below. Only the
tenant queues scale with a configuration field, and the other parts hold
56,677 of the hierarchical cells.

========================================= ======
Part of stk_port_axi                      Cells
========================================= ======
Tenant queues                             20,272
Address map                               13,405
Four-beat R FIFO of the read release      10,865
AR tracker queue                          8,738
Write merge                               6,312
Rest of the read release                  5,018
AW queue                                  4,576
Logic of the port itself                  4,375
========================================= ======

Because it stays above the limit, stk_port_axi is laid out by its units
(section 12.3). Before the layout configurations were reduced to two
channels, the ports had four channels and synthesized to 86,491 (AXI) and
53,726 (native) cells.

The unit testbenches of the ports are written for the full depths. The AXI
testbench assumes 128 response slots, the native one 128 read and 64 write
credits, and both spread addresses over four channels. Both take the shipped
configuration without a parameter, so neither was run at the layout
configuration. Copies of both testbenches at four channels and eight
trackers, with those counts set to eight, were built outside the tree and
run on seed 1, and both failed. These runs are not part of any make target.
The AXI run failed 18 checks of throughput, caps, isolation and channel or
tenant holds, whose figures assume the full depths, and no assertion of the
RTL fired. The native run found that the port granted no credit at the reset
caps, because the caps were cut to the width of its credit counters. The
front end now saturates each cap at the port's own depth (revision 123c23b),
and ``make test-port-nat`` passes at the shipped depths. The copy at eight
credits was not run again.

12.3 Units of the AXI port
--------------------------

Four submodules of stk_port_axi are laid out as units of their own, and the
logic around them is laid out as the layout top stk_port_axi_rest
(syn/stk_port_axi_rest.sv, section 12.4). The units are listed below.

==================== ======================= ========================== ============================ ===================================================
Unit                 Instance in             Configuration              Layout state                 Make target
                     stk_port_axi
==================== ======================= ========================== ============================ ===================================================
stk_amap             ``u_map.u_amap``        stk_axi configuration,     Passes (README, Layout)      ``make pnr SYN_TOP=stk_amap``
                                             four channels, one-bit
                                             side
stk_port_tq          ``u_tq``                ``STK_CFG_AXI_PORT_PNR``   Passes (README, Layout)      ``make pnr SYN_TOP=stk_port_tq``
stk_port_txq         ``u_ar_queue``          N 8                        Passes (README, Layout)      ``make pnr SYN_TOP=stk_port_txq``
stk_port_release     ``u_release``           ``STK_CFG_AXI_PORT_PNR``   Passes (README, Layout)      ``make pnr SYN_TOP=stk_port_release``
stk_port_axi_rest    Every other instance    ``STK_CFG_AXI_PORT_PNR``   Fails hold repair after      ``make pnr SYN_TOP=stk_port_axi_rest SYN_CORES=2``
                     and the port's own                                 clock-tree synthesis
                     logic                                              (section 12.6)
==================== ======================= ========================== ============================ ===================================================

Each unit is the RTL of its instance with the same submodules. stk_amap
carries the 19-bit side of the port through its two stages, whereas the
laid-out unit carries one bit, and the port's map selects one of two
channels. The three port units take the parameters of their instances in the
port at ``STK_CFG_AXI_PORT_PNR``, as syn/pnr.mk sets them. stk_port_tq and
stk_port_release take that configuration as CFG, and stk_port_txq takes N 8,
one entry per read tracker. Like their instances they hold no RAM macro,
because every RAM of the three is below 4,096 bits at this configuration and
is built from flops. Their synthesis at the slow corner before placement
(``make synth SYN_TOP=<unit>``, revision c249c1f) is listed below.

================ ============================ ====== ================= ============================ ==========
Unit             Parameters                   Cells  Cell area (um^2)  Setup slack, WC              Hold slack,
                                                                                                    BC
================ ============================ ====== ================= ============================ ==========
stk_port_tq      CFG ``STK_CFG_AXI_PORT_PNR`` 20,575 2,826.6           +887.7 ps (register to       +38.2 ps
                                                                       register +1,835.1 ps)
stk_port_txq     N 8                          8,520  1,143.0           +466.9 ps (register to       +43.1 ps
                                                                       register +1,787.0 ps)
stk_port_release CFG ``STK_CFG_AXI_PORT_PNR`` 16,187 2,264.0           +701.7 ps (register to       +38.1 ps
                                                                       register +2,080.6 ps)
================ ============================ ====== ================= ============================ ==========

The earlier layouts of stk_port_txq at N 32 and of stk_port_release at
``STK_CFG_PNR`` used configurations that are not those of the port, and both
were stopped unfinished in detailed route. At the port's parameters all
three passed ``make pnr`` at the flow's core utilization of 40 %. The
detailed route of each is listed below, with the router's violations after
its first iteration and the iteration after which none were left.

================= ===================== ==================================== =====================
Unit              Detailed route peak   Violations after the first iteration Clean after iteration
================= ===================== ==================================== =====================
stk_port_tq       7.1 GB                3,940                                5
stk_port_release  5.8 GB                2,963                                6
stk_port_txq      3.7 GB                1,479                                6
================= ===================== ==================================== =====================

The detailed route of stk_port_tq took 33 of its 45 minutes.
stk_port_release completed pin access, where the earlier attempt had
stopped, and its layout was paused for about 25 minutes while the machine
was held for other work, which its run time includes. The first layout of
stk_port_txq at N 8 stopped when its floorplan could not be written to a
full disk, and the second passed.

12.4 Layout tops
----------------

The logic beside the units of stk_regs_cnt, stk_chan and stk_port_axi is
laid out from wrappers of the three parents (syn/stk_regs_cnt_rest.sv,
syn/stk_chan_rest.sv and syn/stk_port_axi_rest.sv). After elaboration,
syn/stk_rest.tcl removes every instance of the units that syn/pnr.mk names
for the top and makes their pins into ports. It then drops every output that
is only a wire from input ports, together with the inputs that are left
unread, because such a wire joins two removed units and holds no logic of
the top. Paths through the removed units are not timed in these layouts, and
their pins carry the input and output delays of the shared SDC. stk_regs_cnt
cannot be reduced by num_tenants instead, because it sizes its banks by the
package constant NUM_TENANTS.

stk_regs_cnt_rest keeps the event adders, latency binning, histogram edges,
snapshot command and read select beside the eight banks. It has no wire
between removed units and takes a core utilization of 20 % for its 1,683
port bits.

stk_chan_rest keeps the channel's boundary registers (committed timing set,
control, power and policy fields, PHY command, write data and read data),
the row-command steering, the line location of the poison record and the
read path of stk_chan_rd around the decoder. It leaves out stk_bank,
stk_sched, stk_rmw, stk_ref, stk_power, stk_poison_rec, stk_chan_rsp and
stk_ecc_dec. Of its 10,390 port bits, 4,942 are wires between removed units
(among them the bank state and readiness passed from stk_bank to stk_sched
and stk_power, the write data to stk_rmw and the response of stk_chan_rsp),
and 5,448 remain. They set the die, so its pins are placed one track apart
instead of two and it takes a core utilization of 12 %.

stk_port_axi_rest wraps the port at ``STK_CFG_AXI_PORT_PNR``. It keeps the
acceptance and room logic, both line splits, the AW queue, the write merge,
the write and response buffers on their 25 register-file macros
(fakeregfile_32x46), the write responses and the map arbitration. The flow
places its macros with the halo of syn/config.mk, as for the other units
with macros. Its 7,515 port bits set the die, so it takes a core utilization
of 6 %.

The port configurations and the layout tops are synthesized as listed below
(``make synth SYN_TOP=<unit>``, slow corner before placement). The
stk_port_axi row gives the size of the whole port, which is laid out by its
units instead.

================== ========================================= ====== ========== ====== ============================ ===================
Unit               Configuration                             Cells  Cell area  Macros Setup slack, WC              Revision
                                                                    (um^2)
================== ========================================= ====== ========== ====== ============================ ===================
stk_port_axi       ``STK_CFG_AXI_PORT_PNR``, two channels    70,156 11,502.5   25     +420.6 ps (register to       1f3bbfa
                                                                                      register +880.1 ps)
stk_port_nat       ``STK_CFG_NAT_PORT_PNR``, two channels    37,110 7,086.0    25     +702.0 ps (register to       1f3bbfa
                                                                                      register +1,379.4 ps)
stk_regs_cnt_rest  Tenant banks removed                      9,186  1,044.8    0      +654.5 ps (register to       bee9f94, laid out
                                                                                      register +2,186.0 ps)        since (README,
                                                                                                                   Layout)
stk_port_axi_rest  ``STK_CFG_AXI_PORT_PNR``, address map,    17,690 4,364.0    25     +383.9 ps (register to       472b62a
                   tenant queues, AR tracker queue and read                           register +1,627.5 ps)
                   release removed
stk_chan_rest      Units, decoder and feedthroughs removed   6,430  1,125.2    0      +844.5 ps (register to       9445326
                                                                                      register +2,456.5 ps)
================== ========================================= ====== ========== ====== ============================ ===================

12.5 Gate checks of the ports and layout tops
---------------------------------------------

The ports and layout tops run the comparison of section 10.1 like every
other unit. For a layout top the RTL side is taken through syn/stk_rest.tcl
as in synthesis, so the pins of the removed units are ports on both sides
and are driven with random values. stk_regs_cnt_rest and stk_chan_rest pass
on their synthesized netlists without input rules (section 10.1).

The whole ports stk_port_axi and stk_port_nat and the layout top
stk_port_axi_rest have not run the comparison. Their earlier checks used
expected values and input rules written for each unit. With them the two
ports passed on their synthesized netlists at revision 1f3bbfa on seeds 1
and 2, and stk_port_axi_rest on its synthesized netlist at revision 472b62a
on seeds 1, 2 and 3. Those rules were not carried over. The ports and
stk_port_axi_rest read queue links, response slots and buffer lines without
reset, as stk_port_tq and stk_port_release do, so they are expected to need
includes of their own under dv/gate/rules before they pass. That was not
tried.

12.6 Layout runs
----------------

Some layout runs needed more than one attempt or a raised limit, or their
figures need more than their row of the layout table (README, Layout) can
hold. They are described below.

The first layout of stk_chan_rest (``make pnr SYN_TOP=stk_chan_rest``,
revision bee9f94, all 10,390 port bits at 1 %) stopped in clock-tree
synthesis. On its die of 370 um the clock reached the registers 540 to
790 ps late at WC. 2,994 endpoints, the registers loaded straight from
inputs and the reset removal checks, missed hold by up to 640 ps, because
the minimum input delay of 139 ps counts from an ideal launch clock. The
repair reached the flow's limit of 20 % of the instances (5,432 buffers)
with -485 ps left. The feedthroughs were then dropped and the pins placed
one track apart (syn/pnr.mk gives the figures behind both), which shrinks
the die to 100.8 um. At revision 9445326 the clock-tree step inserted 5,670
hold buffers at 1,608 endpoints under a limit of 60 %, and after global
route no setup or hold violation was left. The routed unit passed every
check of ``make pnr``, including the reset check that ``make gate`` ran
at that revision (die 10,166.9 um^2, hold slack +18.8 ps at WC). Its detailed route cleared the last two spacing violations
on M4 in the stubborn-tile iterations. It was started a second time after
the first run was stopped when the shared disk filled, and the run time
counts only the second.

``make pnr SYN_TOP=stk_port_axi_rest SYN_CORES=2`` at revision 472b62a
placed the 25 macros with their halo and the 7,515 pins on a die of 288.5 um
by 288.5 um, and global placement took 17 minutes. That step then failed
only because the flow's copy of its log could not be written while the
shared disk was full. The run was
resumed from the database that global placement had written, and it stopped
in the hold repair after clock-tree synthesis (RSZ-0060). After the clock
tree was built, 3,221 endpoints missed hold at up to -329.6 ps (-588.2 ns in
total). They are the write-data pins of the response-buffer macros, fed from
``rsp_i``, and registers loaded straight from unit inputs, such as the read
split's address (from the pins of the AR tracker queue) and the write
merge's data (from W). The repair reached the flow's limit at 6,197 buffers
with -270.8 ps left. Each of these inputs has a minimum input delay of
139 ps counted from an ideal clock, against a clock tree of six buffer
levels across the die. The die is set by the pins, not the cells. At the
delay per buffer that the repair of stk_rmw gave, the -224.1 ns left would
take about 15,000 more buffers, against 9,726 in all for stk_rmw, whose
detailed route peaked at 9.9 GB. That estimate was not run, and raising the
limit as for stk_rmw was not tried, because the layout would be expected to
pass the 8 GB that a job may take. The unit has no row in the layout table,
and ``make gate`` has not run on a routed netlist.

stk_rmw synthesizes to 14,281 cells with 21 register-file macros. The write
ports of its write buffer and RMW buffer take 1,089 data bits straight from
unit inputs. The minimum input delay of 139 ps is counted from an ideal
launch clock, while the propagated clock reaches the write clock pins of the
macros about 250 ps after the clock port at BC, and the macros hold their
data for 50 ps. Each write-data pin therefore needs about 135 ps of added
delay, about 10,000 buffers in all. The first attempt stopped in clock-tree
synthesis when hold repair reached the flow's limit of 20 % of the instances
(3,833 buffers) with -95.8 ps left. For stk_rmw alone, syn/pnr.mk raises
that limit to 80 % through a clock-tree hook (syn/pnr_cts.tcl), and the
repair then inserted 9,726 hold buffers and met hold. The clock, the SDC and
the hold requirement are unchanged. Detailed route took 69 of the 85 minutes
and peaked at 9.9 GB. In the block these inputs are launched by the core and
the channel's read path on the same clock tree, so their hold margin would
depend on clock skew, not on the whole clock latency, and most of these
buffers would not be needed there. This rests on reasoning and was not
measured. A write-port register in stk_rmw would do the same inside the
unit, but it adds a cycle to the buffer write, which the earliest WR of the
Data Path datasheet (section 2.1) does not allow without a bypass, and it
was not built.

The worst setup path of stk_regs_cnt_rest runs from ``addr_i`` through the
read select to ``rdata_o``, both with the port delays of the shared SDC.
Since revision ffa15b3 the read data is registered in stk_regs instead of
stk_regs_cnt, so that path holds no register. Its detailed route peaked at
4.5 GB. At revision 011f5ad, before that change, it had passed every layout
check (10,528 cells, +754.6 ps setup slack at WC) and failed only in ``make
gate``, for lack of expected values.

The stk_core_wsel row was measured at revision c6bfd2b beside two block
syntheses and other layouts on the shared machine, and its detailed route
took 37 of the 50 minutes and peaked at 6.6 GB. stk_ecc_enc ran while the
machine held a load average of 10 to 40, and its detailed route (55 of its
94 minutes) was restarted once after the run was stopped.

The rows of the layout table without a period were laid out at 2,777 ps
from revision ec2407a, with two threads each and several layouts at once. The
lane stk_ecc_forney has no reset, so its row includes no reset recovery or
removal.

stk_power, stk_ref, stk_init, stk_regs_err and stk_ecc_forney were laid out
again at revision 72a1e33, one or two at a time with two threads, to run the
comparison of section 10.1 on routed netlists. Every one passed the layout
checks of ``make pnr`` (every net routed, no router DRC violation, no
negative slack at either corner). The runs were made while the comparison
was being written, so the ``make gate`` step inside them is not counted, and
``make gate`` was run again on each routed netlist with the comparison of
revision e06b635 (section 10.1). The figures of these runs are listed
below. The layout table
of the README gives the figures of their layouts at 2,777 ps.

================ ===== ========== ================= ================ ========
Unit             Cells Cell area  Setup slack, WC   Hold slack, BC   Run time
                       (um^2)
================ ===== ========== ================= ================ ========
stk_power        909   95.6       +340.8 ps         +42.3 ps         3 min
stk_ref          981   111.7      +736.1 ps         +45.8 ps         4 min
stk_init         3,383 308.9      +788.0 ps         +37.9 ps         7 min
stk_regs_err     1,971 238.3      +523.2 ps         +36.8 ps         4 min
stk_ecc_forney   821   89.5       +1,105.6 ps       +116.3 ps        4 min
================ ===== ========== ================= ================ ========

Every run had no unrouted net and no router DRC violation.

12.7 Refresh-management unit
-----------------------------

``stk_rfm`` synthesizes to 139,265 cells with its four channels (``make synth
SYN_TOP=stk_rfm SYN_F=rtl/stk_rfm.f VERILOG_TOP_PARAMS=``, revision 453b129),
about 32,000 of them in each channel, so ``make pnr SYN_TOP=stk_rfm`` lays it
out at one channel (``STK_CFG_RFM_PNR``) with its register block and tenant
counts whole. Each channel's table is one RAM of 16 words of 440 bits on ten
32x46 register-file macros. The layout of revision 24466bb took 84 minutes
with three threads, and its detailed route peaked at about 14.7 GB with no
other large job on the machine. It passed every check of ``make pnr`` (46,090
cells, +337.8 ps setup slack at WC, +21.8 ps hold slack at BC, no router DRC
violation), and ``make gate`` passed on its routed netlist with the
comparison of revision 7cea706 beside the RTL of 24466bb (seed 1, 329 output
bits, of which 34 were seen at both values). The RTL changed after the layout
only in ``stk_rfm_cnt``, which now counts the tenant events in their own
cycle, and that change has not been laid out.

13 stk_rfm unit testbench
=========================

13.1 Structure
--------------

The ``stk_rfm`` testbench (dv/rfm) drives the observe inputs and the APB port
of the unit and checks every output in every cycle against its own reference
model. The model is written from the refresh-management datasheet alone, so
no expected value comes from the design. The testbench is class-based
SystemVerilog without a methodology library and runs in Verilator with timing
support. Inputs are driven at the falling edge of ``clk_i`` and the outputs
are compared 1 ps later, so that PSLVERR and PRDATA of the access phase are
seen in their own cycle. The parts are listed below.

====================== ====================================================================
Part                   Role
====================== ====================================================================
``rfm_model``          Cycle model of the unit (section 13.2).
``rfm_stack``          Stack model with its own RAA rule and the bounds (section 13.3).
``rfm_standin``        One stand-in channel per channel (section 13.4).
``rfm_env``            Cycle engine, APB driver, output checks, phases and coverage.
``rfm_test``           The phases of section 13.5.
====================== ====================================================================

13.2 Reference model
--------------------

The model keeps the RAA counts, the tables with their entries numbered as in
section 3.2 of the datasheet, the bank summaries, the candidates and sticky
requests of section 3.3, the holds, the refresh counts, window clears and
window restarts, the tenant counts with snapshot and clear, the DRFM limits,
the saturation flags and every register with the legality checks of section
7.3. Each cycle it applies the table update of the previous cycle's ACT or
DRFM first, then the counts of the current command, and forms the candidates
from RAA(t) and P(t-1). Last it applies a window restart due from a
TRACK_WINDOW write in the previous cycle and then the refresh counts and
clears of the current command, so a clear or restart wins over the update in
flight and a refresh in the restart cycle is the first of the new window.

The count part of the hold and the RFM candidates do not depend on
CTRL.ENABLE. The DRFM candidates and the table part of the hold do, and a
shown DRFM request is replaced by the candidate in the cycle after a cycle
with ENABLE clear. In a cycle whose command is a DRFM to the bank the
candidate is none, whatever the count.

The following are compared in every cycle: ``req_o``, ``hold_o``, ``irq_o``,
``radius_o``, ``window_log2_o``, PREADY, PSLVERR and, in the access phase of
a read, PRDATA. ``irq_o`` is taken from the status and enable registers of
the same cycle, and TENANT_STATUS and IRQ_STATUS.TENANT_LIMIT show two
cycles after the ACT, as section 4 of the datasheet gives them. Where more
than one refusal of section 7.3 applies to a write, the model names the
ENABLE refusal of BLAST_RADIUS and TRACK_WINDOW first and otherwise the first
in the order of the table. The response is the same PSLVERR either way.

The datasheet leaves the points below open. The reading in the right column
is the one modelled.

========================================= ==========================================================
Point                                     Reading modelled
========================================= ==========================================================
Live DRFM count "with the trigger" in     The count of the new interval, which is the cycle's
the access cycle of a clearing snapshot   triggers alone
PRDATA outside a read's access phase,     Not checked
and of an unmapped read
PSLVERR in an access cycle with           Not checked
PREADY low
========================================= ==========================================================

13.3 Stack model and bounds
---------------------------

The stack model follows section 5.1 of the datasheet. Each bank starts at a
random refresh number, refresh ``n`` refreshes the slice ``n mod W`` of the
bank with W from ``window_log2_o``, a DRFM refreshes the rows within
``radius_o`` of its row, and RFM refreshes no row. The stack follows
``window_log2_o`` and ``radius_o`` from the cycle in which they change,
including the return to reset values at a reset of the unit. A change of
``window_log2_o`` starts a new refresh order, and the last refresh of a row
is taken over every order in force since its previous refresh. The stack
keeps its own RAA count per bank through a reset of the unit. It refuses an
ACT at a count at or above RAA_STACK_LIMIT (1,024), and a refused ACT
changes neither the count nor any row.

At every ACT the model checks the items below. Any failure fails the phase.

* The stack's RAA rule: no ACT at a count at or above RAA_STACK_LIMIT, and
  no ACT at a count at or above the largest RAA_MMT in force since the count
  was last zero.
* The count of clears C since a victim's last refresh is at most 1 + 2R,
  with R the resets and TRACK_WINDOW writes since that refresh.
* The row bound of section 5.2 for the count of every aggressor within the
  blast radius of a victim since the victim's last refresh.
* The victim bound, 2 x BLAST_RADIUS x row bound, for the victim's
  disturbance, with each ACT counted at the radius in force when it issued
  and the largest radius in force since the victim's last refresh.
* The row bound for each row's own ACTs since its last DRFM, which covers the
  eviction loop of the design review.

In addition, the last of the RFMs owed after a reset must leave the stack's
count of its bank at zero.

C and A are counted from the clears and restarts of the reference model and
from the resets, T and S are the largest in force since the victim's last
refresh, and N is 8. A victim or row is checked only if its interval since
its last refresh lies wholly in time with CTRL.ENABLE set. It is not checked
either before the next clear after a saturation of its bank, or before a
directed break of the three-cycle rule. Phases that program the window or the
radius do so before they start with W all-bank refreshes, so that every row
has a known refresh after the enable change of the writes, and the rows' own
counts start again there.

Two switches make the stand-ins break the rules on purpose, so that each
check of the stack model can be seen to fail. Neither run is part of any
target. Run with ``+only=double_sided`` on seed 1 at revision 4ac8df9, the
results were these.

=================== ================================================ =============================
Switch              Stand-ins                                        Stack failures
=================== ================================================ =============================
``+ignore_hold``    Ignore ``hold_o`` and every request              76,426 of the RAA rule
``+ignore_table``   Ignore DRFM requests and the hold of a bank      61,382 of the row bound and
                    that shows one, and issue their own RFMs at the  9,913 of the victim bound
                    stack's limit
=================== ================================================ =============================

13.4 Stand-in channel
---------------------

Each channel has a stand-in that issues one row-lane command a cycle: the
RFMs owed after a reset (``ceil(RAA_STACK_LIMIT / RAA_RFM_DEC)`` per bank, 16
at the reset value), then the request of a held bank, then REFAB and REFPB at
the phase's rates, then requests whose random delay has passed (0 to 6
cycles, and 40 to 400 cycles for 10 % of them while other banks are served),
then ACTs with random tenants. It keeps a bank open or closed (ACT opens, PRE
and PREA close) and issues RFM, DRFM and REFPB only to a closed bank and
REFAB only with every bank closed. It issues no ACT to a bank whose
``hold_o`` was high in the previous cycle, keeps ACTs to one bank three
cycles apart, and issues no ACT to a bank in the two cycles after its RFM,
DRFM or refresh. Two table commands to one bank in consecutive cycles
therefore come only in ``forward`` and in the saturation phases, where the
tracker is disabled. With CTRL.ENABLE clear the stand-in relies on the
unit's count hold and RFM requests alone to keep the stack legal.

13.5 Phases
-----------

Every phase resets the unit and prints its name and verdict. The phases are
listed below.

======================= ===================================================================
Phase                   Stimulus
======================= ===================================================================
``reset_and_map``       Reads of ID, RAA_COUNT and CTRL, the first with its setup phase in
                        the first cycle after reset, every offset of the page, unmapped
                        and misaligned offsets, reserved bits, and RAA_COUNT read in the
                        cycle after an ACT
``refused_writes``      Every refused write of section 7.3 that this configuration can
                        reach, among them RAA_MMT above 1,024 and BLAST_RADIUS and
                        TRACK_WINDOW with ENABLE set, and writes to every kind of
                        read-only register, under traffic
``random``              Random levels, rows from a small and from the full range, REFPB
``refresh_*``           Hammers with no refresh, slow and fast REFAB, slow and fast REFPB
``single_sided``        One aggressor per bank, three banks per channel
``double_sided``        Two aggressors round a victim
``many_sided``          Twelve aggressors per bank, more than the table's entries
``radius_two``          BLAST_RADIUS 2 and four aggressors round a victim
``eviction_loop``       One row that is mitigated and nine rows that cycle through the rest
                        of the table
``window_clear``        TRACK_WINDOW.LOG2 1 with fast REFPB, so the table clears mid-hammer
``level_writes``        Writes of every level under traffic, and BLAST_RADIUS written in a
                        disable window after the same write was refused with ENABLE set
``lowered_levels``      TRACK_THRESHOLD lowered below two rows of a bank whose request
                        names the lower one, then RAA_MMT lowered below a count
``enable_toggle``       CTRL.ENABLE cleared and set under traffic. The phase fails unless a
                        count hold, an RFM request served and a withdrawn DRFM request
                        were seen with ENABLE clear.
``window_restart``      TRACK_WINDOW writes in disable windows under hammers, with REFAB
                        in the restart cycle on half of the channels
``drfm_none``           A DRFM request left waiting while a second row takes the count to
                        RAA_MMT, so that the held bank shows none after its DRFM
``reset_mid_traffic``   Three resets of the unit under traffic, with early APB reads and
                        the RFMs owed after each reset
``tenant_counts``       CNT_CTRL snapshots with and without CLEAR, DRFM limits of 0, 3 and
                        40, W1C clears. The clearing intervals must add up to the ACTs the
                        stand-ins issued.
``threshold_one``       TRACK_THRESHOLD 1, with rows that fill a table and take entries
                        over, and the DRFM trigger counts read from a snapshot
``forward``             Back-to-back ACTs and DRFM then ACT to one bank with the tracker
                        disabled, then four ACTs in consecutive cycles with it enabled
``raa_saturation``      Directed case. The stand-ins ignore the hold and issue 65,535
                        back-to-back ACTs per channel. The stack refuses the ACTs past its
                        limit and counts them and those past RAA_MMT apart, and the phase
                        fails unless it saw them.
``estimate_saturation`` 2^22 - 1 ACTs to one row per channel, tracker disabled, W = 2^15,
                        each RFM request served as it shows
======================= ===================================================================

The test fails when any cover point of the testbench is zero. They are each
request kind shown and served, a hold from the count and from the table, a
clear of a loaded table, an eviction, a forward, RAA and estimate saturation,
the tenant limit interrupt, the second row of a held bank served first,
RAA_MMT lowered below a count, an APB access in the first cycle after reset,
a snapshot with ACTs in its access cycle, RFMs after a reset, a window
restart of a loaded table, a DRFM request withdrawn by a disable, a hold and
an RFM request served with ENABLE clear, a held bank showing none after a
DRFM, a DRFM trigger of a row taking an entry over, and each kind of refused
write that the configuration can reach. A TRACK_WINDOW write with LOG2 above
``row_bits`` cannot be made at 15 row bits, because the 4-bit field holds
at most 15. The model has the rule, but it is not exercised and the test
reports it as not checked.

13.6 Running and results
------------------------

``make test-rfm`` builds the testbench from rtl/stk_rfm.f into
``build/rfm`` and runs seed 1 (about 4.8 million cycles, of which 4.3 million
are the estimate saturation). ``make test-rfm-long`` runs seeds 2 to 4 with
four times the traffic of each phase. ``RFM_KNOWN_FAIL`` in dv/rfm/unit.mk
names the checks that fail at this revision, as a phase or as
``<phase>:<output>``, and the testbench reports them as XFAIL. The RTL's own
assertions report without stopping the run. The target counts only
assertions whose scope lies inside the unit, and fails on any that is not in
``RFM_KNOWN_ASSERT`` and on a listed one that passes.

The results of ``make test-rfm`` at revision 4ac8df9, whose RTL of the unit
is that of 21de50f, are listed below. Both lists of known failures are empty.

=============================================== ==============================================
Check                                           Result
=============================================== ==============================================
Output and APB checks, all 25 phases            Pass, 4,805,148 cycles checked
Stack RAA rule, clear count, row and victim     Pass, 3,471,794 bound checks. Largest share of
bounds                                          the victim bound 0.81, of the row bound 0.83
Cover points                                    All non-zero
RTL assertions                                  None failed
Processor time                                  2 min 27 s for the run, 3 min 14 s with the
                                                build from an empty build folder
=============================================== ==============================================

``make test-rfm-long`` at the same revision passed on seeds 2, 3 and 4, about
6.0 million cycles each and 10 min 4 s of processor time in all. No RTL
assertion failed. The largest share of the victim bound was 0.81 and of the
row bound 0.89.

The following are not checked by this testbench: the observe inputs of the
first cycle after reset (the stand-ins send nothing there), a TRACK_WINDOW
write with LOG2 above ``row_bits``, the saturation of the 32-bit tenant
counts and of the 17-bit progress, a command in the cycle in which the reset
is asserted beyond the stack's count, and the bounds with T_RC below 12 DRAM
clocks. The clear-count check has not been seen to fail, as neither switch of
section 13.3 breaks it.

The model and the phases were written from the datasheet. After they passed,
the unit's RTL was read once, which found that it ends a window when the
refresh count is at or above 2^LOG2 - 1, where the datasheet says at it. The
two differ only for a count left above a shortened window, which a
TRACK_WINDOW write never leaves, because the write restarts every count.

The eight mutant rows of the unit (m47 to m54 of dv/mutants/mutants.tsv, four
control and four data lines, deliberate test bugs applied to copies) were
run against ``make test-rfm`` by ``dv/mutants/run.py --units rfm`` at revision
1f70bfd, whose unit RTL is that of this revision, and all eight were killed.
