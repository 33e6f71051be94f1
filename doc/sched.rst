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
Read tags leave through a FIFO that is popped exactly RL cycles after the RD.

.. code-block:: text

    enq_req_i ──> entry fields ──> enqueue stage ──> dep_q, hit_q
                                   (compare, bypass)      │
    ready_now_i ──> column picker (age select) ──> col_cmd_o, wr_issue_o
                          │                                └──> tag FIFO ──> rd_return_*
    ready_next_i ──> row picker (age select) ──> command register ──> row_cmd_o

The modules are ``stk_sched`` (queue, enqueue stage, column picker, credits),
``stk_sched_age`` (age matrix and oldest-first selects), ``stk_sched_row``
(row command register, refresh, idle close) and ``stk_sched_rdret`` (read-return
FIFO on a delay line of the issue strobe).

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
``row_cmd_o``             out  Issued row command, with its slot.
``col_cmd_o``             out  Issued column command, with its slot.
``idle_close_i``          in   IDLE_CLOSE register, 0 disables the timeout.
``rl_i``                  in   RL in controller cycles (2 to 31).
``rsp_credit_return_i``   in   One line left the channel response buffer.
``rmw_free_i``            in   ``stk_rmw`` released an RMW old-data slot.
``wbuf_free_i``           in   ``stk_rmw`` read an entry's write data.
``wr_issue_o``            out  Entry and old-data slot of the WR or WRA issued
                               in this cycle.
``rmw_done_i``            in   The old line of an RMW entry is in the RMW buffer.
``rd_return_valid_o``     out  A read line is due from the PHY in this cycle.
``rd_return_tag_o``       out  Tag of that line.
``idle_o``                out  No entry is allocated and no read is in flight.
``busy_o``                out  At least one entry waits for its final command.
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
kind            Read, write or RMW (a write with ``partial`` set)
phase           READ (waits for its RD), WAIT (RMW waits for its old line) or
                WRITE (waits for its WR)
bank, row, col  Line address
port, slot      Host port and response slot, copied into the read tag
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
because its write-buffer line is in use until then. An entry freed at the end
of cycle N is offered from cycle N + 2.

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
dependents until its write has issued.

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
of every entry of the bank. An entry in the enqueue stage takes its hit bit from
``bank_state_i`` and then applies the commands of the same cycle, so a request
enqueued in the cycle of an ACT, PRE or auto-precharge to its bank sees the bank
state after that command.

6 Column picker
===============

6.1 Candidates
--------------

In each cycle, an entry is a column candidate when all of the following hold:

* it is pending and settled, its dependency vector is clear and its hit bit is
  set,
* its bank is not skipped (section 6.2),
* for phase READ, ``ready_now_i[bank].rd.ok`` is set and a credit is free (a
  response credit for a read, an old-data slot for an RMW),
* for phase WRITE, ``ready_now_i[bank].wr.ok`` is set,
* ``enable_i`` is high and ``hold_i`` is low.

The oldest candidate issues, at the slot given by ``ready_now_i``. The picker
adds no gap of its own, so column commands can issue in consecutive cycles. Age caps, write batching and the latency class will add priority
levels ahead of age. Until then nothing bounds the wait of an entry whose row
is kept closed by younger row hits.

6.2 Skipped banks
-----------------

The column picker skips the bank of the registered row command when it is a PRE
or REFPB, and every bank when it is a PREA or REFAB. It does so whether or not
the row command is legal in the cycle. It also skips every bank that an urgent
refresh request covered in the previous cycle. This mask is registered so that
``ref_req_i`` does not reach ``col_cmd_o`` in the same cycle, so one column
command can still go to a bank in the first cycle its refresh is urgent.

6.3 Auto-precharge
------------------

