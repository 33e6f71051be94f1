.. ============================================================================
.. port.rst
.. AXI host port and address map datasheet
.. ============================================================================

###########################################
AXI Host Port (stk_port) and Map (stk_amap)
###########################################

1 Design
========

Each AXI4 slave port of ``stk_axi`` is one ``stk_port_axi`` with its own
``stk_amap``. The port accepts bursts into transaction trackers, splits them into
line requests, maps every line to a physical address, and holds the lines in one
virtual output queue per channel until the channel's admission arbiter grants
them. Returning lines land in a response buffer at the slot that the line took
at split, and a release engine sends them on R in per-ID order. Write data is
merged into whole lines in a write buffer before the line is queued, and B is
sent once every line of the burst has been admitted.

.. code-block:: text

    AR ──> AR queue ──> read splitter ──> slot ──┐
                                                 ├──> stk_amap ──> VOQ[c] ──> adm_*[c]
    AW ──> AW queue ──> write splitter ──> line ─┼─┐        │
    W  ─────────────────────────> beat merge ────┘ │        └──> outside window: DECERR
                                        │          │
                                   write buffer <──┘ ──> wdata_o (cycle after grant)
    rsp_i ──> response buffer ──> release engine ──> R
    admitted or refused lines ──> write trackers ──> B

The modules are listed below. The split, ID ordering and release are separate
modules so that the native port can reuse the queues and buffers.

=========================== ==================================================
Module                      Contents
=========================== ==================================================
``stk_port_axi``            Acceptance, map arbitration, glue
``stk_port_split``          Burst to line requests
``stk_port_id_order``       Per-ID acceptance order of trackers
``stk_port_release``        Read trackers, line lists, R release
``stk_port_bresp``          Write trackers, B release
``stk_port_wmerge``         W beats merged into lines
``stk_port_wbuf``           Write buffer (64 lines with strobes)
``stk_port_rbuf``           Response buffer (128 slots) and slot allocation
``stk_port_voq``            Per-channel virtual output queues, write presentation
``stk_port_ram_fifo``       FIFO on ``stk_ram_1r1w`` with a three-entry output stage
``stk_port_alloc``          Free-index allocator
``stk_port_pick``           Round-robin pick, log depth
``stk_port_first``          Lowest set bit, log depth
``stk_amap``                Window check and address map
=========================== ==================================================

2 Ports
=======

The ports of ``stk_port_axi`` are listed below. ``CFG`` is ``stk_pkg::stk_cfg_t``.

======================= ==== ============================== ==========================================
Port                    Dir  Type                           Meaning
======================= ==== ============================== ==========================================
``clk_i``               in   logic                          Controller clock
``rst_ni``              in   logic                          Asynchronous reset, active low
``open_i``              in   logic                          Init done and no map conflict
``axi_req_i``           in   ``axi_req_t``                  AW, W, AR channels, B and R ready
``axi_rsp_o``           out  ``axi_rsp_t``                  B and R channels, AW, W and AR ready
``port_cfg_i``          in   ``stk_port_cfg_t``             Tenant source and register tenant
``map_cfg_i``           in   ``stk_map_cfg_t``              Map selects and XOR enable
``tenant_cfg_i[t]``     in   ``stk_tenant_cfg_t``           Window, confinement and row base
``adm_valid_o[c]``      out  logic                          Head of the channel's queue is valid
``adm_req_o[c]``        out  ``req_t``                      Head request
``adm_grant_i[c]``      in   logic                          Head admitted at this edge
``wdata_o``             out  ``stk_wdata_t``                Line of the write presented last cycle
``rsp_valid_i``         in   logic                          Line returned for this port
``rsp_i``               in   ``stk_line_rsp_t``             Slot, response and data
``idle_o``              out  logic                          Nothing outstanding
======================= ==== ============================== ==========================================

3 Pipeline
==========

An idle read passes the stages below. A read can be granted in the cycle in
which ``adm_valid_o`` rises.

===== ============================================================================
Cycle Stage
===== ============================================================================
0     AR handshake, tracker allocated, burst written to the AR queue (bypass)
1     Splitter presents the first line, response slot allocated
2     Map stage 1 (window compare, field selects, row offset)
3     Map stage 2 (physical row), VOQ push through the queue bypass
4     Head presented on ``adm_valid_o``
===== ============================================================================

