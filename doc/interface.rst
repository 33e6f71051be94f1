.. ============================================================================
.. interface.rst
.. Stikine-HBMC interface specification
.. ============================================================================

####################################
Stikine-HBMC Interface Specification
####################################

1 Design
========

Stikine-HBMC is a memory controller for one HBM-class stack of four pseudo-channels.
Two tops are shipped over one core (``stk_core``). ``stk_axi`` has four AXI4 slave
ports of 512 bits. ``stk_nat`` has eight native ports with credit flow control and
tagged, out-of-order responses. Every port keeps 128 reads and 64 writes
outstanding. Every 64-byte line is stored with eight Reed-Solomon check bytes and
read through a fixed-latency errors-and-erasures decoder.

The request path is port, address map, per-channel admission arbiter, channel
queue, command pickers and PHY. The read path is PHY, decoder, channel response
buffer, response crossbar and the port response buffer.

.. code-block:: text

    AXI or native ports (4 or 8)
      stk_port + stk_amap ──┐
      stk_port + stk_amap ──┼── stk_qos admission, one arbiter per channel ──┐
      ...                   ┘                                               │
                   ┌──────────────── stk_chan, one per pseudo-channel ──────┴───────┐
                   │ stk_sched 64-entry queue ── row and column pickers ── PHY cmd   │
                   │ stk_bank timing checker          stk_ref refresh              │
                   │ stk_rmw write buffer ── merge ── stk_ecc encoder ── PHY wdata  │
                   │ PHY rdata ── stk_ecc decoder ── channel response buffer ──┐    │
                   └───────────────────────────────────────────────────────────┼────┘
      port response buffers  <──────────── response crossbar ──────────────────┘
      stk_init, stk_regs (APB)

1.1 Clock and reset
-------------------

The block has one clock, ``clk_i``, with a target of 360 MHz, and the APB port
uses it. The DRAM command clock runs at four times ``clk_i``, so each controller
cycle holds four command slots (DRAM clocks). There is one asynchronous,
active-low reset ``rst_ni``. Its release is synchronized inside the block
(``stk_rst_sync``, two stages), so the block leaves reset two cycles after
``rst_ni`` rises. There is no other clock domain.

1.2 Configuration
-----------------

Every size is a field of ``stk_pkg::stk_cfg_t``. The values of the two shipped
builds are listed below. Struct fields are sized for the largest build.

============================ ========== ========== ================================
Field                        stk_axi    stk_nat    Meaning
============================ ========== ========== ================================
``num_ports``                4          8          Host ports
``num_channels``             4          4          Pseudo-channels
``num_bank_groups``          4          4          Bank groups per channel
``banks_per_group``          4          4          Banks per bank group
``row_bits``                 15         15         Row address bits
``col_bits``                 4          4          Lines per row, as log2
``queue_depth``              64         64         Channel queue entries
``rd_outstanding``           128        128        Reads outstanding per port
``wr_outstanding``           64         64         Writes outstanding per port
``num_tenants``              8          8          Tenants
``id_width``                 8          8          AXI ID bits
``user_width``               8          8          AXI user bits
``addr_width``               40         40         Byte address bits
``nat_tag_width``            8          8          Native tag bits
``chan_rsp_depth``           32         32         Channel response buffer lines
``rmw_depth``                16         16         RMW old-data buffer lines
``init_table_depth``         32         32         Mode-register table entries
============================ ========== ========== ================================

A line is 64 data bytes. A row holds 16 lines (1 KiB). One channel holds
16 banks of 2^15 rows, so the stack holds 2 GiB of data.

2 Ports
=======

2.1 Common ports
----------------

The ports shared by both tops are listed below. Structs are defined in
``stk_pkg`` and are type parameters of the tops.

======================= ====== ======================== ================================
Port                    Dir    Type                     Meaning
======================= ====== ======================== ================================
``clk_i``               in     logic                    Controller clock
``rst_ni``              in     logic                    Asynchronous reset, active low
``apb_req_i``           in     ``stk_apb_req_t``        APB4 request (PSEL, PENABLE, ...)
``apb_rsp_o``           out    ``stk_apb_rsp_t``        APB4 response (PREADY, PRDATA, PSLVERR)
``irq_o``               out    logic                    Level interrupt
``phy_cmd_o[c]``        out    ``stk_phy_cmd_t``        Row and column command lanes
``phy_wdata_o[c]``      out    ``stk_phy_wdata_t``      Write codeword
``phy_rdata_i[c]``      in     ``stk_phy_rdata_t``      Read codeword with read-valid
``phy_init_req_o``      out    logic                    Training request
``phy_init_done_i``     in     logic                    Training passed
``phy_init_error_i``    in     logic                    Training failed
======================= ====== ======================== ================================

The APB slave has no wait states once out of reset. A transfer has a setup
phase (PSEL high, PENABLE low) and an access phase in the next cycle, and
PADDR, PWRITE and PWDATA must be held from the setup phase to the end of the
access phase. The timing of the response and of a write is listed below.

================ ================================================================
Item             Timing
================ ================================================================
PREADY           Low while the block is in reset, high in every access phase
                 after it
PRDATA           Driven from a register in the access phase. It carries the
                 value the register holds in the setup phase, 0 for an
                 unmapped address
PSLVERR          High only in the access phase, for an unmapped address or a
                 refused write (section 12.1)
Write            Takes effect at the end of the access phase, so a read in the
                 next transfer returns the written value
Write legality   Judged on the state of the block in the access phase
================ ================================================================

Reads have no side effects. A register that changes between the two phases
(status, counters, error log, W1C bits) is read as it stood in the setup phase,
and a change that takes effect at the end of the setup phase or later is
returned by the next read. An access whose setup phase falls in reset is held
with PREADY low (section 11) and returns the reset value. PSTRB is ignored and
a write always writes the whole register.

2.2 stk_axi host ports
----------------------

Each of the four AXI4 slave ports is one ``stk_axi_req_t`` input and one
``stk_axi_rsp_t`` output (``axi_req_i[p]``, ``axi_rsp_o[p]``), holding the five
AXI channels with their valid and ready signals. Data is 512 bits, ID 8 bits,
user 8 bits, address 40 bits. AxLOCK, AxCACHE, AxPROT, AxQOS and AxREGION are
accepted and ignored, so an exclusive access is performed as a normal access and
answered OKAY.

2.3 stk_nat host ports
----------------------

Each of the eight native ports is one ``stk_nat_req_t`` input and one
``stk_nat_rsp_t`` output (``nat_req_i[p]``, ``nat_rsp_o[p]``). A request is one
line and is sent in one cycle, with its write data and byte strobes. There is
no ready signal. Flow control is by credits in both directions (section 7).
Every field is sampled or driven at the rising edge of ``clk_i``.

The fields of ``stk_nat_req_t`` are listed below.

================ ====== ===========================================================
Field            Bits   Meaning
================ ====== ===========================================================
``valid``        1      A request is sent in this cycle
``write``        1      1 for a write, 0 for a read
``addr``         34     Line address (byte address divided by 64)
``tag``          8      Chosen by the fabric, returned in the response
``tenant``       3      Tenant, used when PORT_CFG.TENANT_SRC is 1
``data``         512    Write data, byte k in bits 8k+7 to 8k
``strb``         64     Write byte strobes, bit k for byte k
``rsp_credit``   1      One response credit granted to the port, any cycle
================ ====== ===========================================================

``data`` and ``strb`` are ignored for a read. ``rsp_credit`` is independent of
``valid`` and may be high in any cycle.

The fields of ``stk_nat_rsp_t`` are listed below.

================ ====== ===========================================================
Field            Bits   Meaning
================ ====== ===========================================================
``rd_credit``    1      One read request credit granted to the fabric
``wr_credit``    1      One write request credit granted to the fabric
``valid``        1      A response is delivered in this cycle
``write``        1      1 for a write response, 0 for a read response
``tag``          8      Tag of the request answered
``status``       2      ``NAT_OK`` (0), ``NAT_POISON`` (1) or ``NAT_DECERR`` (2)
``data``         512    Read data. Zero for a write response and for ``NAT_DECERR``
================ ====== ===========================================================

``rd_credit`` and ``wr_credit`` are independent of ``valid`` and of each other.
A response is delivered in the cycle in which ``valid`` is high. The fabric
cannot refuse it, because it holds a response credit for it.

2.4 PHY interface
-----------------

Each channel ``c`` has two command lanes, one write-data port and one read-data
port. The row lane and the column lane can each carry one command per cycle.
``slot`` (0 to 3) places a command on a DRAM clock within the cycle. The opcodes
and the fields they use are listed below.

========== ========== ============================================================
Lane       Opcode     Fields used
========== ========== ============================================================
Row        ACT        bank_group, bank, addr (row in the low 15 bits), slot
Row        PRE        bank_group, bank, slot
Row        PREA       slot
Row        REFAB      slot
Row        REFPB      bank_group, bank, slot
Row        MRS        addr (mode register in [15:8], value in [7:0]), slot
Row        PDE PDX    slot
Row        SRE SRX    slot
Column     RD RDA     bank_group, bank, column, slot
Column     WR WRA     bank_group, bank, column, slot
========== ========== ============================================================

A column command moves one 576-bit codeword, which occupies the data bus for
exactly one controller cycle. Write data (``phy_wdata_o[c].valid`` high) is
driven exactly WL cycles after the cycle of its WR or WRA. Read data is expected
exactly RL cycles after the cycle of its RD or RDA, with
``phy_rdata_i[c].valid`` high. Both latencies are in controller cycles and do
not depend on the slot. The PHY absorbs the slot phase and the pin encoding of
rows and columns.

Every PHY-facing signal of a channel is registered once at the channel edge:
both command lanes and the write data on the way out, and the read data on the
way in. The latencies above hold at these ports. Inside the channel a read
line therefore reaches the read path RL + 2 cycles after its command is
issued, and the scheduler pops its read tag at that delay.

The controller never drives two column commands whose data would meet on the bus
in one cycle, because it issues at most one column command per cycle.

If read-valid is low in the cycle where a line is expected, that line is
returned poisoned (section 10) and the missing read-valid is recorded. A read-valid
in a cycle where no line is expected is dropped and recorded. Both events set
PHY_ERROR status (section 12).

2.5 Training handshake
----------------------

``phy_init_req_o`` rises when software starts init and stays high until
``phy_init_done_i`` or ``phy_init_error_i`` is seen high for one cycle, or until
the training time-out (INIT_TRAIN_TIMEOUT) expires. Done leads to the
mode-register sequence, and error or time-out leads to INIT_FAIL.

Training must leave the stack with every bank closed and out of power-down and
self-refresh, whatever state a reset left it in. The controller cannot know
the state of the stack after its own reset, and the first MRS of init, which
follows training, needs that state (section 12.3).

3 Address map
=============

3.1 Windows
-----------

The host address is a byte address. Its line address is the address divided by
64. Each tenant has one window, a naturally aligned block of 2^WIN_LOG2 lines
starting at WIN_BASE. A line belongs to tenant t's window when the window is
enabled and the line address with its low WIN_LOG2 bits cleared equals
WIN_BASE. The window offset is the low WIN_LOG2 bits of the line address. A line
outside the window of its tenant is never sent to memory. It is answered DECERR
on AXI and ``NAT_DECERR`` on the native port.

3.2 Field selection
-------------------

