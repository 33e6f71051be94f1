.. ============================================================================
.. datapath.rst
.. Write and read data paths, buffers and crossbar
.. ============================================================================

#########################
Stikine-HBMC Data Path
#########################

1 Design
========

Each channel (``stk_chan``) holds a write path and a read path beside its
scheduler. The write path keeps the line of every queued write in a write
buffer indexed by queue entry, keeps the old lines of partial writes in an RMW
buffer, merges and encodes at issue, and drives ``phy_wdata_o`` exactly WL
cycles after the WR. The read path pairs each expected line with the PHY read
data, decodes it, and steers it either into the channel response buffer or into
the RMW buffer. In ``stk_core`` the response crossbar moves lines from the four
channel response buffers to the ports.

The per-channel modules are listed below.

================== ============================================================
Module             Contents
================== ============================================================
``stk_rmw``        Write buffer, RMW buffer, issue delay, merge, ``stk_ecc_enc``
``stk_chan_rd``    PHY read register, pairing, ``stk_ecc_dec``, line steering
``stk_poison_rec`` Poison record of the channel
``stk_chan_rsp``   Channel response buffer, one queue per port
``stk_xbar``       Response crossbar (one in ``stk_core``)
``stk_scrub``      Scrub requesters and error log (one in ``stk_core``)
``stk_core_wsel``  Write-data steering and bandwidth event (one per channel in
                   ``stk_core``)
================== ============================================================

In this section cycle W is the cycle of a WR or WRA on the column lane and
cycle R the cycle of an RD or RDA.

2 Write path
============

2.1 Write buffer
----------------

The write buffer holds 64 lines of 512 data bits and 64 strobes, one per queue
entry, in one ``stk_ram_1r1w``. When a write is enqueued in cycle T at the
entry given by the scheduler, the port presents its line on ``wdata_i`` in
cycle T+1 (section 12.1 of the interface specification), and the line is
written at that entry in cycle T+1. The entry is held until ``wbuf_free``. A
WR can issue in cycle T+1 at the earliest, and its buffer read falls in cycle
T+2 or later, so the read always sees the line.

The write buffer, the RMW buffer (section 2.4) and the channel response buffer
(section 4) are each one ``stk_ram_1r1w``. In synthesis an array of more than
4,096 bits is built from register-file macros by ``stk_ram_tiles``, and a
smaller one from flops. In both, read data follows ``rd_en_i`` by one cycle,
and a read and a write of one address in the same cycle return the old word.

2.2 Issue pipeline
------------------

Only the issue record (entry, RMW flag and RMW slot) is delayed, never the
576-bit line. The record enters a delay line at a stage chosen by WL and
reaches the buffer read exactly when the line must leave for the encoder. The
stages are listed below.

============================ ======================= ==========================
Stage                        Cycle                   Contents
============================ ======================= ==========================
WR on the column lane        W                       ``wr_issue`` from the scheduler
Buffer read                  W + WL - 3              Write buffer and RMW buffer addressed
Buffer data, release         W + WL - 2              Lines read, ``wbuf_free`` and ``rmw_free``
Merge register               W + WL - 1              Merged line and poison flag
Encoder output, PHY          W + WL                  ``phy_wdata_o`` valid
============================ ======================= ==========================

The pipeline from the issue register to the encoder output takes four cycles,
so the minimum WL is 4, which is the lower limit of the LATENCY register. Any
WL from 4 to 31 is met exactly. WL must not change while writes are in flight,
which the STATIC access of LATENCY ensures.

2.3 Merge and poison
--------------------

For a plain write the line is taken as it is and its strobes must all be set.
For an RMW, byte b comes from the write when strobe b is set and from the old
line otherwise. A scrub has no write data. Its enqueue carries the scrub flag
(``alloc_i.scrub``), and its line is written into the buffer with every strobe
clear, whatever the core steers to ``wdata_i``, so its merge keeps the old
line. The flag is also kept per entry for the write-back decision.

The merged line is encoded poisoned when the old line decoded as
uncorrectable or poison, or when its read-valid was missing. Data read from a
bad line is never encoded as good.

2.4 RMW buffer
--------------