Writes take the same path from the moment the last beat of a line is accepted
on W. The R path is one cycle from an issued beat to the R output queue, and a
beat can be issued in the cycle after its line is written into the response
buffer.

4 Buffers
=========

The storage of one port is listed below. RAMs sit behind ``stk_ram_1r1w``.

========================= ======= ================================= ===========
Buffer                    Entries Contents                          Storage
========================= ======= ================================= ===========
AR queue                  128     Burst, tenant, tracker            RAM
AW queue                  64      Burst, tenant, tracker            RAM
Read trackers             128     ID, beats, first slot, flags      Flops
Write trackers            64      ID, lines pending, flags          Flops
Line lists                128     Owner, next slot, beats of next   Flops
Response buffer           128     512 data bits and response        RAM
Write buffer              64      512 data bits and 64 strobes      RAM
Write line descriptors    8       Buffer line, beats, address       Flops
Virtual output queue      192 x 4 ``req_t``                         RAM
R output queue            4       R beat                            Flops
B output queue            2       B response                        Flops
========================= ======= ================================= ===========

Every virtual output queue holds as many entries as the port has response
slots and write buffer lines together, so a line is never refused by its queue
and a channel that grants nothing holds only its own lines.

5 Bursts
========

5.1 Line requests
-----------------

A burst is cut into line requests in beat order. Each request holds a run of
consecutive beats that fall in one line. The rules that section 4.1 of the
interface specification leaves open are listed below.

=============================== ===================================================
Case                            Rule
=============================== ===================================================
FIXED read                      One line request per beat
FIXED write                     One line request holding every beat
WRAP inside one line            One line request holding every beat
WRAP over several lines, start  The start line is requested twice, once for the
inside a line                   beats up to its end and once after the wrap
INCR crossing 4 KiB             Carried out at the incremented addresses
AxSIZE above 6                  Treated as 6
WRAP with an illegal length     Carried out at unspecified lines of the burst's
                                region, and completes
=============================== ===================================================

Each line request is checked against the tenant window on its own. A read line
outside the window returns DECERR with zero data on each of its beats, so no
data of any tenant is returned for it.

5.2 Write data
--------------

W beats are accepted only for lines that the write splitter has already cut,
so a W beat that arrives before its AW waits. The bytes of a beat whose WSTRB
bit is set are merged into the line. Strobes outside the lanes of a narrow beat
are taken as given, as AXI requires them low. A line is partial when the
merged strobe is not all ones. WLAST is checked by an assertion only.

6 Admission
===========

``adm_req_o[c]`` carries ``port = PORT_INDEX``, the tenant, the physical
address without the channel, ``partial`` and ``slot``. For a read ``slot`` is
the response slot, and for a write it is the write buffer line.

At most one write head is shown per cycle, because the write buffer has one
read port. The write chosen rotates every cycle among the queues whose head is a
write, granted or not. A write head that is not chosen holds ``adm_valid_o``
low, so ``adm_valid_o`` of a queue can fall without a grant. The write buffer
is read at the chosen line every cycle and the line appears on ``wdata_o`` in
the next cycle. The line is freed at its grant.

7 Read release
==============

A read transaction may start when its first line has landed and no older
transaction of its ID remains, other than the transaction that is active or
queued to start next. One transaction is active at a time and sends one beat
per cycle while its lines are in the response buffer. When the next line of
the active transaction has not landed, R waits for it, because beats of one
transaction are never interleaved with another's. A slot is freed when the last
beat of its line is issued and its successor in the transaction is known. A
tracker is freed when its last beat enters the R output queue.

Read trackers and response slots are allocated by lowest free index. Slots are
taken at split in acceptance order, and the splitter waits while none is free.

8 Write responses
=================

A write tracker counts the lines that are split and not yet admitted or
refused. B is queued once the burst is fully split, the count is zero and the
tracker is the oldest of its ID. BRESP is DECERR when any line was outside the
window and OKAY otherwise. B responses of different IDs can pass each other.

9 Reset and idle
================

While ``rst_ni`` is low no handshake completes. Ready is taken from a flop that
reset clears, so AR and AW are accepted from the second cycle after reset ends
when ``open_i`` is high. ``idle_o`` is high when no read or write tracker is in
use and the R and B output queues are empty.

