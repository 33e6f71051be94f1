.. ============================================================================
.. rfm.rst
.. Row-hammer refresh-management unit datasheet
.. ============================================================================

##############################################
Stikine-HBMC Refresh-Management Unit (stk_rfm)
##############################################

1 Design
========

``stk_rfm`` keeps an HBM-class stack inside its refresh-management protocol and
bounds the disturbance of every victim row, whichever tenant hammers. It watches
the row-lane commands of every pseudo-channel and asks the channel, per bank,
for the mitigations that the counts call for. It does two things per channel.

The rolling activation count (RAA) is kept per bank as the stack keeps it. It
rises by one with every ACT and falls with refresh and RFM. From RAA_IMT the
unit asks for an RFM of the bank, and at RAA_MMT the bank is held, which means
that the channel must issue no ACT to it. The stack refuses an ACT that takes
its count past its own limit, so the hold keeps the channel legal. RFM lets the
stack refresh rows of its own choice.

Aggressor tracking counts the ACTs of each row in a space-saving table of ``N``
entries per bank (``CFG.rfm_track_entries``, 8 in the shipped configurations).
When the ACTs counted to a row since its last directed refresh, or since it
entered the table, reach TRACK_THRESHOLD, the unit asks for a DRFM of the bank
with that row, which refreshes the rows within the blast radius of it.
TRACK_SLACK ACTs later the bank is held until the DRFM issues. The table of a
bank is cleared once per tracking window. CTRL.ENABLE turns the tracker's
requests and hold on and off. The RAA requests and hold are always on, because
the stack refuses an ACT past its limit whether or not the tracker runs.

The unit never acknowledges a request or waits for one. Its outputs are levels
that the channel reads, and a request ends when the unit observes the command
it names. The unit therefore works beside any controller that issues what it
asks for. It also never throttles a tenant by itself. It counts per tenant the
ACTs and the mitigations they caused, and raises an interrupt when a tenant
passes its DRFM limit, so that software can lower that tenant's token rate.

.. code-block:: text

    obs_i[c] ──┬── stk_rfm_raa   16 counters, RFM and hold flags ──┐
               │                                                   ├── request and hold ── req_o[c], hold_o[c]
               └── stk_rfm_track table RAM, update stage, summary ─┘
                                 (one stk_rfm_chan per channel)
    APB ── stk_rfm_regs ── registers, refused writes, read mux ── irq_o
           stk_rfm_cnt  ── tenant counts, snapshot, DRFM limit

The modules are listed below.

================== ====================================================================
Module             Contents
================== ====================================================================
``stk_rfm``        Top: channels, registers and tenant counts
``stk_rfm_chan``   One channel: RAA counters, tracker, request and hold registers
``stk_rfm_raa``    RAA counters of the banks of one channel with their flags
``stk_rfm_track``  Table RAM, update stage with forwarding, clears and bank summary
``stk_rfm_regs``   APB slave, registers, legality checks, status and interrupt
``stk_rfm_cnt``    Per-tenant counts with snapshot and clear, DRFM limit status
``stk_rfm_pkg``    Widths, register struct, events and offsets
================== ====================================================================

1.1 Clock and reset
-------------------

The unit runs on the controller clock ``clk_i`` (360 MHz) and has one
asynchronous active-low reset ``rst_ni``, whose release must be synchronous to
``clk_i``. Inside the controller the reset comes from the block's own
synchronizer. A design that uses the unit alone places ``stk_rst_sync`` in
front of it. Reset clears every count, every table and every register to its
reset value. PREADY is low while ``rst_ni`` is low and in the first cycle after
it rises, and the observe inputs are ignored in those cycles.

1.2 Configuration
-----------------

The unit takes the controller's configuration struct. The fields it reads are
listed below.

========================= ======= ===================================================
Field                     Shipped Use
========================= ======= ===================================================
``num_channels``          4       Channels, one observe input and one request set each
``num_bank_groups``       4       Banks per channel, with ``banks_per_group``
``banks_per_group``       4       Bank index is bank group times 4 plus bank
``row_bits``              15      Rows per bank, R = 2^row_bits
``num_tenants``           8       Tenant counts
``rfm_track_entries``     8       Table entries per bank, N
``rfm_en``                0       Set in a build that instantiates the unit
========================= ======= ===================================================

The unit supports up to 4 channels, exactly 16 banks per channel, up to 8
tenants and 2 to 255 table entries, because the register map is laid out for
them. An elaboration assertion checks these ranges.

