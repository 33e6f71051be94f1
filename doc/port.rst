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
queue per channel and tenant until the channel's admission arbiter grants
them. Returning lines land in a response buffer at the slot that the line took
at split, and a release engine sends them on R in per-ID order, starting a
transaction only once all its lines have been admitted. Write data is
merged into whole lines in a write buffer before the line is queued, and B is
sent once every line of the burst has been admitted.

.. code-block:: text

    AR ──> AR lists ──> read splitter ──> slot ──┐
                                                 ├──> stk_amap ──> TQ[c][t] ──> adm_*[c][t]
    AW ──> AW queue ──> write splitter ──> line ─┼─┐        │
    W  ─────────────────────────> beat merge ────┘ │        └──> outside window: DECERR
                                        │          │
                                   write buffer <──┘ ──> wdata_o (cycle after grant)
    rsp_i ──> response buffer ──> release engine ──> R
    admitted or refused lines ──> write trackers ──> B

The modules are listed below. The split, ID ordering, queues and release are
separate modules so that the native port can reuse the queues and buffers.

=========================== ==================================================
Module                      Contents
=========================== ==================================================
``stk_port_axi``            Acceptance, map arbitration, glue
``stk_port_split``          Burst to line requests
``stk_port_id_order``       Per-ID acceptance order of trackers
``stk_port_tracker``        Tracker allocation, ID order, tenant check, split state
``stk_port_release``        Read trackers, line lists, R release
``stk_port_admit``          Read lines not yet admitted, per tracker
``stk_port_bresp``          Write trackers, B release
``stk_port_wmerge``         W beats merged into lines
``stk_port_wbuf``           Write buffer (64 lines with strobes)
``stk_port_rbuf``           Response buffer (128 slots) and slot allocation
``stk_port_tq``             Queues per channel and tenant, write presentation
``stk_port_txq``            Accepted reads per tenant ahead of the splitter
``stk_port_ram_fifo``       FIFO on ``stk_ram_1r1w`` with a three-entry output stage
``stk_port_alloc``          Free-index allocator
``stk_port_map``            ``stk_amap`` and the channel request built from it
``stk_port_stamp``          Free-running cycle stamp for latency samples
``stk_rr_arb``              Round-robin arbiter, log depth (rtl/common)
``stk_find_first``          Lowest set bit, log depth (rtl/common)
``stk_amap``                Window check and address map
=========================== ==================================================

Logic that both trackers or both front ends need is written once. The read
and write trackers are each one ``stk_port_tracker``, which holds the
allocator, the per-ID order, the tenant of each tracker for the check of
section 6.4 and the flag that the last line has been split. Both front ends
map through ``stk_port_map`` and free write buffer lines through the two
index ports of ``stk_port_wbuf`` (one granted line and one refused line per
cycle). ``stk_port_stamp`` gives the AXI release engine and the native
response stage their cycle stamps. ``stk_port_pkg`` holds the functions that
pick the tenant of a request, build an accepted burst and count the turns of
a stamp. None of these adds a register stage.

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
``qos_cfg_i``           in   ``stk_qos_cfg_t``              Committed QoS registers (PORT_CAP used)
``adm_valid_o[c]``      out  logic [NUM_TENANTS-1:0]        Head of queue (c, t) is presented
``adm_req_o[c][t]``     out  ``req_t``                      Head request of queue (c, t)
``adm_grant_i[c]``      in   logic [NUM_TENANTS-1:0]        One-hot or zero, head admitted at this edge
``wdata_o``             out  ``stk_wdata_t``                Line of the write presented last cycle
``rsp_valid_i``         in   logic                          Line returned for this port
``rsp_i``               in   ``stk_line_rsp_t``             Slot, response and data
``lat_sample_o``        out  ``stk_lat_sample_t``           Read latency, one per read transaction
``idle_o``              out  logic                          Nothing outstanding
======================= ==== ============================== ==========================================

3 Pipeline
==========

An idle read passes the stages below. A read can be granted in the cycle in
which ``adm_valid_o`` rises.

===== ============================================================================
Cycle Stage
===== ============================================================================
0     AR handshake, tracker allocated, burst written to its tenant's AR list
1     Splitter presents the first line, response slot allocated
2     Map stage 1 (window compare, field selects, row offset)
3     Map stage 2 (physical row), queue push through the head bypass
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
AR lists                  128     Burst, tenant, tracker            RAM
AR list heads             8       Oldest burst of each tenant       Flops
AR list links             128     Next tracker                      Flops
AW queue                  64      Burst, tenant, tracker            RAM
Read trackers             128     ID, beats, first slot, flags      Flops
Write trackers            64      ID, lines pending, flags          Flops
Line lists                128     Owner, next slot, beats of next   Flops
Admission counts          128     Read lines not yet admitted       Flops
Admission events          5       Granted or refused slot           Flops
Response buffer           128     512 data bits and response        RAM
Write buffer              64      512 data bits and 64 strobes      RAM
Write line descriptors    8       Buffer line, beats, address       Flops
Tenant queue entries      192 x 4 ``req_t``                         RAM
Tenant queue heads        3 x 32  ``req_t``                         Flops
Tenant queue links        192     Next entry                        Flops
R output queue            4       R beat                            Flops
B output queue            2       B response                        Flops
========================= ======= ================================= ===========