The RMW buffer holds 16 old lines in one ``stk_ram_1r1w``, each 512 data bits
and one poison flag. The decoder fills slot ``rmw_slot`` of the read's tag.
``rmw_done`` (``stk_rmw_done_t``, with the entry) reaches the scheduler one
cycle after the fill, so a WR issued on it always finds the old line written.
The slot is released with ``rmw_free`` in the cycle after its buffer read.

For a scrub entry ``rmw_done.skip`` is set unless the fill is ECC_CORRECTED
with ``status.outside`` set and the line is not missing. A skipped entry gets
no WR. The scheduler retires it at ``rmw_done``, releases its dependents and
frees the entry, and ``stk_rmw`` sends no ``wbuf_free`` for it. Its old-data
slot is kept in a pending mask from the fill and released with ``rmw_free`` in
the first cycle, from the ``rmw_done`` cycle on, in which no write releases a
slot. The lowest pending slot goes first, and the channel is not idle while one
waits.

The poison flag of every slot is also kept in flops, so at each WR ``stk_rmw``
reports on ``wr_poison_o``, in the cycle of the WR, whether the line will be
stored poisoned. The poison record uses it (section 3.3).

3 Read path
===========

3.1 Pairing
-----------

The scheduler pops the tag of each read exactly RL cycles after the RD
(``rd_return_valid``). The tag and ``phy_rdata_i`` are registered together at
the PHY boundary, and the pair is judged in cycle R + RL + 1 as listed below.

============ ============ =========================================================
Line due     Read-valid   Outcome
============ ============ =========================================================
yes          high         Decoded with its tag
yes          low          Decoded with its tag and marked missing, returned as
                          SLVERR or stored poisoned, ``phy_missing`` pulses
no           high         Dropped, ``phy_spurious`` pulses
no           low          Nothing
============ ============ =========================================================

A missing line keeps its place in the decoder, so later tags never slip.

3.2 Decode and steering
-----------------------

The decoder has a fixed latency of DEC_LATENCY cycles (8) and carries the tag,
the missing bit and the record hit beside the line. A line with the record hit
is reported as ECC_POISON, with errors 0 and ``outside`` clear, and
``ecc_evt.record`` is set. In cycle R + RL + 1 + DEC_LATENCY each
decoded line produces one ECC event for the registers and goes to exactly one
place. A host line is pushed into the channel response buffer with RESP
SLVERR when it was uncorrectable, poison or missing, and OKAY otherwise. An
RMW line fills the RMW buffer.

3.3 Poison record
-----------------

``stk_poison_rec`` keeps up to 16 line locations (``stk_line_loc_t``) with a
valid bit each in flops. Every lookup compares all 16 in parallel. The line of a
column command is taken from the command (bank group, bank, column) and from
``bank_state`` of its bank, which holds the open row in the cycle of the
command. Its ports are listed below.

=================== ====== ===========================================================
Signal              Dir    Meaning
=================== ====== ===========================================================
``rd_issue_i``      in     RD or RDA on the column lane this cycle
``wr_issue_i``      in     WR or WRA on the column lane this cycle
``wr_poison_i``     in     The WR stores its line poisoned (``stk_rmw``)
``cmd_loc_i``       in     Line of the column command
``rd_return_i``     in     A read tag is popped (``rd_return_valid``)
``rd_hit_o``        out    The popped read's line was held at its RD
``rd_return_loc_i`` in     Line of the popped tag, checked by an assertion only
``ecc_evt_i``       in     Decoder result, for scrub inserts
``overflow_o``      out    An insert found the record full (sticky until reset)
``count_o``         out    Lines held
=================== ====== ===========================================================

The column command, its line and ``wr_poison`` are registered, and the record
works on them one cycle after the command, which keeps the 16 comparators off
the column picker's path. Every command is delayed alike, so a read issued
after a write sees that write's change and a read issued before it does not.
A WR of a poisoned line takes the lowest free place and a scrub insert the
highest, so both fit in one cycle. A WR of a good line clears the place that
holds it. A scrub insert takes effect at the edge after its decoder result,
before any dependent of the scrub can issue. The hit of each RD waits in a
64-deep FIFO of one bit until the read's tag is popped, RL cycles after the
RD, and is registered with the tag into the decoder. The hit is pushed at the
end of the cycle after the RD, so the scheduler's read-return delay must be at
least 2 cycles. Reads return in issue order, so the FIFO needs no tag. An
assertion keeps a second FIFO of the lines looked up and checks each against
the ``loc`` of the popped tag.