2 Ports
=======

The ports of ``stk_rfm`` are listed below. ``C`` is ``CFG.num_channels`` and
``B`` is the number of banks per channel (16).

================= === ================ ====================================================
Port              Dir Type             Meaning
================= === ================ ====================================================
``clk_i``         in  logic            Clock
``rst_ni``        in  logic            Reset, active low
``apb_req_i``     in  ``apb_req_t``    APB4 request (``stk_apb_req_t``)
``apb_rsp_o``     out ``apb_rsp_t``    APB4 response (``stk_apb_rsp_t``)
``irq_o``         out logic            Interrupt, a level
``obs_i``         in  ``obs_t [C]``    Row-lane command of each channel (``stk_rfm_obs_t``)
``req_o``         out ``req_t [C][B]`` Mitigation asked of each bank (``stk_rfm_req_t``)
``hold_o``        out ``logic [C][B]`` Bank held, no ACT may issue
``radius_o``      out ``logic [1:0]``  BLAST_RADIUS, for the stack's DRFM setting
``window_log2_o`` out ``logic [3:0]``  TRACK_WINDOW.LOG2, for the stack's refresh order
================= === ================ ====================================================

The type parameters are ``obs_t``, ``req_t``, ``apb_req_t`` and ``apb_rsp_t``,
with the ``stk_pkg`` types as defaults, and ``CFG`` is the configuration.

2.1 Observe input
-----------------

``obs_i[c]`` carries every row-lane command of channel ``c`` in the cycle in
which the channel issues it, which is the cycle in which its timing checker
sees it, not the cycle at the PHY register. ``cmd`` is the channel's
``stk_row_cmd_t`` and ``tenant`` is the tenant of the queue entry that caused an
ACT. The commands that the unit acts on are listed below. Every other opcode,
and every cycle with ``cmd.valid`` low, changes nothing.

========== =========================================== =========================================
Opcode     Fields read                                 Effect
========== =========================================== =========================================
ACT        bank_group, bank, addr (row), tenant        RAA + 1, table update, tenant ACT count
REFAB      none                                        Every bank: RAA - RAA_REF_DEC, one refresh
REFPB      bank_group, bank                            RAA - RAA_REF_DEC, one refresh of the bank
RFM        bank_group, bank                            RAA - RAA_RFM_DEC
DRFM       bank_group, bank, addr (row)                Table: the row's progress set to 0
========== =========================================== =========================================

2.2 Request and hold
--------------------

``req_o[c][b]`` is registered. ``kind`` is RFM_REQ_NONE, RFM_REQ_RFM or
RFM_REQ_DRFM, and ``row`` is the row of a DRFM (0 otherwise). ``hold_o[c][b]``
is registered. While it is high, no ACT to the bank may issue in the cycles
that follow, so an ACT may still issue in the first cycle in which it is high
(section 9). The bank index ``b`` is bank_group x banks_per_group + bank. A
held bank shows a request whose command lowers what holds it, or one that
ends first, except in the cycle after a DRFM to the bank, in which it may show
none (section 3.3).

3 Operation
===========

3.1 Rolling activation count
----------------------------

Each bank has a 16-bit count. An ACT adds one, and the count saturates at
65,535 instead of wrapping. REFAB lowers every bank's count by RAA_REF_DEC,
REFPB lowers its bank's count by RAA_REF_DEC, and RFM lowers its bank's count
by RAA_RFM_DEC. No count goes below zero. The count in cycle ``t`` is written
RAA(t) and includes the command of cycle ``t``.

An RFM is wanted while RAA >= RAA_IMT, and the bank is held by its count while
RAA >= RAA_MMT. Both are levels on the count, so a command that leaves the
count at or above a level leaves the want or the hold in place. The ACT that
takes a count from below RAA_IMT to RAA_IMT or above, with RAA_IMT as it stands
in the cycle of the ACT, is the RFM trigger of its tenant. RAA_REF_DEC and
RAA_RFM_DEC must equal the decrements of the stack itself, and RAA_MMT must not
exceed the stack's limit, RAA_STACK_LIMIT (1,024, a constant of
``stk_rfm_pkg``).

3.2 Aggressor tracking
----------------------

The table of a bank has N entries, numbered from 0. An entry holds a valid
bit, a row, an estimate ``e`` (22 bits) and a progress ``p`` (17 bits), the
number of ACTs counted to the entry since its row's last DRFM or since it
entered the table. An ACT to row ``r`` updates the table as follows.