A column command carries auto-precharge when no other pending entry hits the
same bank and row, counting the entry in the enqueue stage when the bank is
open on its row. An RMW read never carries auto-precharge, because its own
write needs the row. In terms of the ports, a command issued in cycle N is RDA
or WRA exactly when no other request enqueued before cycle N, and still waiting
for its final command, has the same bank and row, and the command is not the
read of an RMW.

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
no other command for its bank, and no all-bank command at all.

7.2 Priority
------------

The row picker chooses, in this order:

1. An urgent refresh. An all-bank refresh issues PREA while any bank is open and
   then REFAB. A per-bank refresh issues PRE while its bank is open and then
   REFPB. While it waits, no ACT goes to the banks it covers, and no column
   command from its second urgent cycle on (section 6.2).
2. A refresh that is not urgent, in the same way, but only while the banks it
   covers hold no pending entry.
3. For the oldest pending, settled and dependency-free entry that does not hit
   and is not waiting for its old line, an ACT when its bank is closed, or a
   PRE when its bank is open on a row that no issuable entry hits (section
   7.3). Entries whose command is not ready in the next cycle are passed over.
4. A PRE of an open bank that no pending entry has hit for ``idle_close_i``
   cycles (lowest bank first). An ``idle_close_i`` of 0 disables this.

An all-bank refresh that may go ahead keeps every lower choice out, so the
command register empties and PREA or REFAB can be chosen. MRS and power
commands are not issued here.

7.3 Row hits that keep a row open
---------------------------------

A pending, settled entry that hits the open row keeps that row open against
older entries of the bank only while it can issue. It can issue when its
dependency vector is clear and, for an RMW in phase READ, an old-data slot is
free. A hit in phase WAIT or WRITE keeps the row. The rule is needed because an
RMW that holds the last old-data slot and needs another row of the bank would
otherwise wait forever for an RMW read on the open row, which in turn waits for
that slot. Entries that depend on such a read hit the same row, so they must
not keep it either. The state can be reached after an urgent refresh closes the
row of RMWs that are waiting for their old lines.

The idle-close timer (item 4 of section 7.2) still counts every settled hit,
whether or not it can issue.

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

8 Writes and read-modify-write
==============================

A WR or WRA is reported on ``wr_issue_o`` in the same cycle, with the entry and,
for an RMW, its old-data slot. An RMW issues its RD with a tag that has ``rmw``
set and carries the entry and slot. After ``rmw_done_i`` names the entry it is
in phase WRITE from the next cycle and issues its write like any write.

9 Read return
=============

Every RD and RDA pushes its tag into a 32-place FIFO, and the issue strobe
enters a 31-stage delay line. ``rd_return_valid_o`` is the strobe delayed by
``rl_i`` cycles, so it is high exactly RL cycles after the RD, and it pops the
FIFO. The PHY's read-valid is never used. At one read per cycle and RL = 31 the
FIFO holds at most 31 tags.

10 Timing
=========

The column loop (``ready_now_i``, candidate vector, age select, one-hot field
select, ``col_cmd_o`` and the state updates) is one cycle. Its inputs besides
``ready_now_i`` are registered, and the per-entry readiness is a 16-way select
by the registered bank. The row picker works wholly from registered state, and
so does the urgent-refresh mask of the column picker (section 6.2). The
dependency compare has its own stage (section 4.1).

10.1 Synthesis
--------------

The scheduler is synthesized together with ``stk_bank``, which computes
``ready_now_i`` and ``bank_state_i`` from its registered timers and takes the
scheduler's commands back, so the column loop is timed as it runs in the
channel. The synthesis harness ``dv/sched/syn/stk_sched_syn.sv`` connects the
two, with the queue depth as a parameter, and ``dv/sched/syn/stk_sched_syn_small.sv``
sets it to 16 entries. The harness is not part of the product. Both are listed
in ``dv/sched/syn/stk_sched_syn.f``. The runs use the shared ASAP7 set-up at
360 MHz (2,780 ps), in which every port keeps 30 percent of the period.