The tenant queues have one entry for every response slot and write buffer
line of the port, so a line is never refused by its queue, and a channel or
tenant that is not granted holds only its own lines.

Every array above 4,096 bits is a ``stk_ram_1r1w`` and is built from
register-file macros in synthesis. These are the AR lists (9,216 bits), the AW
queue (4,608), the response buffer (65,792), the write buffer (36,864) and the
tenant queue entries (7,680 per channel). Every array kept in flops is smaller
than that. The largest are listed below with the access that keeps them in
flops.

=============================== ====== ================================================
Array                           Bits   Access that needs flops
=============================== ====== ================================================
Tenant queue heads              3,840  All 32 heads are presented to admission in
                                       every cycle (3 entries of 40 bits per list)
Read tracker latency tags       2,816  The turn count of every tracker advances in
                                       the same cycle
Read tracker beats, first slot  2,944  Written at allocation and at the first link
and first beats                        of another tracker in the same cycle, and read
                                       in the cycle the queued transaction is loaded
Read tracker IDs and order      2,816  Every entry is compared with the new ID and
links (``stk_port_id_order``)          with the active and queued trackers in every
                                       cycle
Line lists                      2,944  The owners of up to seven slots are read in one
                                       cycle (four grants, a refusal, two arrivals)
Tenant queue links              1,536  Read at the fetched head of each of the four
                                       channels in one cycle, and a list can be
                                       fetched again in the next cycle
Admission counts                1,024  Up to six changes in one cycle (a link and
                                       five granted or refused lines), and every
                                       count is compared with zero in every cycle
AR list links                   896    Read in the cycle its tenant is chosen, to
                                       address the RAM in that cycle
=============================== ====== ================================================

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

6.1 Requests
------------

``adm_req_o[c][t]`` carries ``port = PORT_INDEX``, the tenant, the physical
address without the channel, ``partial`` and ``slot``. For a read ``slot`` is
the response slot, and for a write it is the write buffer line. ``lc`` and
``scrub`` are left clear.

6.2 Tenant queues
-----------------

Mapped lines wait in ``stk_port_tq``, which keeps one queue per channel and
tenant, so a tenant that admission does not serve holds back only its own
lines to that channel. Its ports are listed below. ``CFG`` gives the channel
count and the entry count, and ``req_t`` must have the fields ``write``,
``slot`` and ``tenant``.

======================= ==== ============================== ==========================================
Port                    Dir  Type                           Meaning
======================= ==== ============================== ==========================================
``push_i``              in   logic                          Line enters its queue
``push_channel_i``      in   logic [CH_IW-1:0]              Channel of the line
``push_req_i``          in   ``req_t``                      Request, tenant in ``push_req_i.tenant``
``push_ready_o``        out  logic                          Always high (every line has an entry)
``adm_valid_o[c]``      out  logic [NUM_TENANTS-1:0]        Head of queue (c, t) is presented
``adm_req_o[c][t]``     out  ``req_t``                      Head of queue (c, t)
``adm_grant_i[c]``      in   logic [NUM_TENANTS-1:0]        One-hot or zero, pops that head at the edge
``wr_present_o``        out  logic                          A write head is presented this cycle
``wr_index_o``          out  logic [RSP_SLOT_W-1:0]         Its ``slot`` (write buffer line)
``wr_granted_o``        out  logic                          The presented write is granted
``empty_o``             out  logic                          Every queue is empty
======================= ==== ============================== ==========================================

Every queued line holds a response slot or a write buffer line, and that
resource names its entry: a read takes entry ``slot`` and a write entry
``CFG.rd_outstanding + slot``. The queues are linked lists over these
``CFG.rd_outstanding + CFG.wr_outstanding`` entries, so a push never waits and
needs no free list. A read slot and a write line must be unique among the
lines queued at one time, and each must be below its count. Each channel
keeps the requests in one ``stk_ram_1r1w`` indexed by entry, and the links
are flops shared by all queues. Each queue shows up to three heads from flops
(the one presented, one arriving from the RAM and one read in flight), and the
RAM of a channel refills one queue per cycle in round-robin order. A queue
that is popped every cycle is popped without a gap while the other queues of
its channel hold three heads or are empty. A push into a queue whose RAM part
is empty goes straight to its heads, so a line can be granted in the cycle
after its push.

Lines of one port to one channel and one tenant keep their push order. Lines
of different tenants to one channel have no order between them.

At most one write head is shown per cycle, because the write buffer has one
read port. The write chosen rotates every cycle among the queues whose head
is a write, granted or not, so every write head is shown at least once in 32
cycles (four channels of eight tenants) and an assertion checks this bound. A
write whose tenant admission never takes therefore holds back no other write
of the port. A write head that is not chosen holds its
``adm_valid_o`` bit low, so a bit can fall without a grant. The write buffer
is read at the chosen line every cycle and the line appears on ``wdata_o`` in
the next cycle. The line is freed at its grant. Admission serves a shown write
head ahead of tenants that show only reads, and carries the deficit of a tenant
whose head is hidden when a round ends (Admission Arbiter datasheet, section
3), so the hidden cycles do not lower the tenant's share.