1. If a valid entry holds ``r``, its ``e`` and ``p`` rise by one.
2. Otherwise, if an entry is free, the lowest-numbered free entry takes ``r``
   with ``e = 1`` and ``p = 1``.
3. Otherwise the entry with the smallest ``e`` (the lowest-numbered among
   equals) takes ``r`` with ``e`` raised by one and ``p = 1``.

``e`` saturates at 2^22 - 1 and ``p`` at 2^17 - 1. An estimate is never
lowered. Summed over a full table the estimates equal the ACTs counted since
the table was last cleared, so the smallest estimate is at most that number
divided by N, and a row that is not in the table has had at most the smallest
estimate of ACTs since the clear. Step 3 starts the new row's progress at one
instead of at its estimate. Its ACTs before it entered are covered by the
smallest estimate in the bound of section 5, and the table never credits a row
with a DRFM it did not get.

A DRFM of row ``r`` sets ``p`` of the entry that holds ``r`` to zero and leaves
``e`` as it is. A DRFM of a row that is not in the table changes nothing.

Every bank counts its refreshes (REFAB, and REFPB of the bank) from zero. A
refresh that finds the count at 2^TRACK_WINDOW.LOG2 - 1 completes the window.
It clears the bank's table and sets the count back to zero. The clear wins over
a table update of an earlier command that is still in flight. A write of
TRACK_WINDOW restarts every window in the cycle after its access phase. In that
cycle every table is cleared, again winning over the update in flight, and
every refresh count is set to zero, so a refresh observed in that cycle is the
first of the new window.

The bank's summary is the largest ``p`` of its valid entries (0 for an empty
table) and the row of the lowest-numbered entry with that ``p``. A DRFM is
wanted while the largest ``p`` is at or above TRACK_THRESHOLD, and the bank is
held by its table while it is at or above TRACK_THRESHOLD + TRACK_SLACK. The
ACT whose update takes its row's ``p`` from below TRACK_THRESHOLD to
TRACK_THRESHOLD or above is the DRFM trigger of its tenant. A row that enters
the table counts as having had ``p = 0`` before, whatever the entry it replaces
held, so only a TRACK_THRESHOLD of 1 makes an entering row a trigger. The
trigger is judged with TRACK_THRESHOLD as it stands in the cycle after the ACT,
in which the update is made. The summary after
the commands up to cycle ``t`` is written P(t) and ROW(t).

3.3 Requests and hold
---------------------

In cycle ``t`` the unit forms for each bank a candidate, the first that applies
of the list below, with the registers as they stand in cycle ``t``.

1. None, if the command of cycle t is a DRFM to the bank, because the summary
   does not yet show that DRFM.
2. RFM, if RAA(t) >= RAA_MMT.
3. DRFM of ROW(t-1), if ENABLE and P(t-1) >= TRACK_THRESHOLD + TRACK_SLACK.
4. RFM, if RAA(t) >= RAA_IMT.
5. DRFM of ROW(t-1), if ENABLE and P(t-1) >= TRACK_THRESHOLD.
6. None.

A request, once shown, stays exactly as it is until the unit observes the
command it names: an RFM to the bank for an RFM request, or a DRFM to the bank
with the same row for a DRFM request. A command of another kind or row leaves
it in place. A DRFM request is also withdrawn while ENABLE is clear. In the
cycle after the naming command is observed, in the cycle after a cycle in which
no request is shown, and in the cycle after a DRFM request meets ENABLE clear,
``req_o`` takes the candidate. A request whose cause has gone (a refresh that
lowered the count, a table clear) stays until its command issues. Such a
command is harmless, and keeping the request stable lets the channel choose its
command a cycle ahead.

The registered outputs of cycle ``t + 1`` are therefore these.

============== =====================================================================
Output         Value in cycle t + 1
============== =====================================================================
``hold_o``     RAA(t) >= RAA_MMT, or ENABLE and P(t-1) >= TRACK_THRESHOLD +
               TRACK_SLACK
``req_o``      ``req_o`` of cycle t if it is not none, the command of cycle t does
               not name it, and it is not a DRFM request with ENABLE clear. The
               candidate of cycle t in every other case
============== =====================================================================

The count part of the hold follows an ACT in the next cycle and the table part
two cycles after it. A register write takes effect in the cycle after its
access phase, so an output that depends on it changes one cycle later.

