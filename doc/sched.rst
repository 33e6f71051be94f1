.. ============================================================================
.. sched.rst
.. Channel scheduler datasheet
.. ============================================================================

#############################
Channel Scheduler (stk_sched)
#############################

1 Design
========

Each channel has one ``stk_sched``. It holds the channel queue of
``CFG.queue_depth`` entries (64 in both shipped builds) and issues every ACT,
PRE, PREA, REFAB, REFPB, RD, RDA, WR and WRA of the channel. A row picker and a
column picker run in every cycle, so one row command and one column command can
issue together. Age is kept in an age matrix, and every entry keeps registered
bank, row-hit, dependency and phase state, so neither picker compares addresses.
Each picker ranks its candidates by a priority level and then by age in its own
rank matrix. The column levels come from the age caps, the latency class and the
read/write batch direction (section 8). The row levels use the same policies and
the bank group of the registered ACT (section 7.2). Read tags leave through a
FIFO that is popped exactly ``rl_i`` cycles after the RD.

.. code-block:: text

    enq_req_i ──> entry fields ──> enqueue stage ──> dep_q, hit_q
                                   (compare, bypass)      │
    ready_now_i ──> column picker (rank select) ──> col_cmd_o, wr_issue_o
                          │                                └──> tag FIFO ──> rd_return_*
    ready_next_i ──> row picker (rank select) ──> command register ──> row_cmd_o

``stk_sched`` itself holds only the occupancy outputs and the assertions that
span its parts. The logic sits in five modules below it, which exchange
signals under the names this datasheet uses (``pend_q``, ``col_grant``). The
entry kinds, phases and pick selects are defined in ``stk_sched_pkg``. The
modules are listed below.

======================= ========================================================
Module                  Contents
======================= ========================================================
``stk_sched``           Occupancy and status outputs, assertions across parts
``stk_sched_entry``     Entry state, free-entry select, enqueue stage,
                        dependency and row-hit updates
``stk_sched_view``      Per-entry bank readiness, kind and phase views,
                        old-data slot select, bank summaries
``stk_sched_select``    Row and column pickers and the picked-entry fields
``stk_sched_issue``     Releases and write issue, response credits, old-data
                        slot state, read-return tag
``stk_sched_policies``  Latency-class misses, entry ages and bank reservation
``stk_sched_cand``      Column and row candidate vectors and their priority
                        levels
``stk_sched_pick``      Select by level and then age, one for each picker
``stk_sched_age``       Age matrix and the oldest-first select of the bank
                        reservation
``stk_sched_row``       Row command register, refresh, idle close
``stk_sched_policy``    Entry ages, batch direction, activate window
``stk_sched_resv``      Bank reservation for the oldest age-capped entry
``stk_sched_rdret``     Read-return FIFO on a delay line of the issue strobe
======================= ========================================================

The instance tree is shown below.

.. code-block:: text

    stk_sched
    ├── u_entry     stk_sched_entry
    ├── u_view      stk_sched_view
    ├── u_select    stk_sched_select
    │   ├── u_row       stk_sched_row
    │   ├── u_cand      stk_sched_cand
    │   ├── u_age       stk_sched_age
    │   ├── u_pick      stk_sched_pick (column)
    │   └── u_row_pick  stk_sched_pick (row)
    ├── u_issue     stk_sched_issue
    │   └── u_rdret     stk_sched_rdret
    └── u_policies  stk_sched_policies
        ├── u_policy    stk_sched_policy
        └── u_resv      stk_sched_resv

2 Ports
=======

The ports are listed below. Structs are defined in ``stk_pkg``. A bank index is
``{bank_group, bank}``.

========================= ==== =================================================
Port                      Dir  Meaning
========================= ==== =================================================
``enable_i``              in   Channel released by init. Nothing issues while low.
``hold_i``                in   Timing commit drain. Nothing issues while high.
``enq_valid_i``           in   Enqueue of ``enq_req_i``. Legal only while
                               ``enq_ready_o`` is high.
``enq_ready_o``           out  A free entry exists (registered).
``enq_entry_o``           out  Entry taken by an enqueue in this cycle
                               (registered).
``bank_state_i[b]``       in   Open bit and row of bank b (section 5.1).
``ready_now_i[b]``        in   Per-command readiness and slot in this cycle.
``ready_next_i[b]``       in   Per-command readiness in the next cycle.
``chan_now_i``            in   PREA and REFAB readiness and slot.
``chan_next_i``           in   PREA and REFAB readiness in the next cycle.
``ref_req_i``             in   Refresh request from ``stk_ref``.
``close_i[b]``            in   Bank b is closed in this cycle by a PREA that the
                               power unit issues while ``hold_i`` is high
                               (section 5.2).
``row_cmd_o``             out  Issued row command, with its slot.
``col_cmd_o``             out  Issued column command, with its slot.
``idle_close_i``          in   IDLE_CLOSE register, 0 disables the timeout.
``rl_i``                  in   Read-return delay in controller cycles, 1 to 33
                               (RL + 2 in the channel, section 10).
``sched_cfg_i``           in   Committed scheduler policy (``stk_sched_cfg_t``),
                               may change in any cycle.
``t_faw_i``               in   Active T_FAW in DRAM clocks (section 8.3).
``rsp_credit_return_i``   in   One line left the channel response buffer.
``rmw_free_i``            in   ``stk_rmw`` released an RMW old-data slot.
``wbuf_free_i``           in   ``stk_rmw`` read an entry's write data.
``wr_issue_o``            out  Entry and old-data slot of the WR or WRA issued
                               in this cycle.
``rmw_done_i``            in   The old line of an RMW entry is in the RMW buffer,
                               or with ``skip`` a scrub retires without a write.
``rd_return_valid_o``     out  A read line is due from the PHY in this cycle.
``rd_return_tag_o``       out  Tag of that line.
``idle_o``                out  No entry is allocated and no read is in flight.
``busy_o``                out  At least one entry waits for its final command.
``bank_pending_o[b]``     out  Some entry waits for its final command in bank b
                               (registered, one cycle behind).
``tenant_count_o[t]``     out  Entries held by tenant t (registered, section 11).
``free_count_o``          out  Free entries (registered, section 11).
========================= ==== =================================================

3 Queue
=======

3.1 Entry state
---------------

An entry holds one line request. Its state is listed below.