The offset is mapped to channel, bank group, bank, row and column. The ten
selects of MAP_COLUMN, MAP_CHANNEL, MAP_BANK_GROUP and MAP_BANK each name one
bit of offset[15:0] (column bit k is offset[COL_SEL[k]], and so on). They must be
distinct. The row offset is made of the unselected bits of offset[15:0], in
ascending order, followed by offset[24:16].

When MAP_CTRL.XOR_EN is set, bank group bit k is XORed with row-offset bit
2 + k and bank bit k with row-offset bit k, each only where the bit is not
confined.

3.3 Confinement
---------------

A tenant may be confined to a set of channels and banks. CHANNEL_MASK bit k set
forces channel bit k to CHANNEL_VALUE bit k. BANK_MASK bits apply likewise to
the four bank bits ``{bank_group, bank}``. A forced bit does not consume its
selected offset bit. The offset bit moves into the row offset instead, in its
ascending place among the unselected bits. So the mapping of a window into its
cells is one to one.

3.4 Physical rows
-----------------

The physical row is ROW_BASE plus the row offset. A tenant covers 2^k rows
from ROW_BASE in each of its cells, where k is the number of window offset bits
below WIN_LOG2 that land in the row offset. A select at or above WIN_LOG2 names
a bit that is always zero inside the window, so it consumes nothing and k is
WIN_LOG2 minus the number of consumed selects below WIN_LOG2.
STATUS.MAP_CONFLICT is set while any of the following holds:

* two map selects are equal,
* an enabled tenant's row range passes row 2^15 - 1,
* two enabled tenants share a cell (a channel and a bank that both tenants'
  CONFINE allows, whatever lines their windows reach) and their row ranges
  overlap.

While MAP_CONFLICT is set the host ports accept nothing. So no line of one
tenant can reach another tenant's memory. The check is pipelined, and
MAP_CONFLICT reads 1 for the two cycles after any map register write while it
settles.

3.5 Tenant of a request
-----------------------