6.3 Tenant caps
---------------

A tenant may hold at most ``rd_slot_cap[t]`` response slots and
``wr_line_cap[t]`` write buffer lines of the port (PORT_CAP, committed by
COMMIT.QOS). The number of line requests of each accepted burst is computed at
AR or AW. A burst starts splitting only when its tenant's held slots (lines),
together with the line taken in that cycle, plus the burst's line requests do
not exceed the cap, or when the tenant holds none. Once started, a burst takes slots or lines without further
check. So a tenant holds at most its cap, or the line requests of one burst
when that burst alone is larger than the cap. Slots and lines released in a
cycle are counted from the next cycle. A cap of 128 slots or 64 lines (the
reset values) is no cap, and a burst then starts as soon as the splitter
takes it.

Whole bursts are held back, and not single lines, because a transaction that
stopped part way at its cap could become the active read and then wait for a
slot held by an older transaction of its tenant queued behind it. The price is
throughput: below the reset value a 4 KiB read (64 lines) starts only when its
tenant holds at most the cap minus 64 slots.

6.4 Split order
---------------

Accepted reads wait in ``stk_port_txq``, which keeps one list per tenant in
acceptance order. The bursts sit in a RAM at their tracker index, and the
oldest burst of each tenant is kept in flops. A tracker is pushed again only
after its burst has been taken, because it stays in use until the read
finishes, so a queued entry and its link are never overwritten. The links and
the RAM have no reset. Whenever the read splitter is free it takes the oldest
burst of one tenant, chosen round robin among the tenants whose oldest burst
has room under section 6.3. A tenant at its cap, or one whose lines admission
does not take, therefore holds back only its own later reads. The splitter
still cuts one burst at a time, so the lines of a burst take consecutive
places in the line lists of section 7.

An AR is accepted only while its ID has no outstanding read of a different
tenant, and an AW only while its ID has no outstanding write of a different
tenant. A read is outstanding while its tracker is in use, and a write until
its B is queued. Each ID therefore carries one tenant at a time, its
transactions split in acceptance order, and its lines to one channel share a
tenant queue and keep their order. The ID is compared with the youngest
transaction of each ID, which ``stk_port_id_order`` already finds for the
ID lists, and with the tenant kept per tracker.

Writes are split in AW order. AXI4 sends W beats in AW order, and a beat is
accepted only for a line already cut, so a write burst that waits for its
tenant's cap stalls W, and every later write of the port with it, until its
tenant's lines are admitted. Cutting a later burst first would not help,
because its beats arrive only after those of the waiting burst, and its lines
would take write buffer lines that the waiting burst needs. The write cap
bounds the buffer lines of a tenant, but a tenant whose writes are never
admitted stops the port's writes once its next write burst is the oldest
without lines. The lines it already holds never block other tenants' lines,
because they wait in queues of their own and the presented write rotates.
A read that waits never holds back a write, or the reverse.

6.5 Freedom from deadlock
-------------------------

The argument below shows that every read finishes, provided admission takes
every queued line in finite time and the master accepts R. Two facts hold by
construction. First, at most one transaction is part way through its split,
and every older transaction of its ID is fully split, because those have the
same tenant and one tenant splits in acceptance order. Second, a transaction
starts on R only when every line it has split is admitted, and only when it is
fully split or holds all 128 slots (section 7).

1. A fully split transaction finishes. Its lines hold slots and queue
   entries, are admitted and land, so its count of lines not yet admitted
   reaches zero. The older transactions of its ID are fully split and finish
   first, by induction on ID order, so it becomes the head of its ID, is
   picked, and while active waits only for its admitted lines.
2. A transaction that starts holding all 128 slots finishes. While it is
   active no other transaction holds or takes a slot. It frees one slot per
   line sent, except its last line split, whose slot waits for the next link,
   and each freed slot goes to its next line. Those lines pass admission
   and land, and a line that is not its last split always has its successor
   linked, so its slot can be freed.
3. The burst in the splitter gets all its slots, or all 128 of them. Every
   slot that is not its own belongs to a fully split transaction, which
   finishes by step 1. The burst is then fully split and finishes by step 1,
   or it holds every slot and finishes by step 2.
4. The oldest waiting read of a tenant starts. Its tenant starts no other
   read meanwhile, so the tenant's held slots only fall, and they belong to
   transactions that finish by steps 1 to 3. Once the burst has room it keeps
   it, and the round robin over eight tenants takes it after at most seven
   other bursts, each split in finite time by step 3.

The second fact also closes a case that an earlier rule, which started a
transaction when its first line landed, allowed. With 127 single-line reads
whose lines admission does not take, a two-line read takes the last slot for
its first line. That line lands, and the read, once picked, would send it and
then wait for a slot that only the held reads can free, while they wait behind
it for R. The two-line read is not picked until it is fully split and
admitted. The ``Partial split`` phase of section 11 builds this case.

7 Read release
==============