4 Channel response buffer
=========================

The buffer holds 32 lines of slot, RESP and data in one ``stk_ram_1r1w``. Each
destination port has its own queue, a linked list through next pointers held
in flops, with a head and a tail per port. Free lines are kept in a mask and
the lowest free line is taken at each push. The scheduler issues a host read
only against a credit, and starts with 32, so a push always finds a free line.

The interface of ``stk_chan_rsp`` is listed below.

==================== ====== =========================================================
Signal               Dir    Meaning
==================== ====== =========================================================
``push_valid_i``     in     Decoded host line this cycle
``push_port_i``      in     Destination port
``push_rsp_i``       in     Slot, RESP and data
``avail_o[p]``       out    Port p holds a line in the next cycle
``take_i``           in     Take the head line of ``take_port_i``
``rsp_valid_o``      out    Line taken in the previous cycle, on ``rsp_o``
``credit_return_o``  out    One read credit back to the scheduler
``empty_o``          out    No line held
==================== ====== =========================================================

``avail_o`` looks one cycle ahead. In cycle t it shows the ports that will
hold a line in cycle t+1, after the take and the push of cycle t, so a line
pushed in cycle t is shown in cycle t. A take in cycle t must name a port that
holds a line in cycle t, which is the port shown in cycle t-1. It reads the
head line, which leaves on ``rsp_o`` in cycle t+1 together with its credit.
Lines of one port leave in push order. Lines of different ports are
independent.

5 Response crossbar
===================

``stk_xbar`` computes one matching per cycle between channels and ports from
the ``avail_o`` vectors. Channels choose in turn, starting from a first channel
that rotates after every cycle with a take. Each channel takes its
round-robin choice among its ports that no earlier channel has taken. The
choice starts at the channel's pointer, which moves past the port served only
when the channel chose first. The matching is maximal: a channel is left
without a take only when every port it has lines for is already served. So
one line leaves each channel and one line enters each port per cycle at most,
and a port that is busy never holds back lines for other ports.

The matching is made one cycle ahead and registered. The matching of cycle t
uses the ``avail_o`` of cycle t, which already accounts for the take in
flight and the push of cycle t, and becomes ``take_o`` and ``take_port_o`` in
cycle t+1. The take and the buffer's RAM read address therefore leave from
flops, and the matching runs from registered state to the take registers
only. The next-cycle view is exact, so a line pushed in cycle t can be taken
in cycle t+1, as before the take was registered, and no cycle is added to
the read return path.

A channel is first once in every ``num_channels`` cycles while it holds lines,
and each of its turns as first advances its pointer past one port. A line at
the head of a port queue therefore waits at most ``num_channels`` times
``num_ports`` matchings (16 for ``stk_axi``, 32 for ``stk_nat``) before it is
matched. Moving the pointer on every take would not keep this bound, because a
later turn can step past a port that an earlier channel holds.

A line pushed in cycle t is matched in cycle t at the earliest, taken in cycle
t+1 and is on the port's ``rsp_valid_i`` and ``rsp_i`` in cycle t+2. The port
writes it into its response buffer at its slot.

5.1 Timing
----------

The four turns of the matching are in series, so its depth grows with the
number of ports. With the take decided in the same cycle, the path ran from
the port line counts of a channel through the matching to the RAM read address
of every channel, and missed the clock at eight ports. Registering the
take removes the RAM read address and the read pointer multiplexer from that
path, and the one-hot pick lets each turn mask the ports already used without
a decoder. A shallower request-and-grant matching was not chosen, because a
single round is not maximal and a channel would then hold lines for a free
port while another channel takes the port it asked for.

The crossbar alone was synthesized at eight ports before placement with
``make synth SYN_TOP=stk_xbar VERILOG_TOP_PARAMS="CFG stk_pkg::STK_CFG_NAT"``
and a file list (``SYN_F``) of ``stk_pkg.sv`` and ``stk_xbar.sv``, at the slow
ASAP7 corner with the unit constraints, which give every port 30 % of the
period as external delay. It was run at revision 548bcc1 and, for comparison,
with the crossbar of revision 0306cbe. The results are listed below.

