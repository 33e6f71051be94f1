.. ============================================================================
.. interface.rst
.. Stikine-HBMC interface specification
.. ============================================================================

##################################
Stikine-HBMC Interface Specification
##################################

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

Once out of reset the APB slave has no wait states. PREADY is high in every
access phase, a write takes effect at the end of its access phase, and PRDATA
is valid in the access phase. PSTRB is ignored and a write always writes the
whole register.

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
``stk_nat_rsp_t`` output. A request is one line. It carries the line address,
a tag, a tenant, and for a write the data and byte strobes, in one transfer.
Flow control is by credits, described in section 6.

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

The controller never drives two column commands whose data would meet on the bus
in one cycle, because it issues at most one column command per cycle.

If read-valid is low in the cycle where a line is expected, that line is
returned poisoned (section 9) and the missing read-valid is recorded. A read-valid
in a cycle where no line is expected is dropped and recorded. Both events set
PHY_ERROR status (section 11).

2.5 Training handshake
----------------------

``phy_init_req_o`` rises when software starts init and stays high until
``phy_init_done_i`` or ``phy_init_error_i`` is seen high for one cycle, or until
the training time-out (INIT_TRAIN_TIMEOUT) expires. Done leads to the
mode-register sequence, and error or time-out leads to INIT_FAIL.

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
* two enabled tenants share a cell (a channel and a bank that both may use) and
  their row ranges overlap.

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
requires. A burst is split into line requests in address order. Beats of one
burst that fall in the same line form one line request. A FIXED burst repeats
one address, so its beats form one line request per beat for reads, and for
writes the beats merge into one line in beat order (a later beat's bytes win).

Every line request is checked against the tenant window on its own. A read line
outside the window is answered DECERR on each of its beats, with no memory
access. A write with any line outside the window is answered DECERR, and its
lines inside the window are written.

4.2 Acceptance and buffers
--------------------------

A read is accepted on AR when a read transaction tracker is free. Its lines
take response-buffer slots (128 per port) at burst split, in acceptance order,
and the splitter stalls while no slot is free. A line enters the virtual output
queue of its channel only with its slot, so a returning line always has a place
to land.

A write is accepted on AW when a write tracker is free. W beats are accepted
while the port write buffer (64 lines) has room. A write line enters its
channel's virtual output queue only once its data is complete, so a write whose
W beats lag never blocks reads.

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

R beats of one ID are returned in AR order. Different IDs may complete out of
order. The beats of one transaction are returned contiguously and are not
interleaved with another transaction's beats. RRESP is per beat: OKAY, SLVERR
for a line that was uncorrectable, poisoned or missing its read-valid, and
DECERR for a line outside the window.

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
                                             port to one channel are admitted in port order.
Same line from two ports                     Order of admission decides, and the order between
                                             ports is free. A read sees exactly the
                                             admitted writes older than it.
Partial write (RMW) vs host write            The RMW holds its dependents until its write has
                                             issued, so the pair is atomic in admission order.
Partial write to an uncorrectable line       The merged line is stored poisoned. BRESP OKAY.
                                             A later read returns SLVERR.
Scrub write-back vs host write, same line    A scrub counts as a writer in the dependency rule
                                             until its decoder result. A host write admitted
                                             after it waits, so the scrub never writes back
                                             over newer data. A scrub admitted after a host
                                             write reads that write's data. A scrub that does
                                             not write back releases its dependents at its
                                             decoder result. (The scrubber is not built yet.)
Refresh vs traffic                           Refresh waits for open rows to close. At the
                                             postponement limit new activates and column
                                             commands to the affected banks stop until it issues.
Timing commit vs traffic                     Applied at the channel's next safe point
                                             (section 7.4). No command uses a mix of old and
                                             new values.
Erasure commit vs reads                      Each line is decoded wholly with the old or wholly
                                             with the new mask. No line in flight changes mask.
Map or window write with traffic             Refused with PSLVERR unless no request is
                                             outstanding in the block.
============================================ ====================================================

6 Native behaviour
==================

A native port grants request credits with ``rd_credit`` and ``wr_credit``
pulses, one credit each. After reset it grants 128 read and 64 write credits,
one per cycle each, once init has completed. A credit returns when the response
of a request using it has been delivered. A request may be sent only against a
credit of its kind. Responses are sent only against response credits granted by
the fabric (``rsp_credit`` pulses). The fabric must grant at least one response
credit before any response can be delivered. Read responses return in
completion order with their tag and status (``NAT_OK``, ``NAT_POISON``,
``NAT_DECERR``). A write response returns with its tag once the line has been
admitted into its channel queue. Write data is given whole in the request. A
write with fewer than 64 strobe bits set is a partial write.

7 Channel operation
===================

7.1 Queue and pickers
---------------------

Each channel holds 64 entries of reads, writes and partial-write RMWs. Two
pickers run every cycle. The column picker issues at most one RD, RDA, WR or WRA
among entries whose bank is open on their row and whose timing is met in some
slot of the cycle. Its order is row hits of the oldest first. The row picker
issues at most one ACT, PRE, PREA, REFAB, REFPB or MRS. It chooses its command
one cycle ahead, and the column picker skips any bank that the row command of
the cycle precharges or refreshes. A column command carries auto-precharge when
no other queued entry hits the same row. A row left open with no queued hit is
closed after IDLE_CLOSE cycles (0 disables the timeout).

An entry keeps its row open against an older entry that needs another row of
the bank only while it can issue, that is, while it has no outstanding
dependency and, for an RMW read, an old-data slot is free. Without this rule an
RMW holding the last old-data slot and waiting for its row, and an RMW read
waiting for that slot on the open row, wait for each other forever. An RMW or
scrub read never carries auto-precharge.

A read issues only when the channel response buffer (or for an RMW the RMW
buffer) has room for its line, so the fixed-latency read path never overflows.

7.2 Partial writes
------------------

A write with fewer than 64 strobe bits set is an RMW. It issues a read, waits
for the corrected line from the decoder, merges its bytes over it and issues a
full write of the merged line. When the old line decoded as uncorrectable or
poison, or its read-valid was missing, the merged line is stored poisoned. The
RMW keeps every entry that depends on it blocked until its write has issued.

7.3 Refresh
-----------

Refresh credit is counted every T_REFI. Refresh is deferred while the channel has
work, up to REF_POSTPONE_MAX owed refreshes, and is pulled in when the channel is
idle, up to REF_PULLIN_MAX refreshes ahead. At the postponement limit refresh is
urgent. New activates to the affected banks are blocked from the cycle the
request turns urgent and new column commands from the cycle after, open rows are
closed and the refresh issues. The number of owed refreshes
(T_REFI periods elapsed since init completed, minus refreshes issued) never
exceeds REF_POSTPONE_MAX + 1.

7.4 Timing commit
-----------------

Writes to timing registers go to shadow copies. A write of 1 to COMMIT.TIMING
requests a commit, and STATUS.TIMING_PENDING stays set until every channel has
applied it. A channel applies the commit at its next safe point: the pickers
stop, every timer runs out, the shadow is copied in one cycle, and then every
timer restarts from its new value as if every command had just been issued to
every bank, at slot 0 of the cycle after the copy. So the first command of each kind after a commit waits the full new
spacing, which holds for a lengthened timing as well as a shortened one. Refresh
credit keeps counting through the drain. RL, WL and the mode-register table are
static and can be written only before init starts.

8 ECC
=====

Lines are protected by a shortened RS(72,64) code over GF(2^8). The code, the
byte order of the 576-bit codeword, the decoder status and the poison pattern
are specified in the ECC section (ecc.rst). Each channel has a 72-bit erasure
mask (ERASURE_MASK), applied by COMMIT.ERASURE. A commit of a mask with more than
8 bits set is refused with PSLVERR and the active mask is unchanged. A commit
made while the decoder is still computing the previous mask is held and applied
when that computation ends, and a newer commit replaces a held one.
STATUS.ERASURE_PENDING covers both. The decoder
adds a fixed latency of at most 12 cycles and keeps response order.

9 Errors
========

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
Static register written at the wrong time  PSLVERR, register unchanged
========================================== =================================================

10 Reset and init
=================

While ``rst_ni`` is low, and after it until init has completed, no host port
accepts a transfer (AXI ready low, no native credits). Reset clears every queue,
buffer state and register to its reset value, and the PHY must be trained
again. Memory contents are whatever the stack holds. The block leaves reset two
cycles after ``rst_ni`` rises. An APB access started before that, including one
in the first cycle after ``rst_ni`` rises, is held with PREADY low and completes
in the first cycle out of reset.

Init runs as follows:

1. Software programs the timing, map, window and table registers.
2. Software writes CTRL.INIT_START. STATUS.INIT_BUSY is set.
3. ``phy_init_req_o`` is raised and training runs (section 2.5).
4. The mode-register table is played on the row lane of every channel. Each
   entry sends one MRS and then waits WAIT cycles.
5. STATUS.INIT_DONE is set, the channels start refresh and the ports open.

The host ports accept requests from the first cycle in which STATUS.INIT_DONE is
set and STATUS.MAP_CONFLICT is clear.

11 Registers
============

11.1 Conventions
----------------

Registers are 32 bits wide at 4-byte aligned offsets. The access types are RW
(read and write), RO (read only, writes give PSLVERR), W1C (write 1 to clear),
WO (reads return 0) and SH (shadowed, reads return the shadow). Static
registers (STATIC) can be written only while STATUS.INIT_BUSY and
STATUS.INIT_DONE are both clear. Map registers (MAP) can be written only while
no request is outstanding in the block. A write of zero to a timing register is
illegal.

PREADY is low while the block is in reset and high in every access phase
after it. Offsets with PADDR[1:0] not zero or at or above 0x1000 are unmapped.
Reserved bits read 0 and writes to them are ignored. Legality is judged on the
field value alone, so a value whose field bits are all zero is a write of zero.
A COMMIT write is refused whole when any channel it names has a mask of more
than 8 lanes, or when it sets TIMING while STATUS.INIT_BUSY is set. A write to CTRL.INIT_START while INIT_BUSY or INIT_DONE is set is
accepted and does nothing. A counter written in the cycle of an event is
cleared and then counts the event.

11.2 Global registers
---------------------

The global registers are listed below.

======= ================ ====== =========== =======================================================
Offset  Name             Access Reset       Fields
======= ================ ====== =========== =======================================================
0x000   ID               RO     0x53544B01  Block identifier and version
0x004   CONFIG           RO     build       [3:0] ports, [7:4] channels, [11:8] tenants
0x008   CTRL             RW     0           [0] INIT_START (write 1 starts init, reads 0)
0x00C   COMMIT           WO     0           [0] TIMING, [1] QOS, [7:4] ERASURE per channel
0x010   STATUS           RO     0           [0] INIT_DONE, [1] INIT_BUSY, [2] INIT_FAIL,
                                            [3] TIMING_PENDING, [7:4] ERASURE_PENDING,
                                            [11:8] ERASURE_FULL, [12] MAP_CONFLICT,
                                            [13] IDLE (no request outstanding)
0x014   IRQ_STATUS       W1C    0           [0] UNCORRECTABLE, [1] POISON, [4] PHY_ERROR,
                                            [5] INIT_FAIL, [6] ERASURE_FULL
0x018   IRQ_ENABLE       RW     0           Same bits as IRQ_STATUS
0x01C   PHY_ERROR        W1C    0           [3:0] read-valid missing per channel,
                                            [7:4] read-valid with no read expected
======= ================ ====== =========== =======================================================

``irq_o`` is the OR of IRQ_STATUS AND IRQ_ENABLE. A status bit is set by its
event and stays set until cleared.

11.3 Timing registers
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
0x148   T_REFI       16    5616      Average refresh interval (all-bank)
0x14C   T_XP         8     11        PDX to any command
0x150   T_CKE        8     8         PDE to PDX, SRE to SRX minimum
0x154   T_XS         12    519       SRX to any command
0x158   T_CKESR      8     11        SRE to SRX minimum
0x15C   T_MOD        8     22        MRS to any non-MRS command
======= ============ ===== ========= ======================================================

The reference set is the team's own for an HBM-class device at a 1440 MHz DRAM
clock (0.694 ns). It gives a row cycle of 45 ns, activate-to-read of 13.9 ns,
a four-activate window of 15.3 ns, and all-bank refresh of 350 ns every 3.9 us.
An auto-precharge command counts as its column command followed by a PRE at the
first legal clock. The rules apply to every pair of commands, including pairs in
one cycle on the two lanes. A same-bank-group rule also applies to two commands
to one bank. PREA counts as a PRE to every bank. REFAB, MRS, PDE and SRE need
every bank closed and, as the later command of a pair, count as an REFPB to
every bank. SRE to SRX needs the larger of T_CKE and T_CKESR.

11.4 Channel control registers
------------------------------

The channel control registers apply to every channel.

======= ============ ====== ========= ==========================================================
Offset  Name         Access Reset     Fields
======= ============ ====== ========= ==========================================================
0x180   LATENCY      STATIC 0x0608    [4:0] RL (2 to 31), [12:8] WL (4 to 31), controller cycles
0x184   REFRESH      STATIC 0x00880   [0] MODE (0 all-bank, 1 per-bank), [7:4] POSTPONE_MAX
                                      (1 to 8), [11:8] PULLIN_MAX (0 to 8)
0x188   IDLE_CLOSE   RW     16        [7:0] cycles before an idle open row is closed, 0 never
======= ============ ====== ========= ==========================================================

11.5 Init registers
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

11.6 Map, window and port registers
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

11.7 QoS registers
------------------

The QoS registers are SH and are applied together in one cycle in every channel
by COMMIT.QOS.

============= ============ ====== ====== =====================================================
Offset        Name         Access Reset  Fields
============= ============ ====== ====== =====================================================
0x700 + 4t    QUANTUM[t]   SH     1      [7:0] lines added to tenant t's deficit per round
                                         (1 to 255)
============= ============ ====== ====== =====================================================

11.8 ECC registers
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

12 Internal interfaces
======================

This section fixes the signals between units. Every unit is clocked by
``clk_i`` and reset by ``rst_ni``.

12.1 Admission
--------------

Each port presents one head per channel (``adm_valid_o[c]``, ``adm_req_o[c]`` of
``stk_chan_req_t``). The channel's arbiter (``stk_qos``) grants at most one
head per cycle (``adm_grant_i[c]`` back to the port), and only while the
channel has a free entry (``enq_ready``). The grant is combinational in the
cycle, the port pops the head at the clock edge, and the channel enqueues the
request at the same edge. A port presents a write to at most one channel per
cycle. It reads its write buffer at that write's index every cycle, so the
line and strobes (``stk_wdata_t``) are on ``wdata_o`` in the following cycle.
The core steers them to the granting channel, which writes them into its write
buffer at the entry taken by the enqueue, exactly one cycle after the enqueue.

12.2 Channel response
---------------------

The channel response buffer keeps one queue per destination port. It shows
``rsp_avail_o[p]`` for every port with a line queued. Each cycle the crossbar in
``stk_core`` computes a round-robin matching that takes at most one line from
each channel and gives at most one line to each port (``rsp_take_i``,
``rsp_take_port_i``). The taken line leaves the channel one cycle later
(``rsp_valid_o``, ``rsp_o`` of ``stk_line_rsp_t``) and is written into the port
response buffer at its slot (``rsp_valid_i``, ``rsp_i`` on the port). The
channel returns one read credit to its scheduler per line taken.

12.3 Scheduler and timing checker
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

12.4 Scheduler, write buffer and read return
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