With CTRL.ENABLE clear, the unit keeps counting, tracking and counting
tenants, and its RAA requests and hold work as before, but the table asks for
no DRFM and holds no bank. Set again, the tracker shows the state it has kept.

3.4 Tenant counts
-----------------

Each tenant has three 32-bit counts: its ACTs, its RFM triggers and its DRFM
triggers. Every count saturates at its largest value. An ACT and its RFM
trigger count in the cycle of the ACT, and a DRFM trigger counts in the cycle
after it. Up to one event of each kind per channel can count in one cycle, and
none is dropped.

The counts count in live copies. A write to CNT_CTRL with SNAPSHOT set copies
every live count to the readable snapshot. The snapshot holds every event
counted before the cycle of the CNT_CTRL access phase. With CLEAR also set, the
live copies restart from zero, and the events counted in the cycle of the
access phase are the first of the new interval, so no event is lost or counted
twice. CLEAR without SNAPSHOT does nothing.

A DRFM trigger of tenant ``i`` whose live DRFM count, with the trigger, is above
DRFM_LIMIT[i] sets TENANT_STATUS[i] and IRQ_STATUS.TENANT_LIMIT. The live
count with the trigger is the count at the end of the trigger's cycle, which in
the cycle of a CNT_CTRL access with CLEAR is the number of the tenant's
triggers in that cycle. Every such trigger sets the bits again, so a bit
cleared while the tenant is still above its limit is set by the tenant's next
trigger.

4 Timing
========

The cycle of every effect, counted from the cycle ``t`` in which a command is
observed, is listed below.

=============================================== ===========
Effect                                          Cycle
=============================================== ===========
RAA count, RAA_COUNT read-out                   t + 1
Hold or request from the count                  t + 1
Refresh count and table clear                   t + 1
Table update (ACT, DRFM), summary               t + 2
Hold or request from the table                  t + 2
Tenant ACT and RFM trigger counts (live)        t + 1
Tenant DRFM trigger count (live)                t + 2
SAT_STATUS.RAA, IRQ_STATUS.RAA_SATURATED        t + 1
SAT_STATUS.TRACK, IRQ_STATUS.TRACK_SATURATED    t + 2
TENANT_STATUS, IRQ_STATUS.TENANT_LIMIT          t + 2
=============================================== ===========

``irq_o`` is the OR of IRQ_STATUS AND IRQ_ENABLE, formed from the registers
without a further stage, so it rises in the cycle in which a status bit shows.
``radius_o`` and ``window_log2_o`` are the registers and change in the cycle
after the access phase of their write. For the W1C rule of section 7.1, an
event belongs to the cycle whose end sets its bit, which is the cycle before
the one given above.

The counting takes one ACT per channel per cycle, with no stall and no dropped
command. A table update of a bank that is still being written by the command
of the previous cycle reads the written entries, so two commands to one bank
in consecutive cycles are counted exactly.

5 Bounds
========

5.1 Stack model
---------------

The bounds are stated against the stack that the testbench models. Its
refresh order is defined here, and the unit needs no knowledge of its phase.
Each bank has R = 2^row_bits rows and W = 2^TRACK_WINDOW.LOG2 refreshes per
window. The stack numbers the refreshes of each bank from power-up, and refresh
number ``n`` refreshes rows ``(n mod W) x R / W`` to ``(n mod W + 1) x R / W - 1``
of the bank. A DRFM of row ``r`` refreshes every row ``v`` with
``0 < |v - r| <= BLAST_RADIUS`` inside the bank, and RFM refreshes no row that
the model counts. The stack keeps its own RAA per bank by the rules of
section 3.1 and refuses an ACT at a count at or above its own limit, which is
RAA_STACK_LIMIT. The testbench also checks the stricter rule that no ACT
finds a count at or above the largest RAA_MMT in force since the stack was
last brought to zero. The refresh order and the DRFM radius follow
``window_log2_o`` and ``radius_o`` from the cycle in which they change.

The disturbance of a victim row ``v`` is the number of ACTs to rows ``a`` with
``0 < |a - v| <= BLAST_RADIUS`` since ``v`` was last refreshed by a refresh or
by a DRFM, where each ACT and each DRFM uses the radius in force when it
issues.

5.2 Row bound and victim bound
------------------------------