========================================== ============== ==============
Figure                                     0306cbe        548bcc1
========================================== ============== ==============
Worst setup slack                          -1195.6 ps     726.0 ps
Worst register-to-register setup slack     191.8 ps       1384.4 ps
Worst delay from ``avail_i``               2307.6 ps      1185.7 ps
Cells                                      12381          11163
Cell area                                  1450.7 um^2    1382.6 um^2
========================================== ============== ==============

The worst delay from ``avail_i`` ends at ``take_port_o`` in 0306cbe and at a
pointer register in 548bcc1. Both exclude the external input delay.

The worst path of 548bcc1 runs from ``avail_i`` through the four turns to a
pointer register. In the whole block the same path starts at the line counts
of a channel response buffer, which adds the next-cycle view of ``avail_o``
and no RAM pin.

The ports see the same lines in the same cycles as before. The ``stk_axi``
top-level runs ``random_util`` and ``r10_stream`` on seed 1
(dv/top/run_top.sh) gave identical logs with the RTL of 0306cbe and of
548bcc1.

6 Core
======

The write data of port p (``wdata_o``, one cycle after the grant of its write)
goes to the channel that granted it. The ports open when init has completed and
STATUS.MAP_CONFLICT is clear. STATUS.IDLE is set when every port is idle and
every channel is idle. A channel is idle when its queue is empty, no write is
between WR and the PHY, no read is in the decoder and its response buffer is
empty. Beside its units, ``stk_core`` holds only the open condition and this
idle reduction.

6.1 Write-data steering
-----------------------

One ``stk_core_wsel`` sits between the admission arbiter and each channel. It
holds the write-data steering of the channel and its bandwidth event
register, and it takes ``CFG``, ``req_t`` and ``wdata_t`` as its neighbours
do. Its ports are listed below.

=================== ====== ====================== ================================================
Signal              Dir    Type                   Meaning
=================== ====== ====================== ================================================
``grant_i[p]``      in     logic [7:0]            Tenant grants of port p by the arbiter
``scrub_grant_i``   in     logic                  Scrub request granted
``enq_valid_i``     in     logic                  Enqueue into the channel queue
``enq_req_i``       in     ``req_t``              The enqueued request
``wdata_i[p]``      in     ``wdata_t``            Write line of port p
``wdata_o``         out    ``wdata_t``            Line of the write enqueued in the previous cycle
``bw_evt_o``        out    ``stk_bw_evt_t``       Bandwidth event of the previous enqueue
=================== ====== ====================== ================================================

The module registers the port of every grant, and in the next cycle it
selects that port's ``wdata_i`` onto ``wdata_o``. A granted scrub has no line,
so ``wdata_o`` is zero (data and strobes) in the cycle after it. The register
keeps its port between grants, so ``wdata_o`` shows some port's line in
cycles that follow no write, and the channel ignores it then. ``bw_evt_o`` is
the registered enqueue with its write flag and tenant, and it is not valid
for a scrub. It goes to the tenant line counters of ``stk_regs``.

7 Patrol scrub and error log
============================

One ``stk_scrub`` in ``stk_core`` serves every channel. Its ports are listed
below.

========================== ====== ============================ =================================================
Signal                     Dir    Type                         Meaning
========================== ====== ============================ =================================================
``enable_i``               in     logic                        Init has completed
``scrub_cfg_i``            in     ``stk_scrub_cfg_t``          SCRUB_CTRL, SCRUB_INTERVAL and SCRUB_RANGE
``scrub_valid_o[c]``       out    logic                        Scrub request of channel c
``scrub_req_o[c]``         out    ``stk_chan_req_t``           The request (write, partial and scrub set)
``scrub_grant_i[c]``       in     logic                        Request taken by the arbiter of channel c
``ecc_evt_i[c]``           in     ``stk_ecc_evt_t``            Decoder result of channel c
``record_overflow_i``      in     logic [NUM_CHANNELS-1:0]     Sticky directory overflow of each channel
``pass_pulse_o``           out    logic [NUM_CHANNELS-1:0]     Channel c finished a pass (one cycle)
``record_complete_o``      out    logic [NUM_CHANNELS-1:0]     POISON_STATUS.RECORD_COMPLETE
``elog_head_o``            out    ``stk_elog_entry_t``         Oldest log entry
``elog_count_o``           out    logic [5:0]                  Entries held, 0 to 32
``elog_drops_o``           out    logic [31:0]                 ELOG_DROPS
``elog_overflow_o``        out    logic                        Some event was dropped (one cycle)
``elog_pop_i``             in     logic                        Remove the head (ignored when empty)
``elog_drops_clear_i``     in     logic                        Clear ELOG_DROPS
========================== ====== ============================ =================================================