A read transaction may start when it is fully split, all its lines have
been admitted or refused, its first line has landed and no older
transaction of its ID remains, other than the transaction that is active or
queued to start next. The transactions that may start are taken round robin
over the trackers, and the one taken is queued to start next. The queued
transaction keeps only its tracker index, and its ID, beat count and first
line are read from the tracker when it becomes active. The successor of the
active and queued transactions is found by comparing each tracker's
predecessor index with theirs. One transaction is active at a time and sends one beat per cycle while its lines are in the
response buffer. When the next line of the active transaction has not landed,
R waits for it, because beats of one transaction are never interleaved with
another's. That line is already in its channel queue, so R waits on the
channel and not on the admission of any tenant. A slot is freed when the
last beat of its line is issued and its successor in the transaction is
known. A tracker is freed when its last beat enters the R output queue.

A transaction of more line requests than response slots cannot be split
whole. Only an INCR burst that crosses 4 KiB or a FIXED burst longer than 16
beats can have more than 128, and AXI4 allows neither. Such a transaction may
start once it holds all 128 slots and all of those lines are admitted.
Its later lines take the slots it frees and pass admission while it is
active, so R of the port then waits on its tenant's admission.

Read trackers and response slots are allocated by lowest free index. Slots are
taken at split in the order of section 6.4, and the splitter waits while none
is free.

7.1 Admission counts
--------------------

``stk_port_admit`` keeps, for each read tracker, the count of its lines that
have been split and not yet admitted or refused. Its state is listed below.

============================== ========== ==============================================
State                          Bits       Meaning
============================== ========== ==============================================
Count, one per tracker         128 x 8    Lines split and not yet admitted or refused
Event valid, one per channel   5 x 1      A read head of the channel was granted, or a
and one for refusals                      read line was found outside the window
Event slot                     5 x 7      Slot of that line
============================== ========== ==============================================

A count rises in the cycle of the split. ``stk_port_axi`` finds the granted
read head of each channel from the one-hot grant and ``adm_req_o``, and the
grant and its slot are registered, because the grant comes late from the
admission arbiter. A line found outside the window is registered from the map
output in the same way. In the next cycle each event's tracker is read from
the slot owner of the line lists, a 128-to-1 select, and each tracker
subtracts the number of events that name it. A grant at the end of cycle N
therefore lowers the count at the end of cycle N + 1, and the transaction can
be picked in cycle N + 2. Every event names a slot whose line was split in an
earlier cycle, so the owner it reads has been written, and the slot owners
have no reset. A slot keeps its owner for at least two cycles after its event,
because its line must land, be sent and its slot be split again. The count is
eight bits, since each line it counts holds a slot.

The assertions of the release engine check that a transaction is not picked
or loaded to start with a count above zero, that a split transaction is
picked before it is fully split only while it holds every slot, that a
tracker is allocated only with a count of zero, that only trackers in use
have counts, and that a tracker's count stays within the lines it has split
and those within its beats. ``stk_port_admit`` checks that no count falls
below zero and that the counts together stay within the 128 slots.

7.2 Latency samples
-------------------

``lat_sample_o`` carries one sample per read transaction, DECERR lines
included. It is valid for one cycle, in the cycle after the R handshake of the
transaction's last beat. ``cycles`` is the number of cycles from the cycle of
the AR handshake to the cycle of the last R handshake, saturated at 65,535,
and ``tenant`` is the transaction's tenant. At most one sample is given per
cycle.

The count is taken from a free-running 17-bit time. Each read tracker keeps its
AR time and the number of times, up to three, that the time has passed a
multiple of 2^15 since. The count moves with the last beat into a four-entry
queue beside the R output queue and keeps counting until the handshake. Three
passes mean more than 2^16 cycles, and fewer than three mean less than 2^17,
where the time difference is exact.

8 Write responses
=================

A write tracker counts the lines that are split and not yet admitted or
refused. B is queued once the burst is fully split, the count is zero and the
tracker is the oldest of its ID. BRESP is DECERR when any line was outside the
window and OKAY otherwise. B responses of different IDs can pass each other.

8.1 Writes beside a throttled tenant
------------------------------------

The write path shares three resources among the tenants of a port, and they
give different isolation.

B responses do not tie tenants together. A write's B waits only for the
admission of its own lines and for the older writes of its ID, which carry
the same tenant. Ready B responses are taken round robin over the trackers
into a two-entry queue, so a B waits behind at most one B of every other
ready tracker and not for another tenant's admission.

The write buffer is shared. A line holds its buffer line from the split until
it is admitted or refused. With PORT_CAP.WR_LINES at its reset value a tenant
whose writes wait for admission can hold all 64 lines, and no other write of
the port can be split until they are admitted.

The split order ties tenants together. Writes are split in AW order, because
AXI4 sends W beats in AW order and a beat is accepted only for a line already
cut. A tenant at its write-line cap keeps its next write at the head of the
AW order until its own lines are admitted, and every later write of the port
waits, whatever its tenant. A throttled tenant that offers writes faster than
its tokens therefore sets the write rate of the port, and the others' writes
see its token rate. This is the write counterpart of the read case of
interface specification section 4.4, and it is left open. The
``Write isolation`` phase of section 11 builds it. Tenant 0 keeps four
4-line writes outstanding under a cap of 8 lines and is granted one line
every 256 cycles, and tenant 3's single-line writes rise from a 99th
percentile of 9 cycles, AW handshake to B handshake, to 2,044 cycles.