Between two refreshes of a victim, the bank takes W refreshes, so the unit's
window clears its table exactly once, at whatever phase, and the unit needs no
knowledge of the stack's phase. A reset of the unit empties the table too, and
so does a TRACK_WINDOW write. Let ``C`` be the number of clears since the
victim's last refresh. It is at most 1 + 2R, where R is the number of resets
and TRACK_WINDOW writes since then, because a reset or write may also move the
victim's next refresh under a new refresh order. Let ``A`` be the number of
ACTs to the bank since the last clear before that refresh, ``T``
TRACK_THRESHOLD and ``S`` TRACK_SLACK. The row bound, the most ACTs that
one aggressor ``a`` can give a victim between two of its refreshes, is

.. code-block:: text

    row bound = (C + 1) x (T + S) + floor(A / N)

Between two clears, an aggressor that stays in the table without a DRFM takes
at most T + S ACTs, because its progress counts each of them and the bank is
held at T + S. An aggressor that enters the table anew starts at the smallest
estimate plus one and is held at progress T + S, so its estimate, and with it
its true count since the clear, stays within that smallest estimate plus
T + S. The smallest estimates of the segments between clears add up to at most
A / N. A DRFM of ``a`` refreshes the victim and ends the interval.

The victim bound, which the testbench checks, sums the row bound over the
aggressors within the blast radius, with the largest radius in force since the
victim's last refresh:

.. code-block:: text

    victim bound = 2 x BLAST_RADIUS x row bound

The bounds hold for a victim whose interval since its last refresh lies
wholly in time with CTRL.ENABLE set, and under two conditions. The channel
issues no ACT to a bank in a cycle that follows a cycle in which ``hold_o`` of
the bank was high. Two ACTs to one bank are at least three cycles apart, which
every timing set with T_RC of 12 DRAM clocks or more gives, because the table
part of the hold appears two cycles after an ACT. With a shorter T_RC one more
ACT per segment can pass, and T + S becomes T + S + 1 in the row bound. Where T
or S changed since the victim's last refresh, the largest values in force are
used. The clears are the unit's own, so a testbench counts ``C`` and ``A``
from its model of the unit.

At the reference settings (section 8) with all-bank refresh, W is 8,192 and a
bank takes at most one ACT per T_RC of 65 DRAM clocks, which is about 86 ACTs
per T_REFI. ``A`` can then reach about 1.4 million over the two windows that
the bound spans, and ``floor(A / N)`` is about 176,000 for N = 8. The bound is
therefore loose for a full window, because eight entries cannot single out
rarely repeated rows among half a million ACTs. The RAA path remains the
mitigation at realistic device thresholds, and the tracker bound becomes tight
for short windows and for hammers that concentrate on few rows, which the
tests use.

6 Limits and special cases
==========================

6.1 Register writes under traffic
---------------------------------

Thresholds are plain registers with no shadow. A write that lowers RAA_MMT or
TRACK_THRESHOLD below a current count or progress holds the bank from the
second cycle after the access phase, and the bank stays held until mitigations
bring the count or progress below the level, however many that takes. A write
that raises a level releases a hold in the same way. A count above the new
RAA_MMT is legal for the stack, whose own limit is RAA_STACK_LIMIT (section
5.1).

The writes that are refused are listed in section 7.3. A refused write gets
PSLVERR and changes nothing.

6.2 Saturation
--------------

A command that takes a count from below 65,535 to 65,535 sets SAT_STATUS.RAA
of its channel and IRQ_STATUS.RAA_SATURATED, and an update that takes an
estimate from below 2^22 - 1 to 2^22 - 1 sets SAT_STATUS.TRACK and
IRQ_STATUS.TRACK_SATURATED. A count stays below RAA_STACK_LIMIT while the
channel obeys the hold, so a saturated count shows a channel that did not. A
saturated estimate can be below the true number, so the bounds of section 5
no longer hold for that bank until its next clear.

6.3 Power states, timing commits and init
-----------------------------------------

The unit treats PDE, PDX, SRE, SRX, MRS, PRE and PREA like any other command
that is not in the table of section 2.1. Every count, table and request is
kept through power-down and self-refresh, and the channel serves the requests
after exit. The model gives self-refresh no refresh of rows, so a hammer
resumed after SRX is still counted against the victims' last refresh. A held
bank needs no command during self-refresh, because it takes no ACT there.

A timing commit of the controller changes nothing in the unit. Requests wait
through the drain and are served after the copy.