=============== ==================================================================
Field           Meaning
=============== ==================================================================
alloc           Storage and write-buffer line are in use
pend            The final command has not issued
settled         Dependency vector and row-hit bit have been computed
kind            Read, write or RMW (a write with ``partial`` set, scrubs included)
phase           READ (waits for its RD), WAIT (RMW waits for its old line) or
                WRITE (waits for its WR)
bank, row, col  Line address
port, slot      Host port and response slot, copied into the read tag
tenant          Tenant of the request, counted in ``tenant_count_o``
lc              Latency class (``req.lc``, set by admission)
scrub           Scrub entry, copied into the read tag
age             Cycles since enqueue, saturating at 4,095 (section 8.1)
rmw_slot        Old-data slot taken by the RMW read
hit             The bank is open on the entry's row
dep             One bit per entry that must issue its final command first
=============== ==================================================================

The final command of a read is its RD or RDA. The final command of a write or
an RMW is its WR or WRA. An RMW issues its RD first and then moves to WAIT.

3.2 Allocation
--------------

``enq_ready_o`` and ``enq_entry_o`` are registered and name the lowest free
entry. In the first cycle after reset they are 1 and 0. A read entry is freed
when its RD issues. A write or RMW entry is freed when ``wbuf_free_i`` names it,
because its write-buffer line is in use until then. A skipped scrub is freed
at its ``rmw_done_i`` (section 9). An entry freed at the end of cycle N is
offered from cycle N + 2.

4 Enqueue and same-address order
================================

4.1 Enqueue stage
-----------------

A request enqueued in cycle N is written into its entry at the end of cycle N.
In cycle N + 1 it is compared with every pending entry (bank, row and column),
and its dependency vector and row-hit bit are registered at the end of that
cycle. It can be picked from cycle N + 2. The compare takes its own stage so
that the 64-entry compare does not follow the admission arbiter in one cycle.

4.2 Dependency rule
-------------------

The new entry depends on every pending entry of the same line, unless both are
plain reads. An entry whose final command issues in cycle N + 1 is left out of
the compare, and one whose final command issued earlier is no longer pending.
So a release in the cycle of the compare, or in the enqueue cycle, never leaves
a stale bit. A release clears the entry's bit in every dependency vector in the
same cycle. Because an RMW's final command is its WR, an RMW holds its
dependents until its write has issued. A scrub that is skipped releases its
dependents in the cycle of its ``rmw_done_i``, as a final command would. The
priority levels of section 8 only reorder entries that are free of
dependencies, so this rule holds whatever the policy registers hold.

An entry with any dependency bit set issues no command, and the row picker
opens no row for it. A dependency names only older entries of the same line,
so the bank and row that the older entry needs are the same.

5 Row-hit tracking
==================

5.1 Bank state
--------------

``bank_state_i`` must hold the state after every command issued before this
cycle. An ACT opens the bank on its row, and a PRE, PREA, RDA or WRA closes it
from the next cycle. This is the state that the row-hit bits follow, and the
scheduler asserts that every settled entry's hit bit matches it.

5.2 Updates and bypass
----------------------

An ACT issued in a cycle sets the hit bit of every entry of that bank whose row
matches and clears the rest. A PRE, PREA or an auto-precharge clears the hit bit
of every entry of the bank, and so does ``close_i[b]`` for bank b. The same
rule forms the hit bit of a request in its enqueue cycle N, from
``bank_state_i`` of cycle N and the commands of that cycle, so a request
enqueued in the cycle of an ACT, PRE, PREA, power-entry close or
auto-precharge to its bank sees the bank state after that command. The bit is
registered with the enqueue stage (``stage_hit_q``). In cycle N + 1 it equals
the compare of the staged request with ``bank_state_i``, which is asserted,
and it is the staged entry's hit bit before the commands of cycle N + 1 apply.

6 Column picker
===============

6.1 Candidates
--------------

In each cycle, an entry is a column candidate when all of the following hold:

* it is pending and settled, its dependency vector is clear and its hit bit is
  set,
* its bank is not skipped (section 6.2) and the bank reservation does not
  block it (section 8.4),
* for phase READ, ``ready_now_i[bank].rd.ok`` is set and a credit is free (a
  response credit for a read, an old-data slot for an RMW),
* for phase WRITE, ``ready_now_i[bank].wr.ok`` is set,
* ``enable_i`` is high and ``hold_i`` is low.

The candidate of the highest level issues, the oldest one within the level, at
the slot given by ``ready_now_i``. The levels are listed below, highest first.
Every column candidate hits its open row, so the row-hit level of the
architecture is implied.

===== ===================================================================
Level Entries
===== ===================================================================
3     Age-capped entries (section 8.1)
2     Latency-class plain reads
1     Entries whose next command is in the batch direction (section 8.2)
0     All other candidates
===== ===================================================================

The level of an entry is formed from registered state only, and
``stk_sched_pick`` ranks every pair of entries by level and then by the age
matrix, so the select that follows the readiness inputs has the depth of a
plain oldest-first select. The picker adds no gap of its own, so column
commands can issue in consecutive cycles.

6.2 Skipped banks
-----------------

The column picker skips the bank of the registered row command when it is a PRE
or REFPB, and every bank when it is a PREA or REFAB. It also skips the bank of
the registered spare-cycle refresh (section 7.5). It does so whether or not
the row command is legal in the cycle. It also skips every bank that an urgent
refresh request covered in the previous cycle. This mask is registered so that
``ref_req_i`` does not reach ``col_cmd_o`` in the same cycle, so one column
command can still go to a bank in the first cycle its refresh is urgent.

6.3 Auto-precharge
------------------

A column command carries auto-precharge when no other pending entry hits the
same bank and row, counting the entry in the enqueue stage when the bank is
open on its row. The staged entry is counted by its registered hit bit
(section 5.2), so ``bank_state_i`` does not reach ``col_cmd_o``. An RMW read
never carries auto-precharge, because its own write needs the row. In terms of
the ports, a command issued in cycle N is RDA or WRA exactly when no other
request enqueued before cycle N, and still waiting for its final command, has
the same bank and row, and the command is not the read of an RMW.

6.4 Credits
-----------

The response credit counter starts at ``CFG.chan_rsp_depth`` (32). A plain RD
takes one and ``rsp_credit_return_i`` returns one. An RMW read takes the lowest
free of ``CFG.rmw_depth`` (16) old-data slots, and ``rmw_free_i`` frees it.

7 Row picker
============

7.1 Lookahead
-------------

In cycle N the row picker chooses a command from registered state and
``ready_next_i`` and registers it. In cycle N + 1 the command issues at the slot
of ``ready_now_i`` if it is still legal and still wanted, and is dropped
otherwise. The checks at issue are listed below.