Splitting a later write first would not help, because its W beats arrive
only after those of the waiting write. Taking the throttled tenant's beats
into the buffer beyond its cap would only move the stall to the full buffer.
On a shared port the wait is bounded only when the master keeps the writes
that a tenant has outstanding within its write-line cap.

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

``stk_amap`` has a fixed latency of two cycles (``AMAP_LATENCY`` in
``stk_amap_pkg``). The first cycle compares the window and selects the column,
channel, bank group, bank and row offset bits. The second adds ``ROW_BASE``.
Everything that depends only on the map registers is computed into registers:
per tenant the window mask, the confinement and the source bit of each
row-offset bit. A register write therefore takes effect for lookups from the
second cycle after it, which the MAP access rule allows because such writes are
made only while idle.

Each lookup carries a side payload of the type parameter ``side_t`` (packed)
through the same two stages, each stage loaded only with a valid lookup, so
``side_o`` belongs to the lookup that ``valid_o`` marks. Both front ends pass
their request fields this way and keep no delay line of their own. They reach
``stk_amap`` through ``stk_port_map``, which builds the channel request of
section 6.1 and the channel index from ``phys_o`` and ``side_o`` without a
register, so its ``side_t`` must have the fields ``write``, ``partial``,
``tenant`` and ``index``. The AXI port sends the kind, partial flag, tenant,
slot or write-buffer line and tracker, and the native port the kind, partial
flag, refusal, tenant, slot or line and tag. While ``valid_o`` is low,
``side_o`` holds the last lookup's payload. The payload registers are not
reset, so ``side_o`` is undefined until the first lookup.

The ports of ``stk_amap`` are listed below. ``CFG`` is ``stk_pkg::stk_cfg_t``
and ``side_t`` is logic unless the instance sets it.

======================= ==== ============================== ==========================================
Port                    Dir  Type                           Meaning
======================= ==== ============================== ==========================================
``clk_i``               in   logic                          Controller clock
``rst_ni``              in   logic                          Asynchronous reset, active low
``valid_i``             in   logic                          Lookup this cycle
``line_i``              in   ``stk_line_addr_t``            Line address
``tenant_i``            in   ``stk_tenant_t``               Tenant whose window and map apply
``side_i``              in   ``side_t``                     Payload returned with the lookup
``map_cfg_i``           in   ``stk_map_cfg_t``              Map selects and XOR enable
``tenant_cfg_i[t]``     in   ``stk_tenant_cfg_t``           Window, confinement and row base
``valid_o``             out  logic                          Result, two cycles after ``valid_i``
``phys_o``              out  ``stk_phys_addr_t``            Channel, bank group, bank, row, column
``in_window_o``         out  logic                          Line inside its tenant's enabled window
``side_o``              out  ``side_t``                     ``side_i`` of the same lookup
======================= ==== ============================== ==========================================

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
and BRESP, and each admitted write line with its strobes. The channel model
grants one tenant per channel and cycle from a random starting tenant, and can
hold a tenant so that none of its heads is granted. Every latency sample is
compared with the testbench's own count from AR handshake to RLAST handshake,
and a sample must follow every read in the next cycle.

The phases added for the tenant queues and caps are listed below by the names
that the testbench gives them in its messages.

=========================== =====================================================
Phase                       Check
=========================== =====================================================
tenant hold                 Tenant 0 is never granted and holds 32 single-line
                            reads to channel 1. 100 reads of tenant 3 to
                            channel 1 must complete, and none of tenant 0's.
caps, reads                 ``rd_slot_cap[0]`` is 4, R stalls 85 % of cycles.
                            Lines admitted and not yet returned on R stay at or
                            below the cap plus 5 (the R output queue and the
                            beat in flight) and reach the cap.
caps, writes                ``wr_line_cap[0]`` is 3, grants 4 % of cycles.
                            Lines with complete data that wait for admission
                            never exceed the cap.
caps, random                Random bursts of every shape with caps of 16 and
                            8 (tenant 0) and 2 and 1 (tenant 1), so bursts
                            larger than the cap occur.
cap, reads                  Tenant 0 is never granted and holds its cap of four
                            slots, and its next read waits for room. 60 reads
                            of tenant 3 accepted after it must complete, and
                            none of tenant 0's.
cap, writes                 Tenant 0 is never granted and holds its cap of two
                            lines. 40 writes of tenant 3 ahead of tenant 0's
                            next write in W order must complete, and the 10
                            after it must wait until tenant 0 is granted.
cap exact                   Tenant 0 is never granted, with a read cap of 8
                            slots and a write cap of 6 lines, and R and B never
                            stall. For 10 read and 8 write shapes (INCR, FIXED
                            and WRAP, several sizes, lengths and offsets) a
                            burst on channel 0 leaves room under the cap for
                            exactly the line requests of a probe burst on
                            channel 1, or for one fewer. The probe's head must
                            reach channel 1 within 300 cycles in the first case
                            and must not reach it in the second.
id tenant                   With tenant 0 held, an AR of tenant 3 on an ID
                            with a read of tenant 0 outstanding is not taken
                            in 300 cycles. Eight pairs of writes of tenants 0
                            and 3 on one ID to one line, with both tenants on
                            one window, must be admitted in AW order and the
                            second AW taken only after the first B.