A reset of the unit clears its counts while the stack keeps its own, which are
at most RAA_STACK_LIMIT. Before the first ACT after a reset, the controller
must therefore bring every bank's stack count to zero by issuing
``ceil(RAA_STACK_LIMIT / RAA_RFM_DEC)`` RFMs to every bank (16 at the reset
value of RAA_RFM_DEC). The unit counts them, and its counts stay at zero.
Training leaves every bank closed and out of power-down and self-refresh,
whatever state the reset left the stack in (Stikine-HBMC Interface
Specification, section 2.5), so these RFMs find their banks closed. The table
is empty after a reset, which the bound counts as a clear. No refresh issues
from the reset until init completes (Stikine-HBMC Interface Specification,
section 11), so the last refresh of a victim before the reset stays its last
refresh until then. A reset also returns BLAST_RADIUS and TRACK_WINDOW to
their reset values, which the stack follows (section 5.1).

7 Registers
===========

7.1 Conventions
---------------

The unit has its own APB page. It decodes PADDR[11:0], and PADDR[15:12] is
left to the parent, which selects the page. Registers are 32 bits wide at
4-byte aligned offsets. The access types are RW, RO (writes get PSLVERR), W1C
(write 1 to clear) and WO (reads return 0). Offsets not listed, and offsets
with PADDR[1:0] not zero, are unmapped and get PSLVERR. Reserved bits read 0
and writes to them are ignored. PSTRB is ignored.

The APB slave has no wait states once PREADY is high. PRDATA is driven from a
register in the access phase and carries the value that the register held in
the setup phase. PSLVERR is high only in the access phase. A write takes effect
at the end of the access phase, so a read in the next transfer returns the
written value. Legality is judged on the written value and on the registers as
they stand in the access phase. Reads have no side effects. A W1C bit whose
event falls in the cycle of the write that clears it stays set.

7.2 Register map
----------------

The registers are listed below. Tenant ``i`` and channel ``c`` use the offsets
given with them.

================== ================== ====== ============ =========================================
Offset             Name               Access Reset        Fields
================== ================== ====== ============ =========================================
0x000              ID                 RO     0x52464D01   Unit identifier and version
0x004              CONFIG             RO     build        [3:0] channels, [11:4] table entries N,
                                                          [15:12] tenants - 1
0x008              CTRL               RW     0x1          [0] ENABLE
0x00C              STATUS             RO     0            [3:0] a bank of the channel is held
0x010              IRQ_STATUS         W1C    0            [0] TENANT_LIMIT, [1] RAA_SATURATED,
                                                          [2] TRACK_SATURATED
0x014              IRQ_ENABLE         RW     0            Same bits as IRQ_STATUS
0x018              SAT_STATUS         W1C    0            [3:0] RAA per channel, [7:4] TRACK per
                                                          channel
0x01C              TENANT_STATUS      W1C    0            [7:0] tenant passed its DRFM limit
0x020              RAA_IMT            RW     64           [15:0] RFM wanted at or above
0x024              RAA_MMT            RW     192          [15:0] bank held at or above, at most
                                                          RAA_STACK_LIMIT
0x028              RAA_REF_DEC        RW     32           [15:0] decrement per refresh
0x02C              RAA_RFM_DEC        RW     64           [15:0] decrement per RFM
0x030              TRACK_THRESHOLD    RW     1024         [15:0] T, DRFM wanted at progress T
0x034              TRACK_SLACK        RW     64           [7:0] S, bank held at progress T + S
0x038              TRACK_WINDOW       RW     13           [3:0] LOG2, W = 2^LOG2 refreshes
0x03C              BLAST_RADIUS       RW     1            [1:0] rows refreshed each side by DRFM
0x040              CNT_CTRL           WO     -            [0] SNAPSHOT, [1] CLEAR (with SNAPSHOT)
0x080 + 4i         DRFM_LIMIT         RW     0xFFFFFFFF   DRFM trigger count limit of tenant i
0x100 + 0x10i      ACTS               RO     0            Snapshot of tenant i's ACTs
0x104 + 0x10i      RFMS               RO     0            Snapshot of tenant i's RFM triggers
0x108 + 0x10i      DRFMS              RO     0            Snapshot of tenant i's DRFM triggers
0x200 + 0x40c + 4b RAA_COUNT          RO     0            [15:0] live RAA count of bank b
0x300 + 4c         HOLD               RO     0            [15:0] ``hold_o`` of channel c
================== ================== ====== ============ =========================================