========= ====================================================================
Command   Issues when
========= ====================================================================
ACT       ``act.ok``, bank closed, bank not under urgent refresh
PRE       ``pre.ok``, bank open
PREA      ``chan_now_i.prea.ok``, some bank open
REFAB     ``chan_now_i.refab.ok``, every bank closed, all-bank refresh requested
REFPB     ``refpb.ok``, bank closed, per-bank refresh of that bank requested
========= ====================================================================

Nothing issues while ``enable_i`` is low or ``hold_i`` is high, and nothing is
chosen for the next cycle. While a command is registered, the picker chooses
no other command for its bank, and no all-bank command at all. The same holds
for the bank of the registered spare-cycle refresh (section 7.5). A registered
ACT that ``ready_now_i`` refuses in the cycle is the exception. It cannot
issue, so its bank is offered to the row select again, and the same ACT or
another one for the bank can be registered for the next cycle.

The exception matters after an ACT. ``ready_next_i`` of cycle N does not yet
see the ACT that issues in cycle N, so the ACT chosen in that cycle is often
refused for T_RRD_S in cycle N + 1. If its bank were kept out of the choice
made in cycle N + 1, the lane would stay empty in cycle N + 2 whenever no
other bank had a ready miss.

7.2 Priority
------------

The row picker chooses, in this order:

1. An urgent refresh. An all-bank refresh issues PREA while any bank is open and
   then REFAB. A per-bank refresh issues PRE while its bank is open and then
   REFPB. While it waits, no ACT goes to the banks it covers, and no column
   command from its second urgent cycle on (section 6.2).
2. An all-bank refresh that is not urgent, in the same way, but only while the
   queue holds no pending entry. A per-bank refresh that is not urgent is not
   chosen here (section 7.5).
3. For a pending, settled and dependency-free entry that does not hit and is
   not waiting for its old line, an ACT when its bank is closed, or a PRE when
   its bank is open on a row that no issuable entry hits (section 7.3). An RMW
   read asks for neither while no old-data slot is free (section 7.3). Entries
   whose command is not ready in the next cycle, entries that the bank
   reservation blocks (section 8.4) and, while the activate window is held
   (section 8.3), ACTs of entries outside the latency class are passed over.
   The remaining entries are ranked by their row level and then by age.
4. A PRE of an open bank that no pending entry has hit for ``idle_close_i``
   cycles (lowest bank first). An ``idle_close_i`` of 0 disables this.

An all-bank refresh that may go ahead keeps every lower choice out, so the
command register empties and PREA or REFAB can be chosen. MRS and power
commands are not issued here.

The row level of item 3 is a 4-bit value that ``stk_sched_cand`` forms from
registered state (``row_level_o``). Its bits are listed below, most significant
first. Other entries are those that are neither of the latency class nor
age-capped.

==== ========================================================================
Bit  Set for
==== ========================================================================
3    Latency-class entries
2    Age-capped entries (section 8.1)
1    Other entries outside the bank group of the registered row command when
     it is an ACT, and every other entry when no ACT is registered
0    Other entries whose next command is in the batch direction (section
     8.2), so a read or an RMW read in read mode, a write in write mode
==== ========================================================================

A second ``stk_sched_pick`` ranks every pair of row candidates by level and
then by the age matrix, as the column select does (section 6.1). An ACT chosen
for the bank group of the registered ACT would issue one cycle after it, within
T_RRD_L (9 DRAM clocks in the reference set), and would be dropped at issue, so
an entry of another group goes first and the row lane stays busy. The direction
bit opens rows for the batch that is being served. Both bits only reorder, so
an entry of the busy group or of the other direction is chosen whenever no
higher level can use the row lane. Latency-class and age-capped entries carry
neither bit, so within each of their levels they are taken oldest first. The
reserved entry of section 8.4 therefore still ranks above every entry outside
the latency class, and the wait bound is unchanged.

7.3 Row hits that keep a row open
---------------------------------

A pending, settled entry that hits the open row keeps that row open against
older entries of the bank only while it can issue. It can issue when its
dependency vector is clear, the bank reservation does not block it and, for an
RMW in phase READ, an old-data slot is free. A hit in phase WAIT or WRITE keeps the row. The rule is needed because an
RMW that holds the last old-data slot and needs another row of the bank would
otherwise wait forever for an RMW read on the open row, which in turn waits for
that slot. Entries that depend on such a read hit the same row, so they must
not keep it either. The state can be reached after an urgent refresh closes the
row of RMWs that are waiting for their old lines.

The idle-close timer (item 4 of section 7.2) still counts every settled hit,
whether or not it can issue.

An RMW in phase READ asks for no ACT and no PRE while no old-data slot is free.
Otherwise it can take the bank from an RMW that holds the last slot and waits
to write on another row of the bank. The slot holder precharges the bank,
because the read cannot issue and so does not keep the row. The read, when it
ranks higher (a latency-class RMW, for example), takes the next ACT again, and
the two trade the bank for ever with no column command. The bounded-wait
harness found this case (Stikine-HBMC Top-Level Verification, section 9.4).
With the rule, the slot holder opens its row, writes and frees the slot.

7.4 Dropped row commands
------------------------

The issue checks of section 7.1 drop the registered command when its bank is
no longer in the state it was chosen for, for example a PRE whose bank was
closed by an RDA or WRA of the previous cycle, or an ACT to a bank that is
open. In the scheduler's own loop it happens when a refresh turns urgent. In
that cycle the row picker chooses the refresh PRE while the column picker may
still issue an RDA or WRA to the bank (section 6.2), and the PRE is then
dropped. Otherwise the row picker never chooses a PRE for a bank with an
issuable hit, and the column picker skips the bank of a registered PRE.

7.5 Spare-cycle refresh
-----------------------

A per-bank refresh request that is not urgent is registered beside the row
command register, never in it. In cycle N the picker registers it when the
requested bank holds no pending entry, no registered command covers the bank,
and ``ready_next_i`` has the command ready (PRE when the bank is open, REFPB
when it is closed). In cycle N + 1 it issues when all of the following hold:

* the registered row command does not issue in the cycle, because there is
  none or the checks of section 7.1 drop it,
* the request still names the bank and the bank still holds no pending entry,
* its command is ready in ``ready_now_i`` and the bank is in the state it needs.