In ``stk_core`` these connect through the wires ``scrub_valid``, ``scrub_req``,
``scrub_grant``, ``scrub_cfg``, ``scrub_pass``, ``record_complete``,
``record_overflow`` (driven by the channels' ``record_overflow_o``),
``elog_head``, ``elog_count``, ``elog_drops``, ``elog_overflow``, ``elog_pop``
and ``elog_drops_clear``. The poison-record bit of a log entry is the
``record`` field of ``stk_elog_entry_t``.

Each channel counts the cycles since scrubbing became active or since its last
grant, and a registered request bit is set once the count reaches
SCRUB_INTERVAL. The position is a counter of column, bank, bank group and row.
A count of scrubs granted and not yet decoded (at most the queue depth) holds
the next pass back until it reaches zero. The pass pulse follows two cycles
after the last decoder result of the pass, and RECORD_COMPLETE changes in the
same cycle.

The error log takes the four ``ecc_evt`` into a register stage and classifies
them. ``stk_elog_arb`` then holds one ``stk_elog_queue`` of four entries in
flops for each channel and group (``LOG_QUEUE_DEPTH`` in ``stk_scrub``). A
queue offers its head, or the arriving event when it is empty, and it takes an
arrival while full when its head leaves in the same cycle. Two ``stk_rr_arb``
choose among the heads, one per group, and the pointer of the second moves only
in cycles without a first-group head. The chosen entry is pushed into a
32-entry ``stk_fifo``. The arbiter reports the entry offered plus the arrivals
refused by full queues, and ``stk_elog`` adds that number minus the entry
stored to the drop count, so up to five drops are counted in one cycle. An
event is at the log head two cycles after its decoder result when its queue
and the log were empty. The wait bound of a queued event is given in the
interface specification, section 9.2.

8 Verification
==============

``make test-chan`` runs four random tests on fixed seeds in one binary. The
response buffer test pushes and takes at random rates with a per-port model,
with a reset under traffic. The write path test drives ``stk_rmw`` over WL 4,
31 and random values, loops every codeword back through the read path and
checks the data, the poison status and the exact WL. A quarter of its partial
writes are scrub entries whose steered line carries random strobes. It checks
that their write-back is the old line, the ``skip`` of every ``rmw_done``
against the fill status, the later ``rmw_free`` of every skipped slot, and
``wr_poison_o`` at every WR. The channel test runs
``stk_chan`` with its scheduler, timing checker and refresh against a PHY and
stack model. It checks every read against the writes admitted before it,
with full and partial writes, dropped and spurious read-valids, single symbol
errors, two erased lanes, a timing commit under traffic, a reset under traffic,
and RL and WL at 2 and 4 and at 31. The PHY model checks bank state for every
command, not the DRAM timings. The crossbar test runs both port counts with
full, single-port, single-channel and random loads and a reset under traffic.
It checks the routing of every line, the one-line limits, that the matching is
maximal and the waiting bound of section 5.
The channel test sends no scrub and never reaches 8 erased lanes, so record
hits in it only repeat what the decoder finds.

``make test-scrub`` runs four random tests on fixed seeds in one binary, each
against its own model in the testbench.

============ ================================================================================
Test         Contents
============ ================================================================================
``elog``     Four directed cases, each with the log drained and compared with entries in
             a fixed expected order. Both groups on all four channels in two cycles: all eight
             logged, first group in turn, no drop. Six cycles of first-group events on all
             channels: 22 logged, the two arrivals at full queues dropped. A correction on
             channel 0 under a first-group event on channel 1 in every cycle: the
             correction is the ninth entry, taken nine cycles after its result. A full
             log: a take dropped, also in the cycle of a pop, five drops in one cycle with
             every queue full, and a clear in a cycle of drops. Then events of every class
             at rates up to one per channel per cycle, random pops and drop clears, phases
             without pops, a reset under traffic. Head, count, drops and the overflow
             pulse are compared every cycle with a model, which also checks the wait
             bound of each group (19 and 145 cycles) for every event taken.
``record``   Random RD, WR (good or poisoned) and scrub results over pools of 12 and 40
             lines, two inserts in one cycle, returns in issue order, two resets. Every
             popped hit, the number of lines held and the overflow flag are compared every
             cycle.
``walk``     Full geometry over ranges of one to three rows, intervals 1 to 7, random grant
             delays and results out of order, a range change and a pause in mid-pass, init
             not done, a reset in mid-pass. Every request's line, that no line repeats in a
             pass, the exact cycle of every request and of every pass pulse are checked.
``complete`` One bank and two columns, so a pass over all 32,768 rows takes 65,536
             requests. Passes with a missing read or an 8-lane result, an overflow, and a
             partial range check RECORD_COMPLETE every cycle.
============ ================================================================================

Under the random traffic of ``make test-scrub`` (``elog``, seeds 1 and 2) the
longest waits are 19 cycles in the first group and 145 in the second, both
exactly at their bounds, and the correction cap takes 2,383 and 687 heads.
The tests do not reach the saturation of ELOG_DROPS, and the scrub bit of a
log entry is not exercised by the log test. Scrub at the top level is run by
``scrub_correct``, ``m2_scrub_race`` and ``poison_record_scrub`` of
``make test-top``.

9 Synthesis
===========

Each block is synthesized whole by ``make synth-block SYN_TOP=stk_axi`` (or
``stk_nat``) with its hierarchy kept. Elaboration gives every instance its
own module, so identical copies are first pointed at one module, and the four
channels, the decoder of each and every port unit that does not depend on the
port's index are then synthesized once. The port top itself differs by its
index, so each port has its own, small top module. Modules below about 1,000
gate equivalents are flattened into their parent, and in stk_nat that
includes the top module of each port. RAM macros count as one cell each,
with their full area. ``make synth-block-units`` prints the whole tree of one
run, summed over instances. The README (Measured results) lists both blocks
by unit and gives their timing.

9.1 Host port by unit
---------------------

The largest units of one host port of stk_axi (port 0) are listed below, at
revision a61bbd1.

=============================== ========= ============= =======
Unit                            cells     area (um^2)   macros
=============================== ========= ============= =======
Read release ``u_release``      114,024   14,923.1      0
Tenant queues ``u_tq``          46,440    8,212.3       8
Read queue ``u_ar_queue``       23,902    3,189.8       2
Write response ``u_bresp``      16,082    2,260.7       0
Address map ``u_map``           14,146    1,784.3       0
Write merge ``u_wmerge``        6,288     873.4         0
Read buffer ``u_rbuf``          2,553     2,815.8       9
Write buffer RAM and allocator  500       2,126.3       9
Port glue and other units       10,684    1,872.3       2
Whole port                      234,619   38,058.0      30
=============================== ========= ============= =======

9.2 Timing
----------

``make synth-block-sta`` reads the Yosys netlist of a block into OpenSTA with
the block's constraints: the clock at 2,777 ps and 30 % of the period as
maximum and 5 % as minimum delay at every port. Every path is timed, those
between units included, at the slow corner (WC) for setup. The reset input
and the output of the reset synchronizer are left out, because their nets
are unbuffered before placement. Before placement no wire carries
parasitics, so the flow's database adds nothing to this timing, and the run
takes about 8 GB for 2.6 million cells. ``make synth-block-report`` times the
same netlist from the flow's database at WC for setup and at BC for hold, one
corner per process, and took 9.9 GB for stk_axi.

Both reports give, for the worst path to each of the 5,000 worst endpoints,
the worst slack of every pair of start unit and end unit, where a unit is the
instance path two levels deep (for example ``u_core/g_chan[0].u_chan`` or
``g_port[1].u_port/u_tq``). A path between two units is found there even
where each unit meets on its own paths. The ten worst paths follow in full.