PORT_CFG.TENANT_SRC selects, per port, either PORT_CFG.TENANT_ID or the low
three bits of AxUSER (the native request's tenant field on ``stk_nat``).

4 AXI behaviour
===============

4.1 Bursts
----------

INCR, WRAP and FIXED bursts of every legal length and size are supported,
including narrow sizes. An INCR burst must not cross a 4 KiB boundary, as AXI
requires. A burst is split into line requests in address order. Consecutive
beats of one burst that fall in the same line form one line request, so a WRAP
burst whose last beats return to its first line requests that line twice. A FIXED burst repeats
one address, so its beats form one line request per beat for reads, and for
writes the beats merge into one line in beat order (a later beat's bytes win).

Every line request is checked against the tenant window on its own. A read line
outside the window is answered DECERR on each of its beats, with no memory
access. A write with any line outside the window is answered DECERR, and its
lines inside the window are written.

4.2 Acceptance and buffers
--------------------------

A read is accepted on AR when a read transaction tracker is free and its ID
has no outstanding read of a different tenant. Its lines take response-buffer
slots (128 per port) at burst split, and the splitter stalls while no slot is
free. Reads are split in acceptance order within each tenant. A line enters the queue of its
channel and tenant only with its slot, so a returning line always has a place
to land. Each port keeps one queue per channel and tenant, so lines that
admission does not take hold back only lines of the same tenant to the same
channel.

A write is accepted on AW when a write tracker is free and its ID has no
outstanding write of a different tenant. W beats are accepted
while the port write buffer (64 lines) has room. A write line enters the queue
of its channel and tenant only once its data is complete, so a write whose
W beats lag never blocks reads.

A tenant may hold at most PORT_CAP.RD_SLOTS response slots and
PORT_CAP.WR_LINES write buffer lines of one port. A burst starts splitting
only when its tenant, with the burst's line requests added, stays within the
cap, or when the tenant holds none, so a burst larger than the cap runs alone
for its tenant. The reset values (128 and 64) apply no cap. A read that waits
for its tenant's cap holds back only later reads of its tenant, because the
next read split is chosen round robin among the tenants whose oldest waiting
read has room. Writes are split in AW order, because W beats follow AW order,
so a write that waits for its tenant's cap holds back W, and with it every
later write of the port, until lines of its tenant are admitted.

A master therefore sees AR ready (AW ready) low while the ID it presents has
outstanding reads (writes) of another tenant. A read is outstanding until its
last beat is queued for R, and a write until its B is queued. One ID carries
one tenant at a time, and a master that moves an ID to another tenant waits
for that ID's transactions to drain, while the AR (AW) channel waits with it.

The port presents at most one write per cycle to the admission arbiters. Reads
of one port can be admitted by several channels in one cycle.

4.3 Write response
------------------

A write is complete when every one of its lines is admitted into a channel
queue (or found outside the window), because from then on every later request
to that line is ordered behind it. BRESP is then sent. B responses of one ID
are returned in AW order. B responses of different IDs may be reordered.

4.4 Read response
-----------------

R beats of one ID are returned in AR order. Different IDs may complete out of order. The beats of one transaction are returned contiguously and are not
interleaved with another transaction's beats. RRESP is per beat: OKAY, SLVERR
for a line that was uncorrectable, poisoned or missing its read-valid, and
DECERR for a line outside the window.

A read transaction starts on R only when every one of its line requests has
been admitted into a channel queue or found outside the window, its first line
has returned or lies outside the window, and no older transaction of its ID is
still to start. From then on
R waits only for the transaction's own lines, which are already held by their
channels, so the wait is bounded by channel service (section 8.6) and not by
the tokens, weights, entry caps or port caps of any tenant. Transactions that
are ready to start are taken round robin over the read trackers, one at a
time. A read therefore waits on R behind another tenant's transaction for at
most that transaction's beats, the cycles in which RREADY is low and the time
its channels take to return lines already admitted. A throttled tenant takes R
cycles only for lines its token bucket has already let through.

A transaction of more than 128 line requests cannot hold all its lines at
once. Only an INCR burst that crosses 4 KiB or a FIXED burst longer than 16
beats has that many, and AXI4 allows neither. Such a transaction starts once
it holds all 128 response slots of its port and every one of those lines has
been admitted. Its later lines pass admission while it is on R, so R of the
port then waits on its tenant's admission. Every burst that AXI4 allows has at
most 64 line requests and is not affected.

The two properties below follow from this rule. The port testbench checks
both (AXI Host Port datasheet, section 11).

============== ==================================================================
Property       Check
============== ==================================================================
Start rule     No R beat of a transaction of at most 128 line requests is sent
               before every one of its line requests has been granted by
               admission or found outside the window.
Isolation      Two tenants share one ``stk_axi`` port, the tenant taken from
               AxUSER and each tenant on IDs of its own. Tenant A is throttled
               by its token bucket to a small rate and sends long INCR read
               bursts, and tenant B sends single-line reads. The 99th
               percentile of B's read latency, from the AR handshake to the
               handshake of the last R beat, is at most 1.2 times its value
               with A idle.
============== ==================================================================

The isolation property holds under two conditions. A's admitted lines must
keep R busy for only a small share of cycles, because R carries one
transaction at a time and every beat of A's admitted lines is sent on it. A's
PORT_CAP.RD_SLOTS must leave response slots for B, because a line holds its
slot from the split until it is sent, and without a cap a tenant whose lines
wait for admission can hold all 128 slots of the port. B's reads then wait for
slots, and so for A's admission.

5 Ordering
==========

5.1 Rules
---------

Requests are ordered by these rules.

1. Line requests of one port to one channel keep their arrival order through
   the virtual output queue.
2. In a channel, a new entry depends on every older valid entry to the same line
   whose final DRAM command has not issued, unless both are plain reads. An entry
   cannot issue its first command while a dependency is outstanding.
3. DRAM executes commands to one bank in order, so issue order is data order.
4. Reads are never forwarded from a write buffer.

5.2 Outcomes where requests meet
--------------------------------

The outcome of each case where requests meet on one line or resource is listed
below. "Free" means that either order is correct and the testbench accepts
either value.

============================================ ====================================================
Case                                         Outcome
============================================ ====================================================
Read after write, same line, one AXI port    Read returns the write's data if the read was
                                             accepted after the write's B was sent. If the
                                             read's AR precedes B, order is free.
Write after write, same line                 The later admitted write wins. Two writes of one
                                             port to one line are admitted in port order,
                                             because they have one tenant and so share a
                                             queue.
Same line from two ports                     Order of admission decides, and the order between
                                             ports is free. A read sees exactly the
                                             admitted writes older than it.
Two tenants on one port                      Tenants never share a line, because the map
                                             conflict check forbids shared cells with
                                             overlapping rows. Same-address order therefore
                                             only concerns one tenant, whose lines to one
                                             channel keep port order. Lines of different
                                             tenants are admitted in any order. One ID
                                             carries one tenant at a time (section 4.2),
                                             so no transaction waits for an older one of
                                             another tenant with the same ID.
Partial write (RMW) vs host write            The RMW holds its dependents until its write has
                                             issued, so the pair is atomic in admission order.
Partial write to an uncorrectable line       The merged line is stored poisoned. BRESP OKAY.
                                             A later read returns SLVERR.
Scrub write-back vs host write, same line    A scrub counts as a writer in the dependency rule
                                             until its decoder result. A host read or write
                                             admitted after it waits, so the scrub never
                                             writes back over newer data. A scrub admitted
                                             after a host write, full or partial, reads that
                                             write's data. A scrub that does not write back
                                             releases its dependents at its decoder result,
                                             and one that writes back releases them when its
                                             WR issues (section 9.1).
Refresh vs traffic                           Refresh waits for open rows to close. At the
                                             postponement limit new activates and column
                                             commands to the affected banks stop until it issues.
Timing commit vs traffic                     Applied at the copy cycle of each channel's
                                             drain (section 8.4). No command uses a mix of
                                             old and new values.
Erasure commit vs reads                      Each line is decoded wholly with the old or wholly
                                             with the new mask. No line in flight changes mask.
Map or window write with traffic             Refused with PSLVERR unless no request is
                                             outstanding in the block.
============================================ ====================================================

6 Quality of service
====================

6.1 Admission
-------------

Each channel admits at most one request per cycle into its queue. The
requesters are the heads that every port presents for the channel, one per
tenant, and the patrol scrubber. The order of precedence is listed below.

1. A head, or the scrubber, that has waited at least STARVE_CAP cycles, in
   round robin among such requesters.
2. Tenants with LATENCY_CLASS set that hold tokens.
3. Tenants that hold tokens.
4. Tenants with WORK_CONSERVING set that hold no tokens.
5. The scrubber.

Steps 2 to 4 are served by deficit-weighted round robin with QUANTUM lines per
tenant and round, in the first of them that has a request, and the ports of the
winning tenant are served in round robin. A port shows a write head only in
some cycles, because its write buffer is read for one line per cycle. Two rules
keep the shares of tenants whose writes are hidden. Among the tenants that may
be served in a cycle, those that show a write head go first. At the end of a
round every tenant of the step gains its quantum, whether or not it shows a
head, while it holds less than two quanta, so the credit of a tenant whose head
was hidden at the end of the round is carried into the next. The cycle rule,
including the state that reset clears, is given in the Admission Arbiter
datasheet, section 3. A request is admitted only while its tenant is admissible
(sections 6.2 and 6.3), and a channel admits in every cycle in which its queue
has room and some requester is admissible. When tenants with tokens saturate
one channel, each receives a share of it equal to its quantum divided by the
sum of their quanta.

6.2 Token buckets
-----------------

Every tenant has one token bucket, shared by the four channels. Its level gains
TOKEN_RATE / 256 line in every cycle, up to TOKEN_DEPTH lines, and loses one
line for every line of the tenant admitted into any channel queue. A tenant
holds tokens while its level is above zero. Since the four channels can each
admit a line of the tenant in its last cycle with tokens, the level can fall to
four lines below zero, and it is never lower. Reset fills every bucket to 256
lines. A tenant without tokens is admitted only when WORK_CONSERVING is set, and
then only in step 4. A COMMIT.QOS is refused while the shadow set gives a tenant
TOKEN_RATE 0 with WORK_CONSERVING clear (section 12.1). Such a tenant would
never be admitted again once its bucket is empty, and its next write would then
hold every later write of its port in AW order for good.

6.3 Entry caps and reservation
------------------------------

A request of tenant t is admitted only while t holds fewer than ENTRY_CAP[t]
entries of the channel queue. A request outside the latency class, and every
scrub request, is admitted only while more than LC_RESERVE entries of the queue
are free. The limits are never exceeded, also not by one entry, and a tenant
below its limits is never refused for them. The scheduler may report a released
entry one cycle late, which delays the next admission by one cycle.

6.4 Waits
---------

The wait of a requester counts the cycles in which it presents a request that is
not admitted, and is cleared when it is admitted. Cycles in which a port hides a
head are not counted. STARVE_CAP is 1 to 65,535, and a write of 0 is illegal
(section 12.7), so step 1 always applies. The bounds on the wait of
any head and of a head of the latency class are given in the Admission Arbiter
datasheet, section 5.

6.5 Latency class and bandwidth events
--------------------------------------

The admitted request carries ``lc`` set when its tenant has LATENCY_CLASS set,
whatever the port presented, and a scrub request carries it clear. For every
admitted request that is not a scrub, the core reports a bandwidth event
(``stk_bw_evt_t``: valid, write, tenant) to the tenant counters, one per
channel, one cycle after the enqueue.

6.6 Changes under traffic
-------------------------

COMMIT.QOS applies the QoS registers in every channel and in the buckets in the
same cycle, also under traffic, apart from the scheduling-policy fields, which
each channel registers once and applies one cycle later (section 8.6). Caps, the reservation, the classes, the rates
and the depths decide the first cycle in force, and a level above a lowered
depth is cut at the end of that cycle. A new quantum takes effect at the next
round, and a new STARVE_CAP from the second cycle in force. Deficits, levels,
wait counts and queue entries are kept across a commit.

7 Native behaviour
==================

7.1 Request credits
-------------------

A native port grants read request credits with ``rd_credit`` and write request
credits with ``wr_credit``, one credit per pulse and at most one pulse of each
kind per cycle. A request may be sent only against an unused credit of its kind,
and sending it uses that credit. A credit can be used from the cycle in which its
pulse is high. The credit of a request is given back to the port when the
request's response is delivered, and the port may then grant it again. The
credit of a response delivered in cycle N can be granted again from cycle N + 2.

The port grants credits only while it is open, that is from the cycle after the
first cycle in which STATUS.INIT_DONE is set and STATUS.MAP_CONFLICT is clear. No
pulse is given in a cycle that follows a cycle in which the port was closed. The
port grants a credit in every open cycle in which the rules below allow it, so
after opening it grants 128 read and 64 write credits in the following 128 and
64 cycles when no cap applies.

The number of credits of one kind that the fabric holds unused, plus the
requests of that kind whose response has not been delivered, never exceeds the
port limit:

============== ======= ==================================================================
Kind           Limit   Buffer that the credit stands for
============== ======= ==================================================================
Read           128     A response-buffer slot, held from acceptance to delivery
Write          64      A write-buffer line, held from acceptance to admission
============== ======= ==================================================================

A request sent without an unused credit of its kind breaks the protocol. The
port drops it and sends no response for it.

7.2 Per-tenant caps
-------------------

PORT_CAP[t].RD_SLOTS limits the response-buffer slots that tenant t may hold in
one port, and PORT_CAP[t].WR_LINES the write-buffer lines. A read holds its slot
from acceptance until its response is delivered. A write holds its line from
acceptance until it is admitted into a channel queue or found outside its
window. Because a native request cannot be refused, the caps are enforced through
the credits. A credit of a kind is granted only while, for every tenant t that
can reach the port, the buffers that t holds plus the unused credits of that kind
at the fabric stay within t's cap once the credit is granted. The tenants that
can reach a port are PORT_CFG.TENANT_ID when PORT_CFG.TENANT_SRC is 0, and all
eight tenants when it is 1. So no tenant can exceed its cap, whichever tenant
spends the unused credits. With TENANT_SRC at 1 the unused credits never exceed
the smallest room (cap minus buffers held) among the eight tenants.

A cap applies to the credits granted after COMMIT.QOS. Credits already held by
the fabric stay valid, so after a cap is lowered a tenant can exceed the new cap
by at most the unused credits held at the commit. The caps should therefore be
set before INIT_START.

7.3 Requests
------------

The port accepts one request per cycle. Its tenant is the request's ``tenant``
field when PORT_CFG.TENANT_SRC is 1 and PORT_CFG.TENANT_ID otherwise. The line is
checked against the tenant's window and mapped (section 3). A read takes a
response-buffer slot at acceptance. A write takes a write-buffer line at
acceptance and its line and strobes are written there, so the write is complete at
once. A write with fewer than 64 strobe bits set, including none, is a partial
write and is carried out by read-modify-write (section 8.2). A write with no
strobe set leaves the line unchanged.

Lines in the window enter the queue of their channel and tenant in acceptance
order and wait there for admission. A read is issued to DRAM only with its slot
held, so its line always has a place to land.

The tag is returned unchanged in the response and is never checked by the port.
Read and write tags are separate, because every response carries ``write``. A
fabric that must tell responses apart keeps each tag unique among its
outstanding requests of one kind. A tag may be used again from the cycle after
the response that carried it.

7.4 Responses
-------------

The port sends at most one response per cycle and only against a response
credit. Each ``rsp_credit`` pulse grants one credit, and each response uses one.
A response uses a credit whose pulse came at least two cycles earlier.
The port counts up to 255 unused response credits, and the fabric must never
hold more than 255 granted and unused. The port needs no response credit to
accept a request, so the fabric may hold any number of requests outstanding
while it grants no response credit.

The responses are listed below.

========================== ==================== ===============================================
Case                       ``status``           Sent
========================== ==================== ===============================================
Read, line decoded good    ``NAT_OK``           When the line has arrived from its channel
Read, line uncorrectable,  ``NAT_POISON``       When the line has arrived. ``data`` holds the
poisoned or missing its                         decoder output and carries no meaning
read-valid
Write in the window        ``NAT_OK``           Once the line is admitted into its channel
                                                queue
Read or write outside its  ``NAT_DECERR``       After the map, with no memory access. Read
window                                          ``data`` is zero
Request sent while the     ``NAT_DECERR``       After the map, with no memory access
port was closed
========================== ==================== ===============================================

A write is answered ``NAT_OK`` when it has been admitted, even when its line
is later stored poisoned (section 8.2).

Responses are kept in three queues: read lines in the order they arrive from the
channels (completion order), writes in the order they are admitted, and
``NAT_DECERR`` responses in acceptance order. One response per cycle is taken
from the queues in turn, skipping empty ones. A response can therefore pass a
response of another queue that was ready earlier, and read responses are in
general not in request order.

7.5 Ordering
------------

The rules of section 5.1 apply to native requests. A native port keeps the order
of its requests to one channel and one tenant from acceptance to admission. Two
requests of one port to one line address and one tenant always go to one
channel, so they are admitted in the order they were sent, and the channel's
same-address rule keeps that order in DRAM. The outcome of each case where
native requests meet is listed below. "Free" means that either outcome is
correct and the testbench accepts either value.

============================================ ====================================================
Case                                         Outcome
============================================ ====================================================
Read after write, same line, one port, one   The read returns the write's data, whether or not
tenant                                       the write's response was delivered before the read
                                             was sent
Write after write, same line, one port, one  The later write wins. A read sent between them
tenant                                       returns the first write's data
Write after read, same line, one port, one   The read returns the data from before the write
tenant
Two reads, same line or not                  Each returns the line as of its admission. Their
                                             responses may come in either order
Same host address from two tenants           Different memory, because tenant windows do not
                                             share cells while MAP_CONFLICT is clear. No order
Same line from two ports                     Order of admission decides and is free. A read
                                             sent after the other port's write response was
                                             delivered returns that write's data
Partial write and a later request, same      The read-modify-write completes first, and the
line, one port                               later request sees the merged line
Partial write to an uncorrectable line       The merged line is stored poisoned and the write
                                             is answered ``NAT_OK``. A later read returns
                                             ``NAT_POISON``
Request outside its window                   ``NAT_DECERR``, no memory access, no effect on
                                             other requests
Tag reused while outstanding                 Both requests are carried out and both responses
                                             carry the tag. Which comes first is free
Response credits withheld                    Requests are still accepted and carried out. Their
                                             responses wait in the port
============================================ ====================================================

7.6 Read latency samples
------------------------

Every read, including a ``NAT_DECERR`` read, gives one latency sample
(``stk_lat_sample_t``) to the tenant counters. The sample holds the read's tenant
and the number of cycles from the cycle in which the request was sent to the
cycle in which its response was delivered. A value above 65,535 is reported as
65,535. A port gives at most one sample per cycle, one cycle after the response.

7.7 Reset
---------

While ``rst_ni`` is low, and until the block leaves reset two cycles after it
rises, ``rd_credit``, ``wr_credit`` and ``valid`` of ``nat_rsp_o`` are low and
every field of ``nat_req_i`` is ignored. Reset clears every request, response and credit count of the port, so
the fabric must reset its own credit counts and forget its outstanding requests,
whose responses will never be sent. Response credits are counted from the first
cycle out of reset, so a ``rsp_credit`` pulse in that cycle counts. Request
credits are granted again from zero once the port opens after init (section 11).

If the port closes while the fabric holds unused credits (MAP_CONFLICT set after
a map register write), requests sent against those credits while it is closed
are answered ``NAT_DECERR`` and never reach memory. Software that writes map
registers must stop the fabric first, because map writes are accepted only while
no request is outstanding.

8 Channel operation
===================

8.1 Queue and pickers
---------------------

Each channel holds 64 entries of reads, writes, partial-write RMWs and scrubs.
Two pickers run every cycle. The column picker issues at most one RD, RDA, WR or
WRA among entries whose bank is open on their row and whose timing is met in
some slot of the cycle. The row picker issues at most one ACT, PRE, PREA, REFAB,
REFPB or MRS. It chooses its command one cycle ahead, and the column picker
skips any bank that the row command of the cycle precharges or refreshes. Both
pickers order their candidates by the policies of section 8.6 and then by age. A column command carries auto-precharge when
no other queued entry hits the same row. A row left open with no queued hit is
closed after IDLE_CLOSE cycles (0 disables the timeout).

An entry keeps its row open against an older entry that needs another row of
the bank only while it can issue, that is, while it has no outstanding
dependency, the bank reservation of section 8.6 does not block it and, for an
RMW read, an old-data slot is free. Without this rule an
RMW holding the last old-data slot and waiting for its row, and an RMW read
waiting for that slot on the open row, wait for each other forever. An RMW or
scrub read never carries auto-precharge. It also asks for no activate or
precharge while no old-data slot is free, because it would otherwise take the
bank from an RMW that holds the slot and needs another row, and the two would
trade the bank forever with no column command.

A read issues only when the channel response buffer (or for an RMW the RMW
buffer) has room for its line, so the fixed-latency read path never overflows.

A scrub entry whose old line needs no write-back is retired by its merge result
without a write (``rmw_done.skip``). It then releases the entries that depend on
it, and its row stays open until the idle timeout, because its read carried no
auto-precharge. Every read tag carries the line location and the scrub flag.

The scheduler publishes, each registered, the entries held by each tenant, the
free entries and the banks with queued work (``tenant_count``, ``free_count``,
``bank_pending``). The counts are taken from the entries held in the previous
cycle plus the admission of that cycle, so they can trail a release by one
cycle but never trail an admission.

8.2 Partial writes
------------------

A write with fewer than 64 strobe bits set is an RMW. It issues a read, waits
for the corrected line from the decoder, merges its bytes over it and issues a
full write of the merged line. When the old line decoded as uncorrectable or
poison, its read-valid was missing, or the poison record holds it (section
8.3), the merged line is stored poisoned. The RMW keeps every entry that depends
on it blocked until its write has issued.

A scrub is queued as an RMW with no strobe set, so its merge keeps the old line
as decoded. Whether it writes back is decided at its decoder result (section
8.1).

8.3 Refresh
-----------

Refresh credit is counted every T_REFI. Refresh is deferred while the channel has
work, up to REF_POSTPONE_MAX owed refreshes, and is pulled in when the channel is
idle, up to REF_PULLIN_MAX refreshes ahead. At the postponement limit refresh is
urgent. New activates to the affected banks are blocked from the cycle the
request turns urgent and new column commands from the cycle after, open rows are
closed and the refresh issues. The owed count is the number of credits earned
minus the refreshes issued. It stays at or below REF_POSTPONE_MAX + 1 while
every urgent refresh issues within one interval.

Credit is counted by a phase that adds 4 DRAM clocks per controller cycle in
all-bank mode and 64 in per-bank mode, where a credit is one REFPB and 16 are
earned per T_REFI. A credit is earned in the cycle in which the phase reaches
T_REFI, and the remainder is kept. Credit k of an interval therefore counts in
the owed count from cycle ceil(k x T_REFI / 4) in all-bank mode and
ceil(k x T_REFI / 64) in per-bank mode, where cycle 0 is the first cycle of the
interval. An interval starts when init completes (section 11) and in the
cycle after SRX. From the cycle after SRE to the cycle of SRX the owed
count and the phase are held at zero (section 8.5). A timing commit keeps the
phase, and the new T_REFI applies from the cycle after the copy (section 8.4).
If the phase has already reached the new T_REFI in that cycle, one credit is
earned in it and a new interval starts in the next cycle. The phase therefore
never carries more than one interval into the new set, and the next credit
after that one is a whole new T_REFI away.

One interval must therefore hold the refresh and every wait it can meet. A row
opened just before the request turned urgent is closed within the close time
C = T_RAS + T_RD2PRE + T_WR2PRE + T_RP, and the command pipeline from the
urgent request to the PHY takes up to 16 DRAM clocks per refresh. In
power-down the channel holds no open row, and an urgent refresh waits instead
for PDX, which can wait T_CKE after PDE, and then for T_XP.

Three waits start from a channel that owes no refresh. The restart after a
timing commit (section 8.4) holds a refresh for up to S, the largest of
T_RFC_AB, T_RFC_PB, T_RREFD, T_XS, T_XP and T_MOD of the new set, and a row left
open across the commit then closes within C. The exit from self-refresh holds
every command for T_XS, and the interval starts again at SRX. When init
completes, refresh can start inside the restart of a commit made before init or
inside the T_MOD of the last MRS. At the start of each of these waits the owed
count is zero or below, so the first refresh issues before a third credit lands
and the count stays at or below REF_POSTPONE_MAX + 1 even at the smallest limit
of 1, as long as the wait with its close time and pipeline fits in two credit
periods. The rule is therefore written for that limit and does not depend on
REF_POSTPONE_MAX, so a REFRESH write is judged on its MODE alone.

The timing set must meet both conditions of the refresh rule below in the
programmed REFRESH.MODE, in DRAM clocks.

================ ====================================================================
Mode             Refresh rule
================ ====================================================================
All-bank (0)     T_REFI >= max(C, T_CKE + T_XP) + T_RFC_AB + 16, and
                 2 x T_REFI >= S + C + 16
Per-bank (1)     T_REFI >= 16 x (max(C + T_RREFD, T_RFC_PB + 8, T_CKE + T_XP) + 16), and
                 T_REFI >= 8 x (S + C + 16)
================ ====================================================================

The rule adds the close time and the refresh together, takes the three
spacings of C as a sum and takes S as a whole wait before the close, so it is
deliberately conservative. Some sets that it refuses would keep their refresh
interval. In per-bank mode one interval holds 16 REFPBs, and a credit is
earned every T_REFI / 16. Each REFPB can wait for its bank to close and for
T_RREFD after the REFPB before it. The first REFPB of a round can go to the
bank refreshed last in the previous one and wait T_RFC_PB, and its bank is
then closed, because T_RFC_PB also holds the ACT. The 8 clocks added to
T_RFC_PB are two cycles in which the drain of a timing commit can make its copy
(section 8.4) after the T_RFC_PB of one REFPB and before the next credit lands.
Without them a credit can land in every copy window at a steady phase, and the
drain never ends. In all-bank mode the close time C of at least 4 clocks gives
that window. The reference set needs 623 DRAM clocks in all-bank and 5,104 in
per-bank mode (the restart condition, with S = T_XS = 519), against its
T_REFI of 5,616. A COMMIT.TIMING whose shadow set breaks the rule in the
current mode, and a REFRESH write whose MODE the committed set does not meet,
are refused with PSLVERR and change nothing (section 12.1).

Under the rule an urgent refresh issues faster than credit is earned, so the
owed count falls back below REF_POSTPONE_MAX and the blocked banks are
released. REFRESH_OVERRUN (IRQ bit 7) stays as a backstop. It is raised once
when the owed count passes REF_POSTPONE_MAX + 1. The rule covers every wait
named in this section, and a set that meets it is not expected to raise it.
The rule counts waits in DRAM clocks, while credit and commands move in
controller cycles of four clocks, and the 16 clocks of pipeline per refresh
are the only margin for that rounding.

In per-bank mode a round refreshes each of the 16 banks exactly once with REFPB,
and the next round starts after the sixteenth. Owed, the postponement limit and
the pull-in limit count REFPB commands. The bank to be refreshed next is the
lowest-numbered bank not yet refreshed in the round, taken from the first
non-empty class in the order below.

1. Banks with no queued entry and no open row.
2. Banks with no queued entry.
3. Every bank not yet refreshed in the round.

While the request is not urgent, the choice moves to a bank of a better class as
soon as one exists. Once the request is urgent the chosen bank is kept until
its REFPB issues, so a bank that one tenant keeps busy is closed and refreshed
within the postponement limit. Queued work is sampled one cycle late.

In per-bank mode a REFPB is also requested while the channel has work, from the
cycle in which at least one REFPB is owed and the chosen bank has no queued
entry. Such a request is not urgent. Its REFPB, and a PRE first when the bank is
open, issues only in a cycle in which the row command that the row picker
registered a cycle earlier does not issue (none was registered, or timing
holds it), and only while the bank still has no queued entry. A REFPB
therefore never takes the place of the registered row command. It can take a
cycle in which a lower-ranked ACT, which the picker did not register, would
have been legal. Because a request of this kind needs at least one owed
REFPB, it never pulls refresh in, and the pull-in limit still bounds the
refreshes done ahead while the channel is idle.

8.4 Timing commit
-----------------

Writes to timing registers go to shadow copies. A write of 1 to COMMIT.TIMING
in cycle W that is accepted (section 12.1) captures the shadow registers into
the committed set at the end of cycle W. Every channel copies the committed
set, never the shadows, so a shadow write after the COMMIT waits for the next
commit. After reset the committed set is the reset set. STATUS.TIMING_PENDING
is set from cycle W + 1 until every channel has copied the committed set.

In each channel the pickers stop from cycle W + 3. A row command that the row
picker registered in cycle W + 2 is dropped in cycle W + 3, and its entry stays
queued and is chosen again after the commit. The channel then drains under the
old set in the steps below, each on the row lane as soon as its timing allows.

1. PDX, if the channel is in power-down (section 8.5).
2. While a refresh is owed, PREA if any bank is open, and then every refresh
   owed (REFAB, or REFPB to the bank chosen by section 8.3), until the owed
   count is zero or below.
3. The committed set is copied in one cycle, once every timer has run out, no
   command issued in that cycle or the one before, the channel is not in
   power-down and the owed count is zero or below. A credit that lands before
   the copy is refreshed first as in step 2. The refresh rule of section 8.3
   leaves a cycle for the copy between each refresh and the next credit, so
   the drain ends for every set that the rule accepts.

Every timer then restarts from its new value as if every command had just been
issued to every bank, at slot 0 of the cycle after the copy. So the first
command of each kind after a commit waits the full new spacing, which holds for
a lengthened timing as well as a shortened one. The restart holds a refresh
for up to S of section 8.3 after the copy, and the refresh rule holds that
wait. A channel that owes no refresh during its drain, and is not entering a
power state, keeps its open rows and issues no command in the drain. Refresh
credit keeps counting through the drain, and the credit phase carries across
the copy as section 8.3 states. A channel in self-refresh applies the commit
without leaving it, and its SRX waits for the restart.

A COMMIT.TIMING accepted while TIMING_PENDING is set replaces the committed
set. A channel that has not yet copied copies only the newer set, and a
channel that has already copied the older one drains again and copies the
newer one, so every channel ends with the last accepted set. TIMING_PENDING
stays set until every channel has copied it. The REFRESH check of section
12.1 is always made against the last accepted set.

A commit made before init (section 11) is applied in the same way, and the
MRS commands of init wait until every channel has finished the restart. RL,
WL and the mode-register table are static and can be written only before init
starts.

8.5 Power-down and self-refresh
-------------------------------

A channel enters power-down or self-refresh when the POWER_* registers
(section 12.9) call for it. Entry is disabled and the idle counts stay at zero
until STATUS.INIT_DONE is set, so PD_EN, SR_EN or SR_REQ set before init takes
effect only after it, and no PDE or SRE reaches an untrained PHY. An idle cycle
is one in which the channel holds no queued entry and no data in flight, and no
request was admitted in the cycle before. The power states act on a request
from the cycle after its admission (cycle A + 1 for a request admitted in cycle
A), which is also the first cycle in which its entry is queued. Entry starts in
the cycle after the following events.

================= ==========================================================
State entered     Entry starts after
================= ==========================================================
Power-down        PD_IDLE consecutive idle cycles, with PD_EN set
Self-refresh      SR_IDLE consecutive idle cycles, with SR_EN set
Self-refresh      Any cycle with SR_REQ set, with or without queued work
================= ==========================================================

Self-refresh is chosen when both apply. The idle counts are levels, not
events. They keep running in power-down, so after a PDX for an urgent refresh
or for a timing commit the entry condition holds again in the first cycle after
PDX in which the channel is idle with the count at or above PD_IDLE, and entry
starts in the cycle after it. That entry then serves the refresh or waits for
the commit in its steps below. A channel in power-down moves on to
self-refresh after SR_IDLE idle cycles (PDX, then the self-refresh entry). From the first cycle of entry
until the cycle after PDX or SRX the scheduler is held: it issues nothing and
chooses nothing. Entry then runs the steps below on the row lane, each as soon
as its timing allows.

1. PREA, if any bank is open.
2. Every refresh owed (REFAB, or REFPB to the bank chosen by section 8.3), until
   the owed count is zero or below.
3. PDE or SRE, once every bank is closed, the owed count is zero or below, and
   no column command has issued for max(RL, WL) + 1 cycles, so the data of
   every earlier command has passed the PHY interface.

A credit that lands during entry, before PDE or SRE issues, returns the entry
to step 2, as it does for the drain of a timing commit, so neither PDE nor SRE
issues with a refresh owed. While a timing commit is pending, steps 1 and 2 go
on as part of its drain, and PDE or SRE waits until the commit is applied and
its restart allows, serving every credit that lands in that wait.

A request admitted in cycle A ends an entry that is still under way in cycle
A + 1. Nothing issues in cycle A + 1, and the scheduler resumes in cycle A + 2.
A command of the entry in cycle A itself still issues. If it is PDE or SRE, the
channel is in the power state from cycle A + 1 and leaves it on the request by
the exit conditions below. A request admitted in the last idle cycle of the
count starts an entry that ends in its first cycle, so the scheduler is held for
that one cycle and nothing issues. A request never ends an entry by SR_REQ,
which is ended only by clearing SR_REQ. Clearing PD_EN ends a power-down entry
in the cycle in which the cleared bit reaches the channel, and nothing issues
in that cycle.

The exit conditions are listed below. PDX or SRX issues in the first cycle in
which a condition holds and T_CKE (and T_CKESR for SRX) after the entry command
allows.

================= ==========================================================
State             Left when
================= ==========================================================
Power-down        A request has been admitted (from cycle A + 1), refresh
                  turns urgent, PD_EN is cleared, SR_REQ is set, the
                  self-refresh idle count is reached, or a timing commit is
                  pending (section 8.4)
Self-refresh      SR_REQ is clear and either the entry was made by SR_REQ or a
                  request has been admitted in the cycle of SRE or later (from
                  cycle A + 1)
================= ==========================================================

A request admitted in cycle A therefore brings PDX or SRX in cycle A + 1 at
the earliest, one cycle after the admission.

Requests admitted while a power state is in force are queued and wait for the
exit. After PDX every command waits T_XP, and after SRX every command waits
T_XS. In power-down refresh credit keeps counting, and the channel leaves
power-down to refresh when the request turns urgent. In self-refresh the device
refreshes itself, so the owed count is held at zero from the cycle after SRE
until SRX, the T_REFI interval starts again at SRX, and a per-bank round starts
again at bank 0. POWER_STATUS shows the channel in power-down from the cycle
after PDE to the cycle of PDX, and likewise in self-refresh from SRE to SRX.

8.6 Scheduling policies
-----------------------

The policies use the QoS registers of section 12.7 (AGE_CAP_LC, AGE_CAP_RD,
AGE_CAP_WR, WR_BATCH and LC_POLICY). Each channel registers them once, so a
COMMIT.QOS written in cycle W puts them in force in the pickers from cycle
W + 2, one cycle after the rest of the QoS set. The column picker orders its candidates as listed
below, highest first, and the oldest candidate of the highest level issues.

1. Entries past their age cap.
2. Latency-class reads.
3. Entries in the current batch direction.
4. All other row hits.

The row picker serves an urgent refresh first. It then orders the entries that
need an ACT or PRE as listed below, highest first, and the oldest entry of the
highest level is chosen.

1. Latency-class entries.
2. Entries past their age cap.
3. Other entries outside the bank group of the ACT chosen in the previous
   cycle, those in the batch direction (their next column command) first.
4. All other entries, those in the batch direction first.

The bank-group rule keeps the row lane busy. An ACT chosen for the bank group
of the ACT that issues in the same cycle is legal in the next cycle only when
T_RRD_L is 7 DRAM clocks or less, so at the reference set it would be dropped.
The direction rule opens rows for the batch being served. The levels only
reorder, so a row of the other direction is opened whenever no entry of a
higher level can use the row lane, and it is ready when the direction turns.
Latency-class and age-capped entries are taken oldest first within their
level, so neither rule changes the wait bound of the bank reservation.

An entry's age counts controller cycles from its admission. The cap is
AGE_CAP_LC for a latency-class entry, AGE_CAP_RD for another read and AGE_CAP_WR
for another write, RMW or scrub. An entry admitted in cycle N with cap C is past
its cap from cycle N + C + 2.

The batch direction is a registered bit. The channel enters write mode when its
queued writes (writes, RMWs and scrubs) reach WR_BATCH.HIGH, when no read is
queued and a write is, or when a write is past its age cap. It returns to read
mode when no write is queued, or when the queued writes are at or below
WR_BATCH.LOW and at least WR_BATCH.MIN_BATCH writes have issued since write mode
was entered. A latency-class read that has waited LC_POLICY.LC_WAIT cycles
returns the channel to read mode and keeps it there. The counts are taken one
cycle late, so the direction follows a command after three cycles.

While a latency-class entry waits for an activate, no other entry is activated
when three activates already lie within T_FAW of the activate being chosen, so
the fourth stays free for it.

The oldest entry past its age cap reserves its bank until its final command
issues. Younger entries then issue no command to that bank, and while it needs
an activate no younger entry activates any bank. Younger latency-class entries
pass until LC_POLICY.LC_PASS_MAX of their commands have passed it. Every entry
then issues its final command within a bound given in cycles by the registers
and the timing set, stated with its conditions in the channel scheduler
datasheet (section 8.4).

9 ECC
=====

Lines are protected by a shortened RS(72,64) code over GF(2^8). The code, the
byte order of the 576-bit codeword, the decoder status and the poison pattern
are specified in the ECC datasheet (Stikine-HBMC ECC). Each channel has a 72-bit erasure
mask (ERASURE_MASK), applied by COMMIT.ERASURE. A commit of a mask with more than
8 bits set is refused with PSLVERR and the active mask is unchanged. A commit
made while the decoder is still computing the previous mask is held and applied
when that computation ends, and a newer commit replaces a held one.
STATUS.ERASURE_PENDING covers both. The decoder
adds a fixed latency of at most 12 cycles and keeps response order.

9.1 Patrol scrub
----------------

One scrubber walks every line of each channel and rewrites lines that the
decoder corrected. It is controlled by SCRUB_CTRL.ENABLE, SCRUB_INTERVAL and
SCRUB_RANGE, and it runs only once init has completed. Each channel has its own
position, which starts after reset at row ROW_FIRST, bank group 0, bank 0 and
column 0. The column advances first, then the bank, then the bank group, and
then the row, from ROW_FIRST to ROW_LAST.

A channel raises a scrub request SCRUB_INTERVAL cycles after the cycle in which
scrubbing became active (ENABLE set while init has completed), and after that
SCRUB_INTERVAL cycles after the cycle in which its previous request was
granted. The request is held until the channel's admission arbiter grants it,
and it is withdrawn while ENABLE is clear. Clearing ENABLE keeps the position,
so the walk resumes where it stopped. The request is a partial write of the
line with tenant 0 and the scrub flag set. It is not counted in the tenant
counters.

The scrub entry reads its line and decides at its decoder result. The
outcomes are listed below.

=============================================== ==================================================
Decoder result of the scrub read                Outcome
=============================================== ==================================================
ECC_CORRECTED with a correction outside the     The corrected line is written back. The entry's
erased lanes                                    dependents wait until that WR has issued.
ECC_CLEAN, or ECC_CORRECTED only inside the     No write. The entry retires and releases its
erased lanes                                    dependents at the decoder result.
ECC_UNCORRECTABLE or ECC_POISON                 No write. The line is inserted into the poison
                                                record (section 9.3) and logged.
Line held by the poison record                  No write. Logged as poison with the record bit.
Read-valid missing                              No write. Logged as missing. The pass does not
                                                count for RECORD_COMPLETE.
=============================================== ==================================================

A scrub never writes back poison or a line that the decoder could not
correct. After the last line of the range has been granted, a channel raises no
further request until every one of its scrubs has its decoder result. The
pass is then complete: SCRUB_PASSES of the channel increments, IRQ_STATUS.SCRUB_PASS
is set, and the next pass starts from the first line of the range. A write to
SCRUB_RANGE that changes either bound restarts every channel at the first line
of the new range, and the interrupted pass is not counted.

9.2 Error log
-------------

Every decoder result of every channel (host read, RMW read and scrub read) is
classified as listed below. Corrections that stay inside the erased lanes are
only counted by CNT_CORRECTED, because a failing lane would otherwise fill the
log.

====================================================== =========== =====================
Result                                                 Logged      Group
====================================================== =========== =====================
ECC_UNCORRECTABLE                                      yes         first
ECC_POISON (from the check bytes or the poison record) yes         first
Read-valid missing, any class                          yes         first
ECC_CORRECTED with a correction outside erased lanes   yes         second
ECC_CORRECTED only inside erased lanes                 no          none
ECC_CLEAN                                              no          none
====================================================== =========== =====================

Each channel has two event queues of four entries ahead of the log, one for
each group. A logged event arrives at the queue of its channel and group in the
cycle after its decoder result, so an event whose line reached the PHY
read-data port in cycle R arrives at its queue in cycle R + 11. It is dropped
there when the queue holds four events and none of them leaves in that cycle.
An event that arrives at an empty queue can be taken in the cycle it arrives.

At most one event enters the log per cycle, taken from the head of a queue.
When a queue of the first group holds an event, a first-group head is taken,
otherwise a second-group head, with one exception. A correction cap C (8)
limits how long the second group can be passed over. Each first-group head
taken while a second-group head is offered counts one pass, and every
second-group take clears the count. When the count has reached C and a
second-group head is offered, that head is taken instead of the first group.
Within each group the channels take turns, starting after the channel last
taken from that group. A head taken while the log holds 32 entries is dropped,
even in the cycle of an ELOG_POP. So every logged event is stored in the log or
dropped, and up to five events (one arrival on each channel and the head taken)
are dropped in one cycle. An event
refused by its queue is dropped in the cycle it arrives, and a head refused by
the log in the cycle it is taken. Each dropped event adds one to ELOG_DROPS,
which saturates at 2^32 - 1, and a cycle with any drop sets
IRQ_STATUS.LOG_OVERFLOW. A write to ELOG_DROPS clears it, and the events
dropped in the cycle of the write are counted after the clear.

The wait in the queues is bounded by the queue depth D (4), the number of
channels N (4) and the correction cap C (8). An event that is not dropped is
visible in ELOG_STATUS two cycles after it is taken. The bounds of each group,
in cycles after the decoder result, are listed below.

======= ==================================== ======= ======================
Group   Taken at most                        Cycles  In ELOG_STATUS at most
======= ==================================== ======= ======================
First   D x N + D x N / C + 1                19      21
Second  D x N x (C + 1) + 1                  145     147
======= ==================================== ======= ======================

A first-group event waits for at most D x N + 1 first-group takes, counted
from the cycle it arrives, and at most one second-group take is placed among
every C of them. A second-group event waits for at most D x N + 1
second-group takes, and at most C first-group takes are placed ahead of each.
D x N / C is rounded up when it is not a whole number.

The log is a FIFO read from its head. ELOG_ADDR and ELOG_INFO describe the
oldest entry while ELOG_STATUS.HEAD_VALID is set, and a write of 1 to ELOG_POP
removes it. The class field holds the class as reported, so a line held by the
poison record is logged as ECC_POISON with the poison-record bit set, and
errors and erasures are the decoder's counts (errors 0 for a record hit). For a
line whose read-valid was missing the decoder is handed a word that is not the
line's, so the class, errors and erasures of its entry carry no meaning.

9.3 Poison record
-----------------

Each channel keeps a record of up to 16 lines stored poisoned, held in flops
and cleared by reset. It exists because poison is carried by the check bytes
only while the erasure mask has at most 7 lanes. The record is changed and
consulted at column commands, so it follows the order in which DRAM sees them.

============================================= ================================================
Event                                         Effect on the record
============================================= ================================================
WR of a line stored poisoned                  Line inserted (kept if already held)
WR of a good line (full write, RMW of a good  Line removed if held
line, scrub write-back)
Scrub result ECC_UNCORRECTABLE or ECC_POISON  Line inserted, unless its read-valid was
from the decoder                              missing
RD or RDA of any read (host, RMW or scrub)    Looked up. A held line reads as ECC_POISON
                                              with the record bit set, whatever the decoder
                                              found.
============================================= ================================================

A hit therefore returns SLVERR (``NAT_POISON``), makes a partial write store
its line poisoned again, stops a scrub from writing back, and is counted and
logged as poison. A host read that finds poison in the check bytes does not
insert the line, because a write issued after that read may already have
replaced it.

POISON_STATUS.RECORD_COMPLETE of a channel is set at the end of a scrub pass
when the pass covered the whole row range (ROW_FIRST 0, ROW_LAST 0x7FFF, with
no range change during the pass), every scrub read of the pass arrived with its
read-valid and was decoded with at most 7 erased lanes, and the record has not
overflowed since reset. Such a pass has seen every poisoned line through its
check bytes and inserted it, and every line stored poisoned later is inserted
at its WR. RECORD_COMPLETE stays set until the record overflows or the block is
reset. A COMMIT.ERASURE of a mask with exactly 8 lanes is refused while it is
clear.

The cases in which the record cannot be kept, and their outcomes, are listed
below.

============================================= ================================================
Case                                          Outcome
============================================= ================================================
Insert with 16 lines held                     Line not inserted. RECORD_OVERFLOW is set and
                                              stays set until reset, IRQ_STATUS.
                                              RECORD_OVERFLOW is set, and RECORD_COMPLETE is
                                              cleared until reset. The line is still poison
                                              in its check bytes.
Two inserts in one cycle with one free place  The WR insert is kept, the scrub insert is
                                              lost as above.
Lines poisoned before a reset                 Not in the record after reset. They read as
                                              poison from their check bytes while the mask
                                              has at most 7 lanes, and RECORD_COMPLETE stays
                                              clear until a pass has found them.
Erasure mask of 8 lanes, line not in record   The line decodes as erasures and reads as good
                                              (ECC_CORRECTED or ECC_CLEAN, OKAY). This is the
                                              reported case of STATUS.ERASURE_FULL. With
                                              RECORD_COMPLETE set before the commit it only
                                              arises after an overflow.
Poisoned line with 2e + f >= 8 when scrubbed  May decode as ECC_CORRECTED (ECC section 7.2),
                                              is then written back as good and is not in
                                              the record, a limit of the code.
============================================= ================================================

10 Errors
=========

Every error case and its outcome are listed below.

========================================== =================================================
Case                                       Outcome
========================================== =================================================
Line outside its tenant window             DECERR (native ``NAT_DECERR``), no memory access
Uncorrectable or poisoned read             SLVERR on that beat (native ``NAT_POISON``),
                                           counted, interrupt
Partial write to an uncorrectable line     Line stored poisoned, counted, write response OKAY
Erasure commit with more than 8 lanes      PSLVERR, active mask unchanged
Read-valid missing for an issued read      Line returned poisoned, PHY_ERROR status, interrupt
Read-valid with no read expected           Data dropped, PHY_ERROR status, interrupt
Erasure mask of exactly 8 lanes            Correction continues, poison is not recognized,
                                           STATUS.ERASURE_FULL and interrupt
Training failure or time-out               STATUS.INIT_FAIL, interrupt, ports stay closed
AXI exclusive access                       Normal access answered OKAY
Unmapped APB address                       PSLVERR, read data 0
Illegal register value                     PSLVERR, register unchanged
Timing set short of the refresh rule (8.3) PSLVERR on the COMMIT or REFRESH write,
                                           active set and mode unchanged
QoS set with a tenant never admitted (6.2) PSLVERR on the COMMIT write, active set
                                           unchanged
Static register written at the wrong time  PSLVERR, register unchanged
========================================== =================================================

A line whose read-valid was missing is counted only by CNT_PHY_ERROR and sets
only IRQ_STATUS.PHY_ERROR, whatever the decoder reports for it. Its error-log
entry is described in section 9.2.

11 Reset and init
=================

While ``rst_ni`` is low, and after it until init has completed, no host port
accepts a transfer (AXI ready low, no native credits). Reset clears every queue,
buffer state and register to its reset value, and the PHY must be trained
again (section 2.5). No refresh issues from reset until init completes, so
memory contents survive a reset only if the stack keeps them that long without
refresh. The block leaves reset two cycles after ``rst_ni`` rises. An APB
access started before that, including one in the first cycle after ``rst_ni``
rises, is held with PREADY low and completes in the first cycle out of reset.

Init runs as follows:

1. Software programs the timing, map, window and table registers.
2. Software writes CTRL.INIT_START. STATUS.INIT_BUSY is set.
3. ``phy_init_req_o`` is raised and training runs (section 2.5).
4. The mode-register table is played on the row lane of every channel. Each
   entry sends one MRS and then waits WAIT cycles. The first MRS waits until
   every channel has applied any timing commit made before INIT_START and its
   restart (section 8.4) allows an MRS at slot 0.
5. STATUS.INIT_DONE is set, the channels start refresh and the ports open.
   Power-down and self-refresh entry are disabled until this step (section
   8.5), so SR_REQ set before INIT_START sends no SRE before training and holds
   no MRS.

The host ports accept requests from the first cycle in which STATUS.INIT_DONE is
set and STATUS.MAP_CONFLICT is clear.

12 Registers
============

12.1 Conventions
----------------

Registers are 32 bits wide at 4-byte aligned offsets. The access types are RW
(read and write), RO (read only, writes give PSLVERR), W1C (write 1 to clear),
WO (reads return 0) and SH (shadowed, reads return the shadow). Static
registers (STATIC) can be written only while STATUS.INIT_BUSY and
STATUS.INIT_DONE are both clear. Map registers (MAP) can be written only while
no request is outstanding in the block. A write of zero to a timing register is
illegal.

Offsets not listed in section 12, offsets with PADDR[1:0] not zero and
offsets at or above 0x1000 are unmapped.
Reserved bits read 0 and writes to them are ignored. Legality is judged on the
field value alone, so a value whose field bits are all zero is a write of zero.
A COMMIT write is refused whole when any channel it names has a mask of more
than 8 lanes, when any channel it names has a mask of exactly 8 lanes while
that channel's POISON_STATUS.RECORD_COMPLETE is clear, when it sets TIMING
while STATUS.INIT_BUSY is set, when it sets TIMING and the shadow timing set
breaks either condition of the refresh rule of section 8.3 in the mode held in
REFRESH.MODE, or when it sets QOS and the shadow QoS set gives some tenant
TOKEN_RATE 0 with WORK_CONSERVING clear (section 6.2). A write of REFRESH is
illegal when the committed timing set (the
set captured at the last accepted COMMIT.TIMING, whether or not the channels
have copied it yet) breaks the refresh rule in the written MODE. The rule does
not depend on POSTPONE_MAX, so that field is judged on its range alone. Both
are refused like a write of zero to a timing register, with PSLVERR and
nothing changed. A write to CTRL.INIT_START while
INIT_BUSY or INIT_DONE is set is accepted and does nothing. A counter written in
the cycle of an event is cleared and then counts the event.

Legality rules that involve two fields of one register (WR_BATCH,
SCRUB_RANGE) are checked on the written value alone. A write that breaks a
rule gets PSLVERR and leaves the whole register unchanged.

12.2 Global registers
---------------------

The global registers are listed below.

======= ================ ====== =========== =======================================================
Offset  Name             Access Reset       Fields
======= ================ ====== =========== =======================================================
0x000   ID               RO     0x53544B01  Block identifier and version
0x004   CONFIG           RO     build       [3:0] ports, [7:4] channels, [11:8] tenants
0x008   CTRL             RW     0           [0] INIT_START (write 1 starts init, reads 0)
0x00C   COMMIT           WO     0           [0] TIMING, [1] QOS, [7:4] ERASURE per channel
0x010   STATUS           RO     0x00002000  [0] INIT_DONE, [1] INIT_BUSY, [2] INIT_FAIL,
                                            [3] TIMING_PENDING, [7:4] ERASURE_PENDING,
                                            [11:8] ERASURE_FULL, [12] MAP_CONFLICT,
                                            [13] IDLE (no request outstanding)
0x014   IRQ_STATUS       W1C    0           Interrupt status, bits in the table below
0x018   IRQ_ENABLE       RW     0           Same bits as IRQ_STATUS
0x01C   PHY_ERROR        W1C    0           [3:0] read-valid missing per channel,
                                            [7:4] read-valid with no read expected
======= ================ ====== =========== =======================================================

``irq_o`` is the OR of IRQ_STATUS AND IRQ_ENABLE. A status bit is set by its
event and stays set until cleared. An event in the cycle of the W1C write that
clears its bit leaves the bit set. Events that are levels set their bit only on
the rising edge, so a level that stays high does not set the bit again after a
clear. The interrupt bits are listed below.

===== ================= ==========================================================
Bit   Name              Set by
===== ================= ==========================================================
0     UNCORRECTABLE     A line decoded as uncorrectable on any channel
1     POISON            A line decoded as poison on any channel
2     LOG_OVERFLOW      An error-log event was dropped (ELOG_DROPS, section 9.2)
3     RECORD_OVERFLOW   Rising edge of any channel's POISON_STATUS.RECORD_OVERFLOW
4     PHY_ERROR         A missing or unexpected read-valid on any channel
5     INIT_FAIL         Rising edge of STATUS.INIT_FAIL
6     ERASURE_FULL      Rising edge of any channel's STATUS.ERASURE_FULL
7     REFRESH_OVERRUN   Rising edge of a channel's owed-refresh count passing
                        REF_POSTPONE_MAX + 1 (backstop, section 8.3)
8     SCRUB_PASS        A channel finished a scrub pass (SCRUB_PASSES counts it)
===== ================= ==========================================================

12.3 Timing registers
---------------------

The timing registers are listed below, in DRAM clocks. All are SH, committed by
COMMIT.TIMING, and hold the reference value after reset. Each field is
right-aligned in its register.

======= ============ ===== ========= ======================================================
Offset  Name         Bits  Reference Spacing
======= ============ ===== ========= ======================================================
0x100   T_RCD_RD     8     20        ACT to RD or RDA, same bank
0x104   T_RCD_WR     8     14        ACT to WR or WRA, same bank
0x108   T_RP         8     20        PRE to ACT or REFPB, same bank (PREA to any ACT)
0x10C   T_RAS        8     45        ACT to PRE, same bank
0x110   T_RC         8     65        ACT to ACT, same bank
0x114   T_RRD_S      8     6         ACT to ACT, different bank group
0x118   T_RRD_L      8     9         ACT to ACT, same bank group
0x11C   T_FAW        8     22        Window holding at most four ACT
0x120   T_CCD_S      8     2         Column to column, different bank group
0x124   T_CCD_L      8     4         Column to column, same bank group
0x128   T_RD2WR      8     16        RD to WR, any bank
0x12C   T_WR2RD_S    8     14        WR to RD, different bank group
0x130   T_WR2RD_L    8     21        WR to RD, same bank group
0x134   T_RD2PRE     8     6         RD to PRE, same bank
0x138   T_WR2PRE     8     32        WR to PRE, same bank
0x13C   T_RREFD      8     12        REFPB to REFPB or ACT, different bank
0x140   T_RFC_AB     12    504       REFAB to any command except a refresh-exempt NOP
0x144   T_RFC_PB     12    230       REFPB to ACT or REFPB, same bank
0x148   T_REFI       16    5616      Average refresh interval (all-bank), at least the
                                     refresh rule of section 8.3
0x14C   T_XP         8     11        PDX to any command
0x150   T_CKE        8     8         PDE to PDX, SRE to SRX minimum
0x154   T_XS         12    519       SRX to any command
0x158   T_CKESR      8     11        SRE to SRX minimum
0x15C   T_MOD        8     22        MRS to any non-MRS command
======= ============ ===== ========= ======================================================

T_REFI is judged against the refresh rule of section 8.3, which also takes
T_RAS, T_RD2PRE, T_WR2PRE, T_RP, T_RREFD, T_RFC_AB, T_RFC_PB, T_XP, T_CKE, T_XS
and T_MOD, so a change to any of them can make a COMMIT.TIMING refused.

The reference set is the team's own for an HBM-class device at a 1440 MHz DRAM
clock (0.694 ns). It gives a row cycle of 45 ns, activate-to-read of 13.9 ns,
a four-activate window of 15.3 ns, and all-bank refresh of 350 ns every 3.9 us.
An auto-precharge command counts as its column command followed by a PRE at the
first legal clock. The rules apply to every pair of commands, including pairs in
one cycle on the two lanes. A same-bank-group rule also applies to two commands
to one bank. PREA counts as a PRE to every bank. REFAB, MRS, PDE and SRE need
every bank closed and, as the later command of a pair, count as an REFPB to
every bank. SRE to SRX needs the larger of T_CKE and T_CKESR.

12.4 Channel control registers
------------------------------

The channel control registers apply to every channel.

======= ============ ====== ========= ==========================================================
Offset  Name         Access Reset     Fields
======= ============ ====== ========= ==========================================================
0x180   LATENCY      STATIC 0x0608    [4:0] RL (2 to 31), [12:8] WL (4 to 31), controller cycles
0x184   REFRESH      STATIC 0x00880   [0] MODE (0 all-bank, 1 per-bank, the committed
                                      timing set must meet its refresh rule, 8.3),
                                      [7:4] POSTPONE_MAX (1 to 8), [11:8] PULLIN_MAX
                                      (0 to 8)
0x188   IDLE_CLOSE   RW     16        [7:0] cycles before an idle open row is closed, 0 never
======= ============ ====== ========= ==========================================================

When WL > RL, T_WR2RD_S and T_WR2RD_L must be at least 4 x (WL - RL + 1) DRAM
clocks, so that the data of a RD is due after the data of every earlier WR has
been driven and a RD after a WR to its line returns the written data (section
5.1). Other sets are not supported, and the block does not refuse them.

12.5 Init registers
-------------------

The init registers are STATIC.

============= ================== ====== ===== =============================================
Offset        Name               Access Reset Fields
============= ================== ====== ===== =============================================
0x200         INIT_LEN           STATIC 0     [5:0] table entries to play (0 to 32)
0x204         INIT_TRAIN_TIMEOUT STATIC 0     [31:0] cycles, 0 waits forever
0x280 + 4i    INIT_ENTRY[i]      STATIC 0     [31:24] mode register, [23:16] value,
                                              [15:0] WAIT cycles after the MRS
============= ================== ====== ===== =============================================

12.6 Map, window and port registers
-----------------------------------

The map registers are MAP access. Tenant t uses offsets 0x400 + 0x20 t.

================ ================ ====== =========== =============================================
Offset           Name             Access Reset       Fields
================ ================ ====== =========== =============================================
0x300            MAP_COLUMN       MAP    0x3210      [4k+3:4k] offset bit of column bit k
0x304            MAP_CHANNEL      MAP    0x54        [4k+3:4k] offset bit of channel bit k
0x308            MAP_BANK_GROUP   MAP    0x76        [4k+3:4k] offset bit of bank group bit k
0x30C            MAP_BANK         MAP    0x98        [4k+3:4k] offset bit of bank bit k
0x310            MAP_CTRL         MAP    0           [0] XOR_EN
0x400 + 0x20t    WIN_BASE_LO      MAP    0           Window byte address [31:0]; bits [5:0] read 0
0x404 + 0x20t    WIN_BASE_HI      MAP    0           [7:0] window byte address [39:32]
0x408 + 0x20t    WIN_SIZE         MAP    0           [4:0] WIN_LOG2, lines as log2 (0 to 25)
0x40C + 0x20t    CONFINE          MAP    0           [1:0] CHANNEL_MASK, [5:4] CHANNEL_VALUE,
                                                     [11:8] BANK_MASK, [15:12] BANK_VALUE
0x410 + 0x20t    ROW_BASE         MAP    0           [14:0] first physical row
0x414 + 0x20t    WIN_CTRL         MAP    0           [0] ENABLE
0x600 + 4p       PORT_CFG         MAP    0           [2:0] TENANT_ID, [8] TENANT_SRC (1 AxUSER)
================ ================ ====== =========== =============================================

A window base that is not aligned to its size is illegal (PSLVERR) when
WIN_SIZE or WIN_BASE is written, checked against the other register's current
value. Bank bits in CONFINE are ``{bank_group, bank}``, bank group high.
PORT_CFG of a port that the build lacks (0x610 to 0x61C on ``stk_axi``) is
unmapped.

12.7 QoS registers
------------------

The QoS registers are SH. A write of 1 to COMMIT.QOS copies every one of them
into the active set (``stk_qos_cfg_t``) at the end of the cycle of the COMMIT
write, so the whole set changes together and is in force in every channel from
the next cycle. The scheduling-policy fields (section 8.6) are the exception:
each channel registers them once, so they are in force in its pickers from the
second cycle after the COMMIT write. Reads return the shadow. Tenant t uses the offsets given with
t below. The registers are listed below.

============= ============ ====== ========== ===============================================
Offset        Name         Access Reset      Fields
============= ============ ====== ========== ===============================================
0x700 + 4t    QUANTUM      SH     0x1        [7:0] lines added to the deficit per round
                                             (1 to 255)
0x720 + 4t    TOKEN_RATE   SH     0x400      [11:0] tokens per cycle in 1/256 line
                                             (0 to 4095)
0x740 + 4t    TOKEN_DEPTH  SH     0x100      [11:0] bucket depth in lines (1 to 4095)
0x760 + 4t    TENANT_QOS   SH     0x4001     [0] WORK_CONSERVING, [1] LATENCY_CLASS,
                                             [14:8] ENTRY_CAP, entries per channel (1 to 64)
0x780         STARVE_CAP   SH     0x400      [15:0] cycles a queue head may wait before it
                                             is served first (1 to 65535)
0x784         LC_RESERVE   SH     0          [6:0] channel-queue entries kept for the
                                             latency class (0 to 32)
0x788         AGE_CAP_LC   SH     0x40       [11:0] age cap of latency-class entries in
                                             cycles (1 to 4095)
0x78C         AGE_CAP_RD   SH     0x200      [11:0] age cap of reads in cycles (1 to 4095)
0x790         AGE_CAP_WR   SH     0x400      [11:0] age cap of writes in cycles (1 to 4095)
0x794         WR_BATCH     SH     0x80820    [6:0] HIGH, [14:8] LOW, [22:16] MIN_BATCH,
                                             entries and lines, LOW < HIGH <= 64,
                                             MIN_BATCH 1 to 64
0x798         LC_POLICY    SH     0x40020    [11:0] LC_WAIT cycles (1 to 4095),
                                             [19:16] LC_PASS_MAX
0x7A0 + 4t    PORT_CAP     SH     0x400080   [7:0] RD_SLOTS, response-buffer slots tenant t
                                             may hold in one port (1 to 128),
                                             [22:16] WR_LINES, write-buffer lines in one
                                             port (1 to 64)
============= ============ ====== ========== ===============================================

Offset 0x79C is unmapped. The fields map one to one onto ``stk_qos_cfg_t``
(``quantum``, ``token_rate``, ``token_depth``, ``work_conserving``,
``latency_class``, ``entry_cap``, ``starve_cap``, ``lc_reserve``,
``rd_slot_cap``, ``wr_line_cap``) and onto its ``sched`` member
(``age_cap_lc``, ``age_cap_rd``, ``age_cap_wr``, ``wr_high``, ``wr_low``,
``wr_min_batch``, ``lc_wait``, ``lc_pass_max``).

12.8 ECC registers
------------------

Channel c uses offsets 0x800 + 0x10 c for its mask and 0x880 + 0x10 c for its
counters. Counters saturate at 2^32 - 1 and are cleared by any write.

================ ================= ====== ===== ===============================================
Offset           Name              Access Reset Fields
================ ================= ====== ===== ===============================================
0x800 + 0x10c    ERASURE_MASK0     SH     0     Lanes 31 to 0
0x804 + 0x10c    ERASURE_MASK1     SH     0     Lanes 63 to 32
0x808 + 0x10c    ERASURE_MASK2     SH     0     [7:0] lanes 71 to 64
0x880 + 0x10c    CNT_CORRECTED     RW     0     Lines decoded as corrected
0x884 + 0x10c    CNT_UNCORRECTABLE RW     0     Lines decoded as uncorrectable
0x888 + 0x10c    CNT_POISON        RW     0     Lines decoded as poison
0x88C + 0x10c    CNT_PHY_ERROR     RW     0     Missing and unexpected read-valids
================ ================= ====== ===== ===============================================

Lanes 0 to 63 are data bytes 0 to 63 and lanes 64 to 71 are check bytes 0 to 7.
A line whose read-valid was missing is counted by CNT_PHY_ERROR alone (section
10).

12.9 Power and scrub registers
------------------------------

The power and scrub registers are live. A write takes effect in the cycle after
its access phase, except that each channel registers POWER_CTRL, PD_IDLE and
SR_IDLE once, so they take effect in the channel in the second cycle after the
access phase (a PDE or SRE can therefore still start in the first). IDLE_CLOSE
is registered in the same way. POWER_CTRL, PD_IDLE and SR_IDLE form ``stk_power_cfg_t``, and
SCRUB_CTRL, SCRUB_INTERVAL and SCRUB_RANGE form ``stk_scrub_cfg_t``. Channel c
uses the offsets given with c. The registers are listed below.

============= ============== ====== =========== ==========================================
Offset        Name           Access Reset       Fields
============= ============== ====== =========== ==========================================
0x900         POWER_CTRL     RW     0           [0] PD_EN, [1] SR_EN (automatic entry),
                                                [2] SR_REQ (self-refresh held while set)
0x904         PD_IDLE        RW     0x40        [15:0] idle cycles before power-down
                                                (1 or more)
0x908         SR_IDLE        RW     0x10000     [23:0] idle cycles before self-refresh
                                                (1 or more)
0x90C         POWER_STATUS   RO     0           [3:0] channel in power-down,
                                                [7:4] channel in self-refresh
0x920         SCRUB_CTRL     RW     0           [0] ENABLE
0x924         SCRUB_INTERVAL RW     0x1000      [23:0] cycles between scrub requests of
                                                one channel (1 or more)
0x928         SCRUB_RANGE    RW     0x7FFF0000  [14:0] ROW_FIRST, [30:16] ROW_LAST,
                                                ROW_FIRST <= ROW_LAST
0x930 + 4c    SCRUB_PASSES   RO     0           [31:0] completed passes of channel c over
                                                the whole range, saturating
============= ============== ====== =========== ==========================================

12.10 Error log and poison record registers
-------------------------------------------

The error log holds 32 entries. ELOG_ADDR and ELOG_INFO show the oldest entry
(the head) and read 0 while the log is empty. A write of 1 to ELOG_POP removes
the head at the end of its access phase, so the next transfer already reads the
next entry. ELOG_POP does nothing when the log is empty in its setup phase.
An entry counts for ELOG_POP from the cycle after it is taken, one cycle before
ELOG_STATUS shows it. The registers are listed below.

====== ============== ====== ===== ==================================================
Offset Name           Access Reset Fields
====== ============== ====== ===== ==================================================
0x940  ELOG_STATUS    RO     0     [5:0] entries held (0 to 32), [8] head valid
0x944  ELOG_ADDR      RO     0     Head: [14:0] row, [18:15] column, [20:19] bank,
                                   [22:21] bank group, [25:24] channel
0x948  ELOG_INFO      RO     0     Head: [1:0] class (0 clean, 1 corrected,
                                   2 uncorrectable, 3 poison), [2] read-valid missing,
                                   [3] scrub read, [4] found in the poison record,
                                   [11:8] errors, [15:12] erasures
0x94C  ELOG_POP       WO     -     [0] write 1 removes the head
0x950  ELOG_DROPS     RW     0     [31:0] error-log events dropped (section 9.2),
                                   saturating, any write clears it
0x960  POISON_STATUS  RO     0     [3:0] RECORD_COMPLETE per channel,
                                   [7:4] RECORD_OVERFLOW per channel, held until reset
0x964  POISON_CTRL    RW     0     [3:0] CLEAN per channel, reads 0 for a channel
                                   whose record has overflowed
====== ============== ====== ===== ==================================================

RECORD_COMPLETE of a channel reads 1 when its scrubber finished a whole pass
as section 9.3 requires, or when its CLEAN bit is set. Software sets CLEAN to
state that no line stored before the last reset will be read again, for example
after it has written every line it uses. A record overflow clears CLEAN and
keeps it clear until reset.

A COMMIT.ERASURE of a mask with exactly 8 lanes is refused whole with PSLVERR
while RECORD_COMPLETE of that channel is clear (section 12.1). At 8 erased
lanes the check bytes can no longer carry poison, so such a mask is accepted
only once the channel's poison record is known to hold every poisoned line.

12.11 Tenant counters and latency histograms
--------------------------------------------

Each tenant has a 48-bit count of lines read and one of lines written, counted
when the line is admitted into a channel queue (scrub lines are not counted),
and a read-latency histogram of 16 bins of 32 bits. A latency sample is the
number of cycles from acceptance of a read (AR or native request) to its last
data beat. Every count saturates at its largest value. No sample is dropped,
whatever the number of ports that complete a read in one cycle.

The counters count in live copies that software cannot read. A write to
CNT_CTRL with SNAPSHOT set copies every live count to the readable snapshot in
one cycle. The snapshot holds every event up to the cycle before the CNT_CTRL
access phase. With CLEAR also set, the live copies restart from zero, and the
events of the cycle of the access phase are the first of the new interval, so
no event is lost or counted twice. CLEAR without SNAPSHOT does nothing. Reads
return the snapshot, and the next APB access after the CNT_CTRL write already
reads the new snapshot.

A sample goes to the lowest bin i whose HIST_EDGE[i] is at or above it, and to
bin 15 when no edge is. The edges need not increase. A sample taken in the
cycle of a HIST_EDGE write is binned with the old edge. Tenant t and bin b use
the offsets given with them. The registers are listed below.

=================== ============ ====== ======== =========================================
Offset              Name         Access Reset    Fields
=================== ============ ====== ======== =========================================
0xA00 + 0x10t       RD_LINES_LO  RO     0        Snapshot of read lines, bits 31:0
0xA04 + 0x10t       RD_LINES_HI  RO     0        [15:0] snapshot of read lines, bits 47:32
0xA08 + 0x10t       WR_LINES_LO  RO     0        Snapshot of written lines, bits 31:0
0xA0C + 0x10t       WR_LINES_HI  RO     0        [15:0] snapshot of written lines,
                                                 bits 47:32
0xA80               CNT_CTRL     WO     -        [0] SNAPSHOT, [1] CLEAR (with SNAPSHOT)
0xA84 + 4i          HIST_EDGE    RW     24 + 8i  [15:0] inclusive upper bound of bin i in
                                                 cycles, i from 0 to 14
0xB00 + 0x40t + 4b  HIST         RO     0        Snapshot of bin b of tenant t
=================== ============ ====== ======== =========================================

13 Internal interfaces
======================

This section fixes the signals between units. Every unit is clocked by
``clk_i`` and reset by ``rst_ni``.

13.1 Admission
--------------

Each port presents one head per channel and tenant (``adm_valid_o[c][t]``,
``adm_req_o[c][t]`` of ``stk_chan_req_t``, with ``tenant`` equal to t). The
channel's arbiter (``stk_qos``) grants at most one head per cycle
(``adm_grant_i[c]``, one-hot over the tenants, back to the port), and only while
the channel can enqueue (``enq_ready``). The grant is combinational in the
cycle, the port pops the head at the clock edge, and the channel enqueues the
request at the same edge. A port presents at most one write per cycle across
all its channels and tenants. It reads its write buffer at that write's index
every cycle, so the line and strobes (``stk_wdata_t``) are on ``wdata_o`` in the
following cycle. The core steers them to the granting channel, which writes them
into its write buffer at the entry taken by the enqueue, exactly one cycle after
the enqueue.

The scrubber presents one request per channel (``scrub_valid_o[c]``,
``scrub_req_o[c]`` with ``scrub``, ``write`` and ``partial`` set) and is granted
by ``scrub_grant_i[c]``. A scrub request has no line, so the core gives the
channel zero data and zero strobes in the cycle after its enqueue.

The scheduler gives the arbiter its entries per tenant (``tenant_count_o``) and
its free entries (``free_count_o``). Both are registers that include the
enqueue of the cycle in which they are written. The buckets (``stk_qos_tokens``,
one in ``stk_core``) take the granted tenant of every channel (``charge_o``) and
return a registered has-tokens vector to every channel.

13.2 Channel response
---------------------

The channel response buffer keeps one queue per destination port. It shows
``rsp_avail_o[p]`` for every port that holds a line in the next cycle, after
the take and the push of this cycle. Each cycle the crossbar in ``stk_core``
computes from these a round-robin matching that takes at most one line from
each channel and gives at most one line to each port, and registers it as the
takes of the next cycle (``rsp_take_i``, ``rsp_take_port_i``). A line pushed in
cycle t can be taken in cycle t+1. The taken line leaves the channel one cycle later
(``rsp_valid_o``, ``rsp_o`` of ``stk_line_rsp_t``) and is written into the port
response buffer at its slot (``rsp_valid_i``, ``rsp_i`` on the port). The
channel returns one read credit to its scheduler per line taken.

13.3 Scheduler and timing checker
---------------------------------

``stk_bank`` holds the timers. In each cycle it publishes, for every bank and
every command kind, whether the command is legal in some slot of this cycle and
the earliest such slot (``ready_now``). It also publishes whether the command
would be legal in some slot of the next cycle if no further command were issued
in this one (``ready_next``). Both are computed from registered state that
includes every command issued before this cycle. The scheduler reports the
commands it issues (``row_cmd``, ``col_cmd``, each with its slot) in the same
cycle.

The row picker chooses from ``ready_next`` and registers its choice. In the
next cycle the registered command issues at the slot given by ``ready_now``,
or is dropped if it is no longer legal (a column command of the previous cycle
may have moved it) or if its bank has changed state since the choice (an RDA
of the previous cycle closed it), and is chosen again later. The column picker skips the bank
of the registered row command when it is a PRE or REFPB, and every bank when it
is a PREA or REFAB.

``ready_now`` and ``ready_next`` leave ``stk_bank`` after a short merge of
registered values. Each timer register is viewed one cycle ahead, so its
readiness for the next cycle is registered beside it. The commands issued in
the previous cycle are registered with their spacings already chosen for their
slot, and their effect is merged in exactly: a command at slot ``s`` with
spacing ``t`` to a later command makes that command legal in the following
cycle from slot ``s + t - 4`` when this is below 4, and not legal in it
otherwise, and for ``ready_next`` from slot ``s + t - 8`` in the same way. The
spacings that apply are the following.

================= ================================= ==============================
Previous command  Readiness moved                   Spacing
================= ================================= ==============================
RD                RD of the same group, other group T_CCD_L, T_CCD_S
RD                WR of the same group, other group max(T_CCD_L, T_RD2WR),
                                                    max(T_CCD_S, T_RD2WR)
WR                WR of the same group, other group T_CCD_L, T_CCD_S
WR                RD of the same group, other group max(T_CCD_L, T_WR2RD_L),
                                                    max(T_CCD_S, T_WR2RD_S)
RD, WR            PRE of its bank, PREA             T_RD2PRE, T_WR2PRE
RDA, WRA          ACT and REFPB of its bank, REFAB, hidden PRE + T_RP
                  MRS, PDE, SRE
ACT               ACT of the same bank, the same    T_RC, T_RRD_L, T_RRD_S
                  group, another group
ACT               RD, WR, PRE of its bank, PREA     T_RCD_RD, T_RCD_WR, T_RAS
PRE, PREA         ACT and REFPB of its banks,       T_RP
                  REFAB, MRS, PDE, SRE
REFPB             ACT and REFPB of its bank, of     T_RFC_PB, T_RREFD
                  another bank
REFAB, PDX, SRX   every command                     T_RFC_AB, T_XP, T_XS
MRS               every command but MRS             T_MOD
PDE, SRE          PDX, SRX                          T_CKE, max(T_CKE, T_CKESR)
================= ================================= ==============================

The four-activate window is registered with the ACT of the previous cycle
already shifted in. Readiness is therefore never later than the timing allows
and never earlier, so column commands to different banks issue in consecutive
cycles at their earliest slots.

13.4 Scheduler, write buffer and read return
--------------------------------------------

At a WR or WRA, the scheduler tells ``stk_rmw`` the entry and, for an RMW, its
old-data slot (``wr_issue``). ``stk_rmw`` reads the write buffer and the old
data, merges them, encodes the line (poisoned where required) and drives it on
``phy_wdata_o`` exactly WL cycles after the command. It frees the entry's write
buffer line (``wbuf_free``) and the old-data slot (``rmw_free``) once they have
been read, and only then may the scheduler reuse them.

At an RD or RDA, the scheduler pushes a ``stk_rd_tag_t`` into its read-return
FIFO. The tag is popped exactly RL cycles later on the delayed issue strobe,
never on the PHY's read-valid, and travels with the codeword through the
decoder. A host line then goes to the channel response buffer. An RMW line goes
to the RMW old-data buffer, and the scheduler is told (``rmw_done``) that the
entry can issue its write.
