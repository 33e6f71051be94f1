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

================ ==============================================================
Module           Contents
================ ==============================================================
``stk_rmw``      Write buffer, RMW buffer, issue delay, merge, ``stk_ecc_enc``
``stk_chan_rd``  PHY read register, pairing, ``stk_ecc_dec``, line steering
``stk_chan_rsp`` Channel response buffer, one queue per port
``stk_xbar``     Response crossbar (one in ``stk_core``)
================ ==============================================================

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
line otherwise. A scrub RMW with no strobe set writes the old line back.

The merged line is encoded poisoned when the old line decoded as
uncorrectable or poison, or when its read-valid was missing. Data read from a
bad line is never encoded as good.

2.4 RMW buffer
--------------

The RMW buffer holds 16 old lines in one ``stk_ram_1r1w``, each 512 data bits
and one poison flag. The decoder fills slot ``rmw_slot`` of the read's tag.
``rmw_done`` (with the entry) reaches the scheduler one cycle after the fill,
so a WR issued on it always finds the old line written. The slot is released
with ``rmw_free`` in the cycle after its buffer read.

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

The decoder has a fixed latency of DEC_LATENCY cycles (8) and carries the tag
and the missing bit beside the line. In cycle R + RL + 1 + DEC_LATENCY each
decoded line produces one ECC event for the registers and goes to exactly one
place. A host line is pushed into the channel response buffer with RESP
SLVERR when it was uncorrectable, poison or missing, and OKAY otherwise. An
RMW line fills the RMW buffer.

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
``avail_o[p]``       out    Port p has a line queued
``take_i``           in     Take the head line of ``take_port_i``
``rsp_valid_o``      out    Line taken in the previous cycle, on ``rsp_o``
``credit_return_o``  out    One read credit back to the scheduler
``empty_o``          out    No line held
==================== ====== =========================================================

A line pushed in cycle t is visible on ``avail_o`` from cycle t+1. A take in
cycle t reads the head line, which leaves on ``rsp_o`` in cycle t+1 together
with its credit. Lines of one port leave in push order. Lines of different
ports are independent.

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

A channel is first once in every ``num_channels`` cycles while it holds lines,
and each of its turns as first advances its pointer past one port. A line at
the head of a port queue therefore waits at most ``num_channels`` times
``num_ports`` cycles (16 for ``stk_axi``, 32 for ``stk_nat``) before it is taken.
Moving the pointer on every take would not keep this bound, because a later
turn can step past a port that an earlier channel holds.

A line taken in cycle t is on the port's ``rsp_valid_i`` and ``rsp_i`` in cycle
t+1. The port writes it into its response buffer at its slot.

6 Core
======

The write data of port p (``wdata_o``, one cycle after the grant of its write)
goes to the channel that granted it. Each channel registers the port of its
last grant for that purpose. The ports open when init has completed and
STATUS.MAP_CONFLICT is clear. STATUS.IDLE is set when every port is idle and
every channel is idle. A channel is idle when its queue is empty, no write is
between WR and the PHY, no read is in the decoder and its response buffer is
empty.

7 Verification
==============

``make test-chan`` runs four random tests on fixed seeds in one binary. The
response buffer test pushes and takes at random rates with a per-port model,
with a reset under traffic. The write path test drives ``stk_rmw`` over WL 4,
31 and random values, loops every codeword back through the read path and
checks the data, the poison status and the exact WL. The channel test runs
``stk_chan`` with its scheduler, timing checker and refresh against a PHY and
stack model. It checks every read against the writes admitted before it,
with full and partial writes, dropped and spurious read-valids, single symbol
errors, two erased lanes, a timing commit under traffic, a reset under traffic,
and RL and WL at 2 and 4 and at 31. The PHY model checks bank state for every
command, not the DRAM timings. The crossbar test runs both port counts with
full, single-port, single-channel and random loads and a reset under traffic.
It checks the routing of every line, the one-line limits, that the matching is
maximal and the waiting bound of section 5.