10 Address map
==============

10.1 Pipeline
-------------

``stk_amap`` has a fixed latency of two cycles (``LATENCY``). The first cycle
compares the window and selects the column, channel, bank group, bank and row
offset bits. The second adds ``ROW_BASE``. Everything that depends only on the
map registers is computed into registers: per tenant the window mask, the
confinement and the source bit of each row-offset bit. A register write
therefore takes effect for lookups from the second cycle after it, which the
MAP access rule allows because such writes are made only while idle.

10.2 Rows reached
-----------------

The row offset is built from the offset bits below WIN_LOG2 that no field
consumes. A tenant therefore reaches ``2^(WIN_LOG2 - u)`` rows from ROW_BASE,
where ``u`` is the number of consumed selects (column, and the unforced channel
and bank bits) that lie below WIN_LOG2. This is the row count of section 3.4 of
the interface specification.

11 Verification
===============

The port testbench drives random bursts of every type and size, random IDs,
backpressure on R, B and the grants, W beats ahead of and far behind their AW,
and windows that bursts leave part way. A channel model grants at random and
returns lines in random order per channel with data computed from the address.
The scoreboard predicts read data and response per beat, per-ID order, B order
and BRESP, and each admitted write line with its strobes. The map testbench
compares the map with a bit-level reference and checks that confined windows
are one to one and that tenants allowed by the conflict rule do not share lines.

The measured figures are listed below.

=========================================== ========== ======================
Figure                                      Value      Make target
=========================================== ========== ======================
R beats per cycle, 4 KiB bursts             1.000      ``test-port``
R beats per cycle, single lines of one ID   1.000      ``test-port``
Idle read, AR handshake to ``adm_valid_o``  5 cycles   ``test-port``
Lookups compared with the reference         83,320     ``test-amap``
=========================================== ========== ======================

``test-amap-rule-rows`` builds two tenants that section 3.4 allows, with
channel selects above WIN_LOG2, and checks that they share no line.

12 Synthesis
============

``stk_port_axi`` is synthesized for ASAP7 with the shared synthesis set-up at a
clock period of 2.78 ns (360 MHz). Input and output ports each keep 30 % of the
period for the neighbouring units, and slack is taken at the slow (WC) corner
before placement.

The RAMs of the port are larger than the flow accepts without macros, and
``stk_ram_1r1w`` does not yet map to them. For this run the wrapper was replaced
by a stand-in that registers every input and drives ``rd_data_o`` from a flop,
so paths into and out of each RAM are timed against a flop while the arrays
are left out. The stand-in is not part of the design. Its file list differs
from ``rtl/port/stk_port_axi.f`` only in that file. The results are listed
below.

================================ ==============================================
Quantity                         Result
================================ ==============================================
Cells                            121,342 (about 2,700 are stand-in flops)
Area                             16,981.6 um2, RAM arrays excluded
Worst setup slack, WC            +670.0 ps
Worst path                       ``map_cfg_i`` to the per-tenant map registers
                                 of ``stk_amap``, 28 cells
Worst register-to-register slack +1,438.4 ps, VOQ output stage to the write
                                 tracker line counts, 31 cells
Read pick path                   +1,527.0 ps, active tracker to the queued
                                 tracker index, 26 cells
================================ ==============================================

The figures were measured by ``make synth SYN_TOP=stk_port_axi
SYN_F=<list with the stand-in>``. The synthesis step passed, but the timing
script of the set-up failed at that time, so the timing was taken from the
same netlist with the set-up's earlier timing script. The register-to-register
and read pick rows come from extra ``report_checks`` calls on that netlist.
Timing after placement and routing has not been run, and the RAM macros'
access and setup times are not included.

The read release was changed for timing before this run. The queued
transaction holds only its tracker index, and its ID, beat count and first
line are read from the tracker when it becomes active. The successor of the
active and queued transactions is found by comparing each tracker's
predecessor index (kept by ``stk_port_id_order``) with their tracker indices,
rather than by decoding a next pointer read through a 128-way mux. This
removes the tracker field mux and the next-pointer mux from the 128-way pick
path. Latency and order at the ports are unchanged, and ``test-port`` gives
the same cycle counts as before. The release path before the change was not
synthesized to completion, so its slack is not known.