The registered row command is the best ready miss of section 7.2. When it is
dropped for T_RRD_S or T_FAW, no other ACT could issue in the cycle either. When
it is dropped for T_RRD_L, another ACT could issue only if a ready miss of
another bank group was ranked below it, which happens only for a latency-class
or age-capped miss in the busy group. Under all-miss traffic the free cycles
are mostly those after an ACT at slot 2 or 3. A REFPB there starts
T_RREFD one DRAM clock after that ACT, which is the smallest delay a REFPB can
cause to the next ACT. Once the request turns urgent, item 1 of section 7.2
takes over. The spare choice needs one extra select from the registered
command's issue check into the command output, and adds nothing to the path
from the readiness inputs into either pick. No synthesis has been run with it.

7.6 Row-lane use under random traffic
-------------------------------------

Under random 64-byte traffic nearly every access is a row miss, so the ACT
rate bounds the data bus. T_RRD_S of the reference set (6 DRAM clocks) allows
two ACTs in three cycles, and every REFPB holds the next ACT for T_RREFD. The
testbench of ``make test-top`` puts every cycle of the row lane in one
category (ACT, PRE, REFPB or T_RREFD, T_RRD_S, T_RRD_L, T_FAW, ACT dropped,
no ACT held), and it splits the cycles with no ACT held by their reason. A
registered command other than an ACT that does not issue is its own reason.
Otherwise the reason is taken from what the row choice of the cycle before
saw: the first reason in the order of the table below that some queued miss
shows, and the queue reasons only when no settled miss is queued.

The shares of the whole window for channel 1, the lowest channel, in run
``random_util`` of ``make test-top`` on seed 1 are listed below. The column
before holds the rule of section 7.1 without the exception for a refused ACT
(testbench of revision 88bea7e on the RTL of 72a1e33), and the column after
holds the present rule (revision dfbbedd).

============================================================================ ======== ========
Reason a cycle holds no ACT                                                  Before   After
============================================================================ ======== ========
A PRE or refresh registered and not issued                                   0.00 %   0.01 %
A ready miss in the bank of a registered ACT that timing held (section 7.1)  2.29 %   0.00 %
A ready miss in the bank of the spare refresh (section 7.5)                  0.00 %   0.00 %
The miss's bank under urgent refresh                                         0.01 %   0.03 %
Bank open and held only by hits of the other direction (section 8.2)         2.72 %   3.51 %
Reservation or old-data slot (sections 7.3 and 8.4)                          0.00 %   0.04 %
Bank open and its PRE not yet legal                                          0.00 %   0.00 %
Bank inside T_RC, T_RP or T_RFC_PB, or opened or refreshed at the choice     1.09 %   1.39 %
Bank open and held by a hit of the batch direction                           0.00 %   0.00 %
Dependency on an older entry                                                 0.00 %   0.00 %
Queue short, the miss still in the enqueue stage                             0.00 %   0.00 %
Queue short, a request waiting at admission                                  0.00 %   0.00 %
Queue short, no request offered by the ports                                 0.00 %   0.00 %
Total, no ACT held                                                           6.1 %    5.0 %
Data bus of channel 1                                                        59.4 %   60.4 %
============================================================================ ======== ========

In the cycles with no ACT held the queue held between 45 and 61 pending
entries on average, by channel, before and after, and no such cycle had its
cause in admission, the port limits or the testbench's issue rate. The
exception of section 7.1 removed every cycle lost to a refused ACT. Part of
them moved to misses whose banks are held open by hits of the other
direction, and to banks still inside their row cycle.

A spare-cycle REFPB that waits for a cycle in which the row select has no
candidate was also measured on seeds 1 to 5, against 60.4, 60.8, 61.4, 60.5
and 61.4 % on the lowest channel without it. Waiting until the request turns
urgent gave 61.0, 60.8, 61.3, 60.9 and 61.5 %, and waiting only while the
owed count is at least three below the postponement limit gave 60.5, 61.1,
61.2, 60.6 and 60.8 %. Neither gain stands out from the spread between seeds,
so the rule of section 7.5 was kept.

8 Policies
==========

8.1 Ages and age caps
---------------------

Each entry counts the cycles since its enqueue in a 12-bit counter that
saturates at 4,095. Its cap is selected from ``sched_cfg_i`` as listed below.
The compare is registered, so an entry enqueued in cycle N with cap C is
age-capped from cycle N + C + 2, and a new cap takes effect one cycle after
``sched_cfg_i`` changes.

================================ ===================
Entry                            Cap
================================ ===================
Latency class (``lc`` set)       AGE_CAP_LC
Other plain reads                AGE_CAP_RD
Other writes, RMWs and scrubs    AGE_CAP_WR
================================ ===================

8.2 Read/write batching
-----------------------

A registered direction bit selects read mode or write mode. The column picker
gives the entries of that direction level 1 (section 6.1), and the row picker
gives them its lowest level bit (section 7.2). It is a priority level and not a
filter in both pickers, so a command of the other direction still issues when
no command of the batch direction can. Reads are the pending plain
reads, and writes are the pending writes, RMWs and scrubs, whatever their
phase. Both counts are registered from the entry state of the previous cycle,
and a batch counter counts the WR and WRA commands issued since write mode was
entered, saturating at 127. The rules are listed below, evaluated in every
cycle in this order.

================================= ====================================================
Condition                         Next direction
================================= ====================================================
A latency-class read is pending   Read mode. Write mode is neither kept nor entered.
with an age of LC_WAIT or more
Read mode, and writes reach       Write mode, and the batch counter restarts at 0
WR_BATCH.HIGH, or no read and at
least one write is pending, or an
age-capped write is pending
Write mode, and no write is       Read mode
pending, or writes are at or
below WR_BATCH.LOW and the batch
counter has reached MIN_BATCH
================================= ====================================================

A column command issued in cycle N is seen by the counts in cycle N + 2, so the
direction it causes holds from cycle N + 3. The latency-class condition is also
registered, so it acts one cycle after the read's age reaches LC_WAIT.

8.3 Activate held for the latency class
---------------------------------------

While a latency-class entry waits for an activate (it is pending, settled and
free of dependencies, it does not hit and it is not waiting for its old line),
the row picker chooses no ACT for any other entry when three ACTs already lie in
the four-activate window of the ACT being chosen. The fourth ACT of the window
is so kept free for the latency class. The window is counted in controller
cycles. A command chosen in cycle N issues in cycle N + 1 at the earliest, and
an ACT issued k cycles earlier can fall within T_FAW of it while 4k − 3 < T_FAW,
so the window holds the registered row command when it is an ACT (counted
whether or not it issues) and the ACTs issued in the last W − 1 cycles, with
W = floor((T_FAW + 2) / 4) taken from ``t_faw_i``. The count can only be larger
than the DRAM's own, so the rule never lets a fourth ACT through.