STATUS, RAA_COUNT and HOLD read the state as it stood in the setup phase.
Offsets of channels, tenants or banks beyond the build's numbers are unmapped.
The C header ``rtl/rfm/stk_rfm_regs.h`` gives the offsets and fields.

7.3 Refused writes
------------------

The writes below are refused with PSLVERR, and the register keeps its value.

================================================= ==========================================
Write                                             Reason
================================================= ==========================================
RAA_IMT, RAA_MMT or TRACK_THRESHOLD of 0          A zero threshold wants or holds every bank
RAA_IMT above the current RAA_MMT                 The hold would come before the RFM
RAA_MMT below the current RAA_IMT                 Same
RAA_MMT above RAA_STACK_LIMIT (1,024)             The stack would refuse the ACTs first
RAA_RFM_DEC of 0                                  An RFM would never lower the count, and a
                                                  held bank would stay held
BLAST_RADIUS of 0 or 3                            Outside 1 to 2
BLAST_RADIUS while CTRL.ENABLE is set             The radius must not change under a bound
TRACK_WINDOW while CTRL.ENABLE is set             The window must match the stack's refresh
                                                  order from one clear to the next
TRACK_WINDOW with LOG2 above ``row_bits``         A refresh covers at least one row
Any write to an RO register                       Read only
================================================= ==========================================

RAA_REF_DEC and TRACK_SLACK may be 0. To raise RAA_IMT past the current
RAA_MMT, RAA_MMT is written first.

8 Reference settings
====================

The reset values are the team's reference settings. RAA_IMT 64 and RAA_MMT 192
leave 128 ACTs, two RFMs of RAA_RFM_DEC 64, between the first want and the
hold, and RAA_REF_DEC 32 returns half an RFM's worth with each refresh. TRACK_THRESHOLD
1,024 and TRACK_SLACK 64 ask for a DRFM after a thousand ACTs to one row and
leave the channel 64 ACTs of that row to serve it before the bank is held.

9 Use in a controller
=====================

A controller that instantiates the unit must meet the conditions below.

1. Every row-lane command reaches ``obs_i`` in its issue cycle, with the tenant
   of the entry that caused each ACT (0 for an entry of the patrol scrubber).
2. No ACT issues to a bank in a cycle that follows a cycle in which its
   ``hold_o`` was high.
3. T_RC is at least 12 DRAM clocks, so that two ACTs to one bank are at least
   three cycles apart. With a shorter T_RC the bound of section 5.2 grows by
   one ACT per segment.
4. RFM and DRFM are issued only to a closed bank, and a held bank's request is
   served without waiting for its queued work.
5. After a reset, every bank gets ``ceil(RAA_STACK_LIMIT / RAA_RFM_DEC)`` RFMs
   before its first ACT (section 6.3).
6. The stack's refresh order and DRFM radius follow ``window_log2_o`` and
   ``radius_o``.

10 Internal interfaces
======================

``stk_rfm_chan`` serves one channel. Its ports are listed below.

=============== ====== ====================================== ==========================================
Port            Dir    Type                                   Meaning
=============== ====== ====================================== ==========================================
``clk_i``       in     logic                                  Clock
``rst_ni``      in     logic                                  Reset
``regs_i``      in     ``stk_rfm_pkg::stk_rfm_regs_t``        Live register values
``obs_i``       in     ``obs_t``                              Row-lane command of the channel
``req_o``       out    ``req_t [B]``                          Registered requests
``hold_o``      out    ``logic [B]``                          Registered hold
``raa_o``       out    ``logic [B][15:0]``                    Registered counts, for RAA_COUNT
``evt_o``       out    ``stk_rfm_pkg::stk_rfm_evt_t``         Tenant and saturation events
=============== ====== ====================================== ==========================================

``evt_o.act`` and ``evt_o.rfm_trigger`` are valid in the cycle of the ACT,
``evt_o.drfm_trigger`` and ``evt_o.est_saturated`` in the cycle after it, and
``evt_o.raa_saturated`` in the cycle of the command that took a count to
65,535. ``stk_rfm_regs`` drives ``regs_i`` of every channel from its registers,
with ``threshold_slack`` equal to TRACK_THRESHOLD + TRACK_SLACK in every cycle
and ``window_restart`` high in the cycle after the access phase of an accepted
TRACK_WINDOW write.
``stk_rfm_cnt`` takes the events of every channel.