write rotation              Tenant 0 is never granted and has 8 write lines
                            on four channels. 100 writes of tenant 3 to the
                            same channels must complete.
partial split               127 reads of a held tenant hold all slots but one.
                            A two-line read of tenant 3 must not send a beat
                            while held, and every read completes once the
                            tenant is released.
latency long                Single reads held on R for 20,000, 65,400, 70,000
                            and 140,000 cycles. The last two saturate.
=========================== =====================================================

The scoreboard attributes each read grant to a transaction. A tenant's reads
are split in acceptance order and its lines to one channel keep their order,
so a granted line belongs to the oldest read of that tenant still waiting for
that line. At the first beat of each read the scoreboard checks that each of
its line requests has been granted or lies outside the window. For a read of
more than 128 line requests it checks those among its first 128. The phases
for the read start rule are listed below, named as in the testbench.

=========================== =====================================================
Phase                       Check
=========================== =====================================================
admit order                 A 64-line read over four channels whose channels
                            start granting one at a time, in the order 3, 1,
                            2, 0, 150 cycles apart, and an 8-line read over two
                            channels granted last channel first. No beat may
                            be sent before the last channel grants.
admit held                  Tenant 0 reads two lines on channels 0 and 1, and
                            channel 1 never grants tenant 0. Its first line is
                            admitted and lands. 40 single-line reads of tenant
                            3 on all channels and other IDs must complete
                            within 5,000 cycles and the held read must send no
                            beat. Run with R never stalled and stalled 60 % of
                            cycles.
admit decerr                With no channel granting, a read of two lines below
                            tenant 1's window and two inside it sends no beat,
                            while a read wholly outside the window and one of
                            the disabled tenant 2 complete within 1,000
                            cycles.
admit shapes                At 3 % grants, a WRAP of 8 beats of 32 bytes from
                            the second half of its second line (5 line
                            requests, the start line twice) and a 16-line INCR
                            over a 4 KiB boundary. At 30 % grants, a 256-line
                            INCR, which starts only once it holds every slot.
admit backpressure          200 random reads and 60 writes with R stalled 70 %
                            of cycles and 15 % grants.
isolation                   Tenant 3 sends 3,000 single-line reads, one AR in
                            about ten cycles. Tenant 0 keeps two 64-line INCR
                            reads waiting, with a token bucket of one line per
                            256 cycles (depth 2) and a slot cap of 64. Tenant
                            3's 99th percentile latency must be at most 1.2
                            times its value with tenant 0 idle.
write isolation             The same for 1,500 single-line writes of tenant 3,
                            AW handshake to B handshake, beside four 4-line
                            writes of tenant 0 under a write-line cap of 8.
                            This is a known failure (section 8.1).
=========================== =====================================================

The map testbench
compares the map with a bit-level reference and checks that confined windows
are one to one and that tenants allowed by the conflict rule do not share lines.

The measured figures are listed below. The isolation figures are 99th
percentiles of tenant 3's latency in the phases of the table above, alone and
beside the throttled tenant 0. The write figure is a known failure.

=========================================== ================== ======================
Figure                                      Value              Make target
=========================================== ================== ======================
R beats per cycle, 4 KiB bursts             1.000              ``test-port``
R beats per cycle, single lines of one ID   1.000              ``test-port``
Idle read, AR handshake to ``adm_valid_o``  5 cycles           ``test-port``
Read isolation, alone and beside            289 and 280 cycles ``test-port``
Write isolation, alone and beside           9 and 2,044 cycles ``test-port``
Reads whose start rule was checked          8,998              ``test-port``
Lookups compared with the reference         83,320             ``test-amap``
=========================================== ================== ======================

``test-amap-rule-rows`` builds two tenants that section 3.4 allows, with
channel selects above WIN_LOG2, and checks that they share no line.

12 Synthesis
============

Both ports are synthesized alone for ASAP7 with the shared synthesis set-up at
a clock period of 2,777 ps (360 MHz), with their hierarchy kept. Input and
output ports each keep 30 % of the period for the neighbouring units, and slack
is taken at the slow (WC) corner before placement. Every ``stk_ram_1r1w``
above 4,096 bits is built from register-file macros by ``stk_ram_tiles``, and
the macros' timing views are part of the run. A macro counts as one cell with
its full area. The results are listed below.

================================ ================================ ================================
Quantity                         ``stk_port_axi``                 ``stk_port_nat``
================================ ================================ ================================
Cells                            232,328                          111,080
Area                             37,865.6 um2                     21,534.9 um2
Register-file macros             30                               26
Worst setup slack, WC            +126.0 ps                        +581.3 ps
Worst path                       ``qos_cfg_i`` to the read        Tenant queue stage to the write
                                 splitter                         credit counts
Worst register-to-register slack +317.9 ps                        +581.3 ps
Worst hold slack, BC             +15.1 ps                         -1.9 ps
================================ ================================ ================================