8.4 Bank reservation and bounded wait
-------------------------------------

When no reservation is in force, the oldest pending age-capped entry (r) is
registered as reserved, and the reservation holds from the next cycle until r
issues its final command or is skipped. Entries older than r are never blocked.
Entries younger than r are blocked as listed below.

====================================================== ===========================
Command of a younger entry                             Blocked
====================================================== ===========================
Column command to the bank of r                        Always
ACT or PRE for the bank of r                           Always
ACT to any other bank                                  While r needs an ACT (it
                                                       does not hit and is not
                                                       waiting for its old line)
RMW or scrub read to any bank                          While r is an RMW read
====================================================== ===========================

Two kinds of younger entries pass. A latency-class entry passes until
LC_PASS_MAX of its commands that would otherwise have been blocked have issued
during the reservation. A latency-class RMW or scrub read does not pass while r
is an RMW read, because the old-data slot it took would stay held for its
whole read-modify-write. An RMW entry in phase WRITE passes while r is an RMW
read and no old-data slot is free, so that the slots it holds are freed. A
blocked row hit does not keep its row open (section 7.3), so a stream of row
hits cannot keep restarting the read-to-precharge wait of the bank. Column
level 3 and row priority after the latency class then take r through its PRE,
ACT and column command.

The bound is built from the terms below, all in controller cycles.

====== ===========================================================================
Term   Value
====== ===========================================================================
C      Age cap of the entry (section 8.1), C_max the largest of the three caps
P      LC_PASS_MAX
G      ceil(max(T_RAS, T_RD2PRE, T_WR2PRE) / 4), column command or ACT to a legal PRE
R      ceil(T_RP / 4)
D      ceil(max(T_RCD_RD, T_RCD_WR) / 4)
F      floor((T_FAW + 2) / 4), the activate window of section 8.3
M      For an RMW or scrub, ``rl_i`` plus the cycles from the read return to
       ``rmw_done_i``, plus 1. For other entries 0.
Q      Queue depth (64)
S      (P + 1)(G + 1) + R + D + F + M + 3, the service time of a reservation
====== ===========================================================================

A reservation of an entry with no older entry in its bank ends within S cycles
of its start: up to P + 1 column commands restart the wait for the PRE, and the
PRE, the ACT and the column command then follow with their own spacing and the
one-cycle lookahead of the row picker. Older entries of the bank are not
blocked and are served inside the reservation, each within S, and each entry
is served in this way once. An entry is reserved at the latest after every
reservation that started before it has ended, so every entry issues its final
command within

    W = C_max + 3 + Q · S

cycles of its enqueue. The oldest pending entry, when it is reserved at its own
cap, issues within C + 3 + S. The bound assumes that ``hold_i`` is low, that
response credits return while plain reads wait for them, and that no refresh
is urgent. Each cycle of ``hold_i`` adds one cycle, and each refresh adds
ceil(T_RFC / 4) + S. At the reference timing set with the reset policy
(C_max = 1,024, P = 4, G = 12, R = 5, D = 5, F = 6, M = 0) S is 84 cycles for a
plain access.

S does not count the wait of an RMW or scrub r for an old-data slot that is
held when the reservation starts, by an older RMW or by one whose read issued
before the reservation. No bound of that wait is derived here. At two entries
and one old-data slot such a reservation lasts 13 cycles in a run from reset,
against S = 12, and the proof of section 13 shows that no reservation of that
size lasts longer.

The bound is derived from the rules of this section. The form C + 3 + S is
checked by the ``bounded`` phase of ``test-sched``. W is checked in simulation
at two and three entries by ``test-sched-live``. At two entries and one
old-data slot it is proved without a depth bound, for every request, by
k-induction in ``make formal`` (task ``live_k``, section 13). That proof
bounds a reservation by its own limits and not by S. No proof covers three or
more entries.

9 Writes and read-modify-write
==============================

A WR or WRA is reported on ``wr_issue_o`` in the same cycle, with the entry and,
for an RMW, its old-data slot. An RMW issues its RD with a tag that has ``rmw``
set and carries the entry and slot. After ``rmw_done_i`` names the entry it is
in phase WRITE from the next cycle and issues its write like any write.

A scrub is an RMW entry with ``scrub`` set, and its read tag carries ``scrub``.
When ``rmw_done_i`` names it with ``skip`` set, the entry retires in that cycle
without a write: it stops being pending, its storage is freed and its
dependents are released. ``stk_rmw`` sends no ``wbuf_free_i`` for a skipped
entry and frees its old-data slot with ``rmw_free_i``. A skip is legal only for
a scrub entry that waits for its old line. Because the scrub read carries no
auto-precharge, its row stays open after a skip until the idle timeout closes
it.

10 Read return
==============

Every RD and RDA pushes its tag into a 34-place FIFO, and the issue strobe
enters a 33-stage delay line. ``rd_return_valid_o`` is the strobe delayed by
``rl_i`` cycles and pops the FIFO. In the channel ``rl_i`` is RL + 2, because
the command output and the read-data input are each registered once at the
channel boundary, so it covers RL from 1 to 31. The PHY's read-valid is never
used. At one read per cycle the FIFO holds at most 33 tags. Every tag carries
``loc`` (bank group, bank, row and column of the entry) and ``scrub``.

11 Occupancy outputs
====================

The outputs below are registered. They are computed from the allocated entries
of the previous cycle plus the enqueue of that cycle, so a count can trail a
release by one cycle but never trails an enqueue, and a check made with them
never admits more than it should.

====================== =======================================================
Output                 Value in cycle N + 1
====================== =======================================================
``tenant_count_o[t]``  Entries allocated to tenant t in cycle N, plus 1 if the
                       enqueue of cycle N is of tenant t
``free_count_o``       Queue depth minus the entries allocated in cycle N,
                       minus 1 for an enqueue in cycle N
``bank_pending_o[b]``  Some entry of bank b waited for its final command in
                       cycle N
====================== =======================================================

12 Timing
=========

The column loop (``ready_now_i``, candidate vector, select, one-hot field
select, ``col_cmd_o`` and the state updates) is one cycle, so column commands
to different banks can issue in consecutive cycles. Its inputs besides
``ready_now_i`` are registered, and the per-entry readiness is a 16-way select
by the registered bank. The steps taken to keep the policies off this loop are
listed below.