The runs are listed below. Slack is before placement, setup at WC and hold at
BC.

===================== ======= ========== ============ ========== ========== =========
Top                   Entries Cells      Area (um^2)  Setup (ps) Reg to reg Hold (ps)
===================== ======= ========== ============ ========== ========== =========
stk_sched_syn         64      stopped    \-           \-         \-         \-
stk_sched_syn_small   16      50,941     6,114        +130.0     +1,293.3   +32.3
===================== ======= ========== ============ ========== ========== =========

The 16-entry run took 17 minutes of synthesis on a shared host, almost all of
it in ABC technology mapping. The 64-entry run was stopped by its 50-minute
limit after 46 minutes in ABC, which had been given 153,175 generic gates
against 73,740 for the 16-entry run. It ran on the RTL before the urgent-refresh
mask was registered, so it must be repeated, and timing closure at the shipped
depth of 64 is not measured.

At 16 entries the worst paths run from ``enable_i`` through the column picker
to ``wr_issue_o`` and ``col_cmd_o`` (+130.0 ps). They are port-to-port paths
of the harness, whose budget of 40 percent of the period is tighter than the
channel gives them. The worst register-to-register path starts at
``last_col_valid`` of ``stk_bank`` and ends at its ``auto_wait_q`` (+1,293.3 ps).
An earlier 16-entry run failed at -80.8 ps from ``ref_req_i`` to ``col_cmd_o``,
through the urgent-refresh mask of the column picker, which is why that mask is
now registered.

The command is ``make synth SYN_TOP=stk_sched_syn_small SYN_F=dv/sched/syn/stk_sched_syn.f``
(``SYN_TOP=stk_sched_syn`` for 64 entries).

11 Verification
===============

The checks and results are listed below.

=============== ===========================================================================
Target          What it checks
=============== ===========================================================================
test-sched      Class-based Verilator testbench at 64 entries with a bank model (random
                readiness, bank state from the issued commands), a refresh model, an
                RMW and write-buffer model and an independent same-address order
                reference. It checks the order of final commands, every request completed
                exactly once, RMW read before write, tags at exactly RL, credits and
                slots never exceeded, auto-precharge (section 6.3), R6 blocking, skipped
                banks, readiness and slots, hold and enable, reset in mid-traffic with an
                enqueue in the first cycle after it, a 5,000-cycle age bound and a
                2,000-cycle progress watchdog. A directed phase queues 64 row hits and
                checks 64 column commands in 64 consecutive cycles (measured: 64 in 64).
                The directed phase ``rmwslot`` queues 16 RMWs to row A of one bank and one
                RMW to row C, raises an urgent refresh of the bank once the 16 reads hold
                every old-data slot, and requires all 17 to complete (section 7.3). It
                also reports how many registered row commands were dropped because their
                bank changed state (measured: 2 with seed 1, section 7.4).
formal-sched    SymbiYosys at 4 entries, 2 response credits and 2 old-data slots, with
                bank state, readiness, refresh, hold and enable free. abc pdr proves,
                without a depth bound, that no column command issues while an older
                same-line entry it depends on has not issued its final command, that
                every command belongs to a pending entry in the right phase and
                addresses its line, that a held entry is never offered, and that every
                pending entry stays queued with its address, and that a PRE issues only
                to an open bank and an ACT or REFPB only to a closed one. Requests are
                limited to two banks, two rows and two columns. A cover task reaches
                reads, writes and RMW writes that waited on a dependency, a full queue
                and a registered PRE dropped because its bank closed.
=============== ===========================================================================

The formal properties also run in simulation as concurrent assertions of
``stk_sched`` (dependency completeness, no issue with a dependency, no issue of
an entry that is not pending, free entry offered, hit bits exact, PRE to an
open bank and ACT or REFPB to a closed one). Bounded
starvation is not proved or tested, because it needs the age caps, which are
not yet built.