The AXI column is measured by ``make synth SYN_TOP=stk_port_axi
SYN_F=rtl/port/stk_port_axi.f SYNTH_HIERARCHICAL=1`` and the native column by
``make synth SYN_TOP=stk_port_nat SYN_F=rtl/port/stk_port_nat.f
SYNTH_HIERARCHICAL=1``. The worst AXI path starts at a QoS register input,
which the constraints give 30 % of the period although it comes from the
committed register set of ``stk_regs``. Hold slack is reported with an ideal
clock and is not enforced before placement, so the native port's -1.9 ps is
left to clock tree synthesis and hold repair after placement. Both columns
were measured at revision ec2407a. The ports are laid out at reduced
configurations or unit by unit (README, Layout).

12.1 Cells by submodule
-----------------------

The cells and area of the AXI port by submodule, from the hierarchical report
of the run above, are listed below. Each row includes the modules below it,
and the read release (113,628 cells) is split into its own logic and its
submodules.

=================================================== ======= ============ ======
Submodule                                           Cells   Area (um2)   Macros
=================================================== ======= ============ ======
Release, own logic (``stk_port_release``)           59,641  7,760.5      0
Release, admission counts (``stk_port_admit``)      20,288  2,334.8      0
Release, read tracker and its ID order              20,129  2,959.2      0
Release, R output queue (``stk_fifo``)              10,865  1,523.5      0
Release, pick (``stk_rr_arb``)                      2,705   282.1        0
``stk_port_tq``                                     45,087  8,133.4      8
``stk_port_txq`` (AR lists)                         24,012  3,207.7      2
``stk_port_bresp`` with the write tracker           16,253  2,286.5      0
``stk_amap``                                        13,458  1,705.1      0
``stk_port_wmerge``                                 6,312   878.4        0
``stk_port_rbuf``                                   2,539   2,812.5      9
Both ``stk_port_split``                             1,474   184.4        0
``stk_port_axi`` glue, AW queue and write buffer    9,565   3,797.7      11
Whole port                                          232,328 37,865.6     30
=================================================== ======= ============ ======

Nearly half of the cells are the read release. Its own logic holds
per-tracker state that is used in every cycle: the turn count of each latency
tag, the first-line and admission flags that make a tracker eligible, and the
successor compares against the active and queued trackers. It also holds the
128-way reads that load the queued tracker's fields and follow the line list.
The admission counts compare the owners of up to five granted or refused lines
with all 128 trackers in every cycle, and the read tracker compares every
entry's ID at acceptance. Most of the R output queue is its four 523-bit
beats. In the tenant queues, the 32 three-entry head stages and their outputs
to admission are the largest part. The 30 macros hold most of the storage bits
and take 7,751.1 um2, a fifth of the area.

Until this revision every one of the 32 tenant queue lists read its own link
from ``next_q``, although only the list fetched by its channel uses it. The
link is now read once per channel. The port had 311,496 cells and
45,069.2 um2 before the change, with the same worst paths at +171.6 ps and
+373.2 ps, by the same make target, and ``stk_port_tq`` fell from 124,398 to
45,087 cells. ``test-port`` and ``test-port-nat`` give the same counts and
cycle figures as before, and ``test-top`` and ``test-top-nat`` pass with the
same latency, utilization and share figures.

The native port's cells and area by submodule, from its own run, are listed
below.

=================================================== ======= ============ ======
Submodule                                           Cells   Area (um2)   Macros
=================================================== ======= ============ ======
``stk_port_tq``                                     45,632  8,117.2      8
Read description RAM (``stk_ram_1r1w``, flops)      18,973  2,607.2      0
Refused queue RAM (``stk_ram_1r1w``, flops)         9,641   1,314.8      0
Arrived and written queues                          8,437   1,169.3      0
``stk_port_rbuf``                                   2,616   2,817.7      9
``stk_port_nat_rsp``, own logic                     3,048   390.9        0
``stk_amap``                                        13,654  1,724.3      0
``stk_port_wbuf``                                   4,539   2,675.8      9
Both ``stk_port_nat_credit``                        2,203   285.5        0
``stk_port_nat`` and ``stk_port_nat_front`` glue    2,093   368.6        0
Whole port                                          110,836 21,471.3     26
=================================================== ======= ============ ======

The tenant queues are the largest part, as in the AXI port. The read
description RAM (3,456 bits) and the refused queue (1,728 bits) are below the
4,096 bits at which ``stk_ram_1r1w`` uses macros, so they are built from flops
with a 128-way and a 192-way read mux and take 28,614 cells and 3,922.0 um2.
One 128x64 macro has an area of 275.2 um2.

13 Native port
==============

13.1 Design
-----------

Each native port of ``stk_nat`` is one ``stk_port_nat``. It shares the address
map, write buffer, response buffer and tenant queues with the AXI port and adds
request credits, tagged responses and the native request stage. A request is
registered at acceptance, mapped by ``stk_amap`` and pushed into ``stk_port_tq``.
Write data goes into the write buffer in the cycle after acceptance. Responses
are released from three queues against the fabric's response credits.

.. code-block:: text

    nat_req_i ──> accept (slot or line, credit) ──> stk_amap ──> stk_port_tq ──> adm_*[c][t]
                      │                                 │
                      └──> write buffer                 └──> outside window or closed: refused
    rsp_i ──> response buffer ──> arrived queue ──┐
    write granted ───────────────> written queue ─┼──> one per cycle, rsp_credit ──> nat_rsp_o
    refused ─────────────────────> refused queue ─┘                            └──> lat_sample_o