============================== ===================================================
Step                           Effect
============================== ===================================================
Registered age-capped bits     The 64 age compares end in flops (section 8.1)
Registered direction and       The batch rules run on counts of the previous
counts                         cycle (section 8.2)
Levels from registered state   The column and row levels of every entry are
                               known before readiness arrives
Rank matrices                  One ``stk_sched_pick`` per picker ranks every
                               pair by level and age from registered state, so
                               the select after the request vector is one
                               AND-OR level as deep as a plain oldest-first
                               select
Registered stage hit           The row-hit bit of the staged entry ends in a
                               flop (section 5.2), which keeps ``bank_state_i``
                               off the auto-precharge choice
Registered pass limit          The LC_PASS_MAX compare of the reservation ends
                               in a flop
Registered window count        The activate window counts the registered row
                               command, not the one that issues, so the row
                               choice does not see ``ready_now_i``
============================== ===================================================

The row picker works from registered state and ``ready_next_i``, and so does
the urgent-refresh mask of the column picker (section 6.2). The one exception
is the refused ACT of section 7.1. ``ready_now_i[b].act.ok`` of the bank of
the registered ACT clears that bank's mask bit, one gate beside the
``ready_next_i`` term of the same row candidates, and it reaches only the row
command register, never ``row_cmd_o`` or ``col_cmd_o``. With it, ``make synth
SYN_TOP=stk_sched`` (``STK_CFG_PNR``, revision ec2407a, 2,777 ps) gives a worst
setup slack of +156.8 ps at WC on a port-to-port path from ``ready_now_i`` to
``wr_issue_o``, +1,363.5 ps register to register and a worst hold slack of
+31.9 ps at BC, before placement. The dependency
compare has its own stage (section 4.1). The row select ranks by level and
age in its own rank matrix (section 7.2), so on the path from ``ready_next_i``
through the row candidates to the row command register the select is as deep
as a plain oldest-first select. This form of the path has not been timed, and
the area of the second matrix has not been measured (section 12.1). Neither
select is split into group winners and a final pick.

12.1 Synthesis
--------------

Inside the channel the scheduler holds 154,219 cells and 18,603 um^2, and the
Data Path datasheet (section 9) says where they go.

The scheduler is synthesized together with ``stk_bank``, which computes
``ready_now_i`` and ``bank_state_i`` from its registered timers and takes the
scheduler's commands back, so the column loop is timed as it runs in the
channel. The synthesis harness ``dv/sched/syn/stk_sched_syn.sv`` connects the
two, with the queue depth as a parameter, and ``dv/sched/syn/stk_sched_syn_small.sv``
sets it to 16 entries. The harness is not part of the product. Both are listed
in ``dv/sched/syn/stk_sched_syn.f``. The runs use the shared ASAP7 set-up at
a period of 2,780 ps, before the SDC took the 2,777 ps of the 360 MHz clock, in
which every port keeps 30 percent of the period. Port
paths of the harness therefore have 40 percent of the period, less than the
channel gives them, where ``enable_i``, ``ref_req_i`` and ``sched_cfg_i`` come
from registers.

The runs are listed below. Slack is before placement, setup at WC and hold at
BC. Each ran on a copy of the tree taken when it started. Every run predates
the row levels of section 7.2 and the RMW-read rule of section 7.3. The row
select of these runs masked its request vector by level ahead of an age
select. The present design was synthesized inside the channel instead, with
the channel's own ports (last paragraph of this section).

======================= ======= ========== ============ ========== ========== =========
Top                     Entries Cells      Area (um^2)  Setup (ps) Reg to reg Hold (ps)
======================= ======= ========== ============ ========== ========== =========
stk_sched_syn (before)  64      130,958    15,816       −568.2     +17.3      +32.1
stk_sched_syn (window)  64      175,060    21,099       −728.1     −728.1     +32.1
stk_sched_syn           64      174,714    21,093       −140.6     +266.9     +32.1
stk_sched_syn_small     16      49,276     6,179        +144.9     +235.7     +32.1
======================= ======= ========== ============ ========== ========== =========

The row marked before is the scheduler before the policies of section 8, on
the same harness, for comparison. Its worst path runs from ``stk_bank`` to
``col_cmd_o`` (a port path), and its worst register-to-register path has
+17.3 ps. The row marked window is the design of the ``stk_sched_syn`` row
with one difference: the activate window of section 8.3 was then counted in
the cycle of the row choice by a chain of 63 saturating steps. That chain, from the active T_FAW register of
``stk_bank`` through the count and the row candidates to the row command
register, failed at −728.1 ps, and the count now has its own registered stage
of groups of eight.

At 64 entries the design of these runs fails only on a port-to-port path of the
harness, from ``enable_i`` through the column picker to ``col_cmd_o``
(−140.6 ps), which has 40 percent of the period. In the channel ``enable_i``
comes from a register and ``col_cmd_o`` goes to a register, so this path is
not the one the channel sees, but no run of the channel itself has been made.
Every register-to-register path meets timing. The worst of them (+266.9 ps)
starts at the phase register of an entry and ends at the row command register
through the row candidates and the row select. The worst path into the
scheduler from ``ref_req_i`` has +127.9 ps.

At 16 entries the worst paths run from ``enable_i`` through the column picker
to ``col_cmd_o`` and ``wr_issue_o`` (+144.9 ps), port-to-port paths of the
harness. The worst register-to-register path starts at a spacing register of
``stk_bank`` and ends at the row command register through ``ready_next_i``
and the row select (+235.7 ps). A 16-entry run of an earlier form of this
design, which masked the column request vector by level before the age select
and counted the issuing ACT in the activate window, failed at −428.1 ps from
``ref_req_i`` to the row command register and at −418.1 ps from
``sched_cfg_i`` to ``col_cmd_o``. That is why the levels are ranked from
registered state and the pass limit and the window count are registered.

The commands are ``make synth SYN_TOP=stk_sched_syn_small SYN_F=dv/sched/syn/stk_sched_syn.f BUILD=build/sched``
and, for 64 entries, ``make synth SYN_TOP=stk_sched_syn SYN_F=dv/sched/syn/stk_sched_syn.f BUILD=build/sched SYNTH_HIERARCHICAL=1``.

The channel with the register stage on the committed timing set (section 4
of the timing datasheet), before the latency-class pass rule of section 8.4,
was synthesized by ``make synth SYN_TOP=stk_chan SYN_F=rtl/chan/stk_chan.f
SYNTH_HIERARCHICAL=1``: 347,349 cells and 48,305 um^2, worst setup slack
-36.7 ps and worst register-to-register slack +413.5 ps. The worst path runs
from bit 2 of RL in ``chan_ctrl_i``, which the SDC gives 30 % of the period as
input delay, through the scheduler and the power-state machine into the
precharge timers of ``stk_bank``. RL is static once init starts, so a register
stage at the channel boundary would remove the path, but it was not made.

The run before it, with both rank matrices and the RMW-read rule, gave
346,989 cells and 48,233 um^2, worst setup slack +23.7 ps and worst
register-to-register slack +415.9 ps. The worst path ran from the channel
control input through the issue path into the precharge timers of
``stk_bank``, and the worst endpoint of the scheduler is the row command
register (+70.1 ps). The channel run before that, with the earlier row select,
gave −106.1 ps on a path from the same input to the row command register
(+273.3 ps register to register). A first channel run gave −663.3 ps on a
path from the column pick through the RMW idle flag and the power-state
machine into the bank timers; the idle flag no longer counts the write issued
in the cycle, which is covered by the scheduler's own idle flag.

13 Verification
===============

The checks are listed below. ``make test-sched`` runs ``test-sched-live`` and
then the testbench on seed 1 (``SCHED_SEED`` selects another). ``make
formal-sched`` runs the SymbiYosys tasks ``prove``, ``cover``, ``live_k``
and ``live_cover`` of dv/sched/stk_sched.sby, and ``make formal-sched-live``
runs ``live``, which is not part of ``make formal``.

================= ===========================================================================
Target            What it checks
================= ===========================================================================
test-sched        Class-based Verilator testbench at 64 entries with a bank model (random
                  readiness, bank state from the issued commands), a refresh model, an
                  RMW and write-buffer model, an independent same-address order
                  reference and a policy model. It checks the order of final commands,
                  every request completed exactly once, RMW read before write, tags at
                  exactly ``rl_i`` with their entry, ``loc`` and ``scrub``, credits and
                  slots never exceeded, auto-precharge (section 6.3), R6 blocking, skipped
                  banks, readiness and slots, hold and enable, reset in mid-traffic with an
                  enqueue in the first cycle after it, a 5,000-cycle age bound and a
                  2,000-cycle progress watchdog. Requests carry random tenants, 10 percent
                  latency class, and 30 percent of RMWs are scrubs, half of them skipped.
                  The policy model steps the batch direction (section 8.2), the age-capped
                  set and the occupancy outputs (section 11) from the entry events and
                  compares them with the design in every cycle of every phase.
formal-sched      SymbiYosys at 4 entries, 2 response credits and 2 old-data slots.
                  Task ``prove``: bank state, readiness, refresh, hold, enable and
                  ``sched_cfg_i`` free in every cycle. abc pdr proves, without a depth
                  bound, that no column command issues while an older same-line entry it
                  depends on has not issued its final command or been skipped, that every
                  command belongs to a pending entry in the right phase and addresses its
                  line, that a held entry is never offered, that every pending entry stays
                  queued with its address, and that a PRE issues only to an open bank and
                  an ACT or REFPB only to a closed one. Requests are limited to two banks,
                  two rows and two columns, with the latency class and scrubs free.
                  Task ``cover`` reaches reads, writes and RMW writes that waited on a
                  dependency, a full queue and a registered PRE dropped because its bank
                  closed.
formal-sched-live Bounded wait on the harness dv/sched/formal/stk_sched_live_fv.sv at 2
                  entries, 1 old-data slot and 1 response credit, with requests to banks
                  0 and 1 of bank group 0, rows 0 and 1 and columns 0 and 1. Every command
                  is always ready, the bank state follows the issued commands, there is no
                  refresh, hold or power state, a credit returns in the cycle after its
                  read, and old lines and write-buffer frees come back within 2 cycles.
                  Caps of 2, 4 and 6 cycles, LC_WAIT 3, LC_PASS_MAX 1, WR_BATCH 3, 1, 2,
                  T_FAW 8, ``rl_i`` 2 and IDLE_CLOSE 0. A free input chooses any request
                  at its enqueue, and the tasks prove that it issues its final command,
                  or is skipped, within the bound W of section 8.4 (33 cycles here),
                  together with the harness's strengthening invariants. Task ``live_k``,
                  k-induction (smtbmc) at k = 22 with a 20-minute limit, proves it
                  without a depth bound and runs in ``make formal-sched``, with
                  ``live_cover``, which shows a 20-cycle wait and the reservation
                  reached. ``make formal-sched-live`` runs task ``live``, the same
                  properties by abc pdr with a 45-minute limit. It has timed out with the
                  bound open, so that target fails (Stikine-HBMC Top-Level Verification,
                  section 9.3).
test-sched-live   The properties of the bounded-wait harness as concurrent assertions in
                  Verilator. dv/sched/formal/tb_sched_slot_livelock.sv runs the old-data
                  slot livelock of section 7.3 at 3 entries and 1 old-data slot, and every
                  request must issue its final command within W (45 cycles) with the queue
                  empty after 200 cycles. dv/sched/formal/tb_sched_live.sv drives the
                  harness with random requests that follow its environment rules, at 2 and
                  3 entries, 1 old-data slot and 1 response credit, for 50,000 cycles on
                  seeds 1, 2 and 3. W is 33 cycles at 2 entries and 45 at 3, and a run
                  with fewer than 1,000 final commands fails.
                  dv/sched/formal/tb_sched_resv_service.sv replays at 2 entries a case in
                  which a latency-class RMW read passed a reserved RMW read and took the
                  only old-data slot, so the reservation lasted 14 cycles against S = 12.
                  The reservation must end within S (section 8.4).
================= ===========================================================================

The directed phases of ``test-sched`` are listed below. Every expected value
comes from the testbench's own model of the rules in this datasheet.

=========== =================================================================================
Phase       Stimulus and check
=========== =================================================================================
stream      64 row hits queued while issue is disabled give 64 column commands in 64
            consecutive cycles
rmwslot     The old-data slot deadlock of section 7.3 under urgent refresh; all 17 RMWs
            complete
colprio     Writes, reads and latency-class reads to one open row. Every column command
            must be the model's choice by level and age (section 6.1).
colaged     The same after the writes pass an age cap of 20 cycles, so level 3 is used
rowprio     Misses to five closed banks (plain, age-capped write, two latency-class,
            plain). The ACT order must follow the row priority of section 7.2.