The modules are listed below.

=========================== ==================================================
Module                      Contents
=========================== ==================================================
``stk_port_nat``            Front end and tenant queues
``stk_port_nat_front``      Acceptance, map (``stk_port_map``), write buffer, glue
``stk_port_nat_credit``     Request credits and per-tenant caps, one per kind
``stk_port_nat_rsp``        Response buffer, response queues, release, samples
=========================== ==================================================

13.2 Ports
----------

The ports of ``stk_port_nat`` are listed below. Those not listed are as in
section 2.

======================= ==== ============================== ==========================================
Port                    Dir  Type                           Meaning
======================= ==== ============================== ==========================================
``nat_req_i``           in   ``nat_req_t``                  Request, write data and response credit
``nat_rsp_o``           out  ``nat_rsp_t``                  Request credits and response
``qos_cfg_i``           in   ``stk_qos_cfg_t``              Committed QoS set (port caps used)
``adm_valid_o[c]``      out  logic [7:0]                    Head of each tenant's queue is valid
``adm_req_o[c][t]``     out  ``req_t``                      Head request
``adm_grant_i[c]``      in   logic [7:0]                    One-hot, head admitted at this edge
``lat_sample_o``        out  ``stk_lat_sample_t``           Read latency sample
======================= ==== ============================== ==========================================

13.3 Pipeline
-------------

An idle request passes the stages below.

===== ============================================================================
Cycle Stage
===== ============================================================================
0     Request sampled, credit used, slot or write-buffer line taken
1     Request register, write line written, map stage 1, read description written
2     Map stage 2
3     Push into the tenant queue through its bypass, or refused
4     Head presented on ``adm_valid_o``
===== ============================================================================

A line returned in cycle A is written into the response buffer and its slot
into the arrived queue. With a response credit at hand it is picked in cycle
A + 1, the buffer and the read description are read, and the response is on
``nat_rsp_o`` in cycle A + 2. Its latency sample follows in cycle A + 3.

13.4 Credits and caps
---------------------

``stk_port_nat_credit`` keeps, for one kind, the credits outstanding (granted
and not returned), the credits unused at the fabric, and per tenant the buffers
held. The grant decision is made from registered counts and registered into the
pulse. A read holds its count from acceptance to delivery. A write holds its
count from acceptance to admission or refusal, and its credit until delivery,
so the write buffer is freed before the credit returns. A request that arrives
without an unused credit is dropped, so the counts stay consistent, and an
assertion reports it.

13.5 Responses
--------------

The arrived queue (128 slots), the written queue (64 tags) and the refused
queue (192 entries, tag for a write and slot for a read) are RAM FIFOs, each
deep enough for every request that can wait in it. A round-robin pick takes one
non-empty queue per cycle while the response-credit count is not zero. A read's
tag, tenant and acceptance stamp sit in a 128-entry description RAM read in
parallel with the response buffer. The slot is freed when it is picked. The
description RAM (3,456 bits) and the queues (1,728 bits at most) are below
4,096 bits, so ``stk_ram_1r1w`` builds them from flops.

The stamp is 16 bits. Each slot also counts, up to three, the turns of the
stamp's top bit since acceptance. With one turn or none the difference of the
stamps is exact. With two it is exact when its top bit is set and the wait is
above the stamp range otherwise. With three the wait is above the range. A wait
above the range is reported as 65,535.

13.6 Verification
-----------------

``test-port-nat`` runs ``stk_port_nat`` with ``stk_port_tq`` against a fabric
model, an admission model that grants random heads per channel, and a channel
model that returns each read after a random delay of 2 to 42 cycles, one line
per cycle, in random order. The channel model keeps its own memory, applies each
admitted write from ``wdata_o`` with its strobes and answers lines of a fixed
address set as SLVERR. The fabric model predicts every response from what it
sent: read data from its own memory updated in send order, status from the
window, the closed state and the poison set, the admitted request per channel
and tenant in send order, the write line at admission, and each latency sample.
It checks that no response comes without a response credit, no write response
comes before admission, the credits held never exceed 128 and 64, the caps are
never exceeded, and all credits come back after each drain.

The test passes through these phases: closed port, opening, one tenant from
PORT_CFG with random grant rates and response-credit starvation, the port
closed for 60 cycles with credits at the fabric, eight tenants from the request
field, reset in mid traffic, caps of 4 + 3t slots and 2 + t lines with tenants
from the field and then from PORT_CFG, waits of 40,000 and 70,000 cycles for the
stamp range, and a final random run. The counts of the run with seed 1 are
listed below.

================================================= ==========
Count                                             Value
================================================= ==========
Reads answered                                    14,637
Writes answered                                   11,276
``NAT_DECERR`` responses                          950
``NAT_POISON`` responses                          171
Read responses out of request order               6,649
Reads outstanding at the peak                     128
Requests sent while the port was closed           51
Sends that reached a tenant's cap                 748
================================================= ==========

The test does not cover a cap lowered while the fabric holds credits, or the
port inside ``stk_nat``.