rowgrp      Reads to closed banks 0, 1 and 2 (bank group 0), 4 and 5 (group 1) and 8
            (group 2), queued oldest first while issue is disabled. The ACTs must go to
            banks 0, 4, 1, 5, 2 and 8, as the model predicts, where age alone would give
            0, 1, 2, 4, 5 and 8 (section 7.2).
rowdirr     A read, two writes and a read to closed banks of four bank groups, oldest
            first, in read mode. The ACTs must go to the older read and then to the
            younger read, ahead of both writes, and follow the model's order.
rowdirw     Two reads and then two writes to closed banks of four bank groups, with
            WR_BATCH.HIGH 2 so that the channel is in write mode. The two writes, the
            youngest entries, must be activated first, in the model's order.
rowstrm     Misses to eight closed banks give eight ACTs in eight consecutive cycles
refspare    Misses to eight closed banks and a per-bank refresh that is not urgent for
            bank 10, which has no queued work. Readiness refuses every ACT in the
            cycle after the second ACT. The REFPB must issue in exactly that cycle
            and the ACTs in every other cycle from the first, as the model
            predicts (section 7.5).
refbusy     A per-bank refresh that is not urgent for bank 0 while a miss to bank 0
            is queued. The REFPB must come after the read of that miss.
refidle     As refspare with no refused cycle. The REFPB must issue in the first
            cycle after the eighth ACT.
lcact       A latency-class miss whose ACT is refused for 60 cycles and twelve other
            misses. No other ACT may take the fourth place of a window (section 8.3),
            and the window must reach three ACTs while the miss waits.
bounded     A write to row 10 of a bank behind a stream of reads to row 3, one in three
            of the latency class, with PRE legal only 4 quiet cycles after a column
            command. The write must issue within C + 3 + S (section 8.4), no younger
            column command except latency-class passes may reach the bank once the
            reservation holds, and at most LC_PASS_MAX pass. A concurrent assertion in
            ``tb_sched`` checks the running wait against the bound.
idlescrb    A skipped scrub leaves its row open. The PRE of the idle timeout must issue
            exactly IDLE_CLOSE + 2 cycles after the skip.
batch       Random traffic at WR_BATCH 6, 2, 4. Write mode must be entered by the high
            watermark and by an empty read queue, left at the low watermark, and held by
            the minimum batch, all as the policy model predicts.
lcwait      Random traffic at WR_BATCH 4, 1, 16 and LC_WAIT 10 with 5 percent latency
            class. The latency-class turnaround must occur.
aging       Random traffic to two banks with caps of 16, 40 and 60 cycles, LC_PASS_MAX 1
            and a PRE gap of 3 cycles, so reservations are frequent
``hitact*`` A read Y of row 3 to a closed bank and a read X enqueued in the cycle of
            Y's ACT (``hitacte``) or one cycle earlier, so that the ACT falls in X's
            staging cycle (``hitacts``). Y must issue RD and X RDA. With X on row 10
            (``hitactoe``, ``hitactos``) Y issues RDA and X takes its own ACT. In
            ``hitactd`` readiness refuses Y's registered ACT in X's enqueue cycle. The
            ACT is chosen again in that cycle (section 7.1) and issues in X's staging
            cycle, so Y issues RD and X RDA.
``hitpre*`` A miss to row 10 precharges open row 3, and a read of row 3 is enqueued
            (``hitpree``) or staged (``hitpres``) in the cycle of the PRE. Both must take
            their ACT and RDA in age order. In ``hitpreos`` the PRE goes to another
            bank, and the staged read keeps its hit.
``hitref*`` An urgent all-bank refresh with row 3 open, and a read of row 3 enqueued
            (``hitrefe``) or staged (``hitrefs``) in the cycle of the PREA. PREA,
            REFAB, the read's ACT and its RDA must follow.
``hitpwr*`` A read settled on open row 3 while the scheduler is held, and a second read
            enqueued (``hitpwre``) or staged (``hitpwrs``) in the cycle of a
            power-entry PREA on ``close_i``. After the hold one ACT must open the row,
            and RD and RDA follow.
``hitcol*`` A read Y issues RDA in the enqueue cycle of a read of its row
            (``hitcole``), which takes its own ACT, or of another bank's open row
            (``hitcolo``), which keeps its hit. In ``hitcolrd``, ``hitcolwr`` and
            ``hitcolrm`` the column command of a read, a write or an RMW Y of row 3 is
            held back until the staging cycle of a read of the row (of Y's line for
            the write). Y must issue without auto-precharge and the read with it,
            except that behind the RMW the read issues RD and the RMW's WRA comes last.
            In ``hitcoln`` two reads wait on row 3 and a third is enqueued in the cycle
            of the first RD, so the three issue RD, RD and RDA.
hitdrain    The hold of a timing commit drops the registered ACT of a read, and a read of
            its row is enqueued in that cycle. A drain PREA on ``close_i`` meets a read
            staged and a read enqueued on the open row of another bank. After the hold
            both banks take their ACT, and each pair issues RD and then RDA.
hitreset    Reset falls in the staging cycle of a second hit on open row 3. After it, a
            read in the first cycle and a read staged in the cycle of its ACT must
            issue ACT, RD and RDA.
=========== =================================================================================

In the staged-hit phases (the last seven rows, 20 cases) the row-hit state of an entry
changes in its enqueue cycle or in its staging cycle. Every command of the case,
its cycle and its auto-precharge bit must equal the testbench's timeline of
sections 4.1, 5.2, 6.3 and 7.1, in which every command is ready unless the case
holds it back.

Mutants m14 (idle-close count) and m30 (bank mask of the registered row
command) were applied to copies of ``stk_sched_row.sv``. ``idlescrb`` fails on
m14, and ``rowstrm`` and ``lcact`` fail on m30.

The concurrent assertions of the scheduler cover the same properties in
simulation: dependency completeness, no issue with a dependency, no issue of an
entry that is not pending, free entry offered, hit bits exact, PRE to an open
bank and ACT or REFPB to a closed one, column level 3 served first, no command
of an entry the reservation blocks, skips only for scrubs, and a one-hot
reserved entry that is never itself blocked. For the spare-cycle refresh they
check that it issues only when the registered command does not, only as
requested and to a bank without pending entries, a REFPB only to a closed bank,
a PRE only to a bank the column picker skips, and that its bank is never the
bank of the chosen row entry. A row entry in the bank of the registered
command is chosen only when that command is an ACT that does not issue.
