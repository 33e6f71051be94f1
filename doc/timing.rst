.. ============================================================================
.. timing.rst
.. Timing checker, refresh and init datasheet
.. ============================================================================

##############################################
Stikine-HBMC Timing Checker, Refresh and Init
##############################################

1 Design
========

Each channel has one timing checker (``stk_bank``), one refresh unit
(``stk_ref``) and one power-state unit (``stk_power``). One init sequencer
(``stk_init``) serves all four channels.

``stk_bank`` keeps the timing state of the 16 banks of its channel. It reports
to the scheduler, for every bank and every command kind, whether the command is
legal in this cycle and at which slot, and whether it would be legal in the next
cycle. It also keeps the open row of every bank and the active copy of the
timing registers, and it applies a timing commit at a safe point.

Time is counted in DRAM clocks, four to a controller cycle. A command issued in
cycle ``c`` at slot ``s`` is placed at clock ``4c + s``. Every timing rule is a
minimum spacing between two commands: the clock of the second command minus the
clock of the first must be at least the value of the named timing register.
No spacing is built into the logic. Every one comes from the active timing
registers (Stikine-HBMC Interface Specification, section 12.3).

A bank is named by its index ``b = {bank_group, bank}``, bank group high.

``stk_bank`` is split into four modules, listed below.

========================= =====================================================
Module                    Contents
========================= =====================================================
``stk_bank``              Command decode, spacings by slot, bypass registers,
                          commit drain, bank and power state
``stk_bank_timers``       The five timers of one bank, one instance per bank
``stk_bank_chan_timers``  Bank-group timers, four-activate window and channel
                          timers
``stk_bank_ready``        Registered views and the readiness merge
========================= =====================================================

2 Timing rules
==============

2.1 Pair rules
--------------

The rules are listed below. "Same group" includes the same bank, so a pair of
commands to one bank is also held to the same-group spacing. RD includes RDA and
WR includes WRA. A column command is RD or WR.

============== ============== ===================== =================================
First          Second         Scope                 Spacing
============== ============== ===================== =================================
ACT            RD             same bank             T_RCD_RD
ACT            WR             same bank             T_RCD_WR
ACT            PRE            same bank             T_RAS
ACT            ACT            same bank             T_RC
ACT            ACT            same group            T_RRD_L
ACT            ACT            other group           T_RRD_S
ACT            ACT            channel               T_FAW, counted from the fourth
                                                    ACT before
PRE            ACT            same bank             T_RP
PRE            REFPB          same bank             T_RP
RD             PRE            same bank             T_RD2PRE
WR             PRE            same bank             T_WR2PRE
column         column         same group            T_CCD_L
column         column         other group           T_CCD_S
RD             WR             channel               T_RD2WR
WR             RD             same group            T_WR2RD_L
WR             RD             other group           T_WR2RD_S
REFPB          ACT, REFPB     same bank             T_RFC_PB
REFPB          ACT, REFPB     other bank            T_RREFD
REFAB          any            channel               T_RFC_AB
MRS            any but MRS    channel               T_MOD
PDX            any            channel               T_XP
SRX            any            channel               T_XS
PDE            PDX            channel               T_CKE
SRE            SRX            channel               T_CKE and T_CKESR
============== ============== ===================== =================================

Commands that act on every bank are held to the rules of their per-bank form.

* PREA counts as a PRE to every bank, both as the first and as the second
  command of a pair.
* REFAB, MRS, PDE and SRE count as an REFPB to every bank where they are the
  second command of a pair. They wait T_RP after every precharge, T_RFC_PB after
  an REFPB, and T_RREFD after an REFPB to another bank.

The interface specification does not list the precharge and REFPB rules that
end at REFAB, MRS, PDE and SRE. They are enforced here because a device enters
these commands only with every bank idle.

2.2 Auto-precharge
------------------

RDA and WRA are a column command followed by a hidden PRE to the same bank. The
PRE is placed at the first clock, after the column command, at which every rule
ending at a PRE to that bank is met (T_RAS after the ACT, T_RD2PRE after every
RD and T_WR2PRE after every WR, this column command included). The rules that
start at a PRE then apply from that clock. The bank is closed from the cycle
after the RDA or WRA.

2.3 State rules
---------------

Besides the spacings, each command needs the bank and power state below. The
state is the one seen at the start of the cycle.

=============================== ==============================================
Command                         Needs
=============================== ==============================================
ACT, REFPB                      bank closed
PRE, RD, WR                     bank open
PREA                            nothing more
REFAB, MRS, PDE, SRE            every bank closed
PDX                             power-down
SRX                             self-refresh
=============================== ==============================================

Every command except PDX and SRX also needs the channel to be out of
power-down and self-refresh. While a commit is pending (``hold_o`` high) only
the commands of its drain are ready: PREA, REFAB and REFPB outside the power
states, and PDX in power-down. SRX waits until the commit is applied.

2.4 Commands in one cycle
-------------------------

One row command and one column command can be issued in the same cycle. All
rules apply to this pair as to any other, but readiness is computed from the
commands of earlier cycles only. The scheduler must therefore not issue a column
command together with a PRE or REFPB to its bank, or together with PREA, REFAB,
MRS, PDE, PDX, SRE or SRX. The assertions of ``stk_bank`` check this.

3 Readiness
===========

3.1 Ports
---------

The ports of ``stk_bank`` are listed below.

===================== ====== ======================= =========================================
Port                  Dir    Type                    Meaning
===================== ====== ======================= =========================================
``timing_shadow_i``   in     ``stk_timing_t``        Shadow timing registers
``commit_req_i``      in     logic                   Pulse, apply the shadow at the next
                                                     safe point
``commit_allow_i``    in     logic                   The channel allows the copy (no
                                                     refresh owed, not in power-down)
``commit_pending_o``  out    logic                   A commit is waiting or draining
``hold_o``            out    logic                   Scheduler must issue nothing
``timing_o``          out    ``stk_timing_t``        Active timing registers
``row_cmd_i``         in     ``stk_row_cmd_t``       Row command issued in this cycle
``col_cmd_i``         in     ``stk_col_cmd_t``       Column command issued in this cycle
``bank_state_o[b]``   out    ``stk_bank_state_t``    Open flag and open row
``ready_now_o[b]``    out    ``stk_bank_ready_t``    ACT, PRE, RD, WR, REFPB in this cycle
``ready_next_o[b]``   out    ``stk_bank_ready_t``    The same for the next cycle
``chan_now_o``        out    ``stk_chan_ready_t``    PREA, REFAB, MRS, PDE, PDX, SRE, SRX
``chan_next_o``       out    ``stk_chan_ready_t``    The same for the next cycle
===================== ====== ======================= =========================================

RDA and WRA are ready exactly when RD and WR are. The reset value of the
active timing is the reference set.

3.2 Timers and slots
--------------------

Every rule is kept as a timer holding the earliest legal clock of the second
command, counted from slot 0 of the current cycle. A timer counts down by four
at every cycle and stops at zero. When a command is issued at slot ``s``, every
timer it starts is raised to ``s + t - 4`` for the next cycle (``t`` the
spacing), unless it already holds more. The timers are kept per bank (ACT to
ACT, precharge and refresh to ACT, ACT and column to PRE, ACT to RD, ACT to WR),
per bank group (ACT to ACT, column to RD, column to WR), and per channel (the
four-activate window, the REFAB, PDX and SRX spacings, T_MOD, T_CKE and the
self-refresh exit).

A command is ready in this cycle (``ready_now``, ``ok`` set) when every timer
it waits on is below 4. Its ``slot`` is then the largest of the low two bits of
those timers, which is its earliest legal slot. It is also legal at any later
slot of the cycle. A command is ready in the next cycle (``ready_next``) when
every such timer is below 8, and its ``slot`` is the slot it would have then.
Both views assume that nothing more is issued in this cycle and that the bank
state does not change.

The commands of a cycle are not added to the stored timers at once. They are
registered, with their spacings already chosen for their slot, and the stored
timers take them one cycle later. The issued command therefore reaches only
registers, which keeps adders and comparators out of the loop from readiness
through the pickers to the timers.

Readiness itself leaves registers through a short merge. Every timer module
computes, from the value it is about to store, the view (``ok`` and ``slot``)
that the stored value will give in the next cycle, and ``stk_bank_ready``
registers it. A timer value ``v`` counted from slot 0 of this cycle is ready in
the next cycle when ``v`` is below 8, at slot ``v - 4`` when ``v`` is at least
4, and ready in the cycle after when ``v`` is below 12, at slot ``v - 8`` when
``v`` is at least 8. In a commit cycle the views come from the restart values
instead. The commands of this cycle are registered as views of their own
spacings, each with the banks and groups it applies to (interface
specification, section 13.3), and in the next cycle each readiness is the flat
merge of its registered views with the selected command views: ``ok`` is the
AND of all, and ``slot`` the largest. The all-bank merges of the PRE and
refresh views are registered as well. The merge is exact, so ``ready_now`` and
``ready_next`` equal the values computed from the timers directly.

3.3 Assertions
--------------

``stk_bank`` asserts that every issued command was ready at a slot no later
than its own, that no ACT goes to an open bank and no column command to a
closed bank, that the two lanes in one cycle follow section 2.4, and that
nothing is issued while ``hold_o`` is high. The column command carries no row,
so the check that a column command hits the open row belongs to the scheduler.

4 Timing commit
===============

A pulse on ``commit_req_i`` sets ``commit_pending_o`` and ``hold_o`` from the
next cycle. While they are high the scheduler issues nothing, and only the
commands of the refresh drain are ready (section 2.3). ``stk_power`` issues
them (section 5.4). The shadow is copied into the active timing in the first
cycle in which ``commit_allow_i`` is high, every timer reaches zero at its
edge, no command is issued, and no command was issued in the cycle before.
The timers include the four-activate window of the newest ACT and the hidden
PRE of every auto-precharge. The timer condition is evaluated a cycle ahead
and registered, which is why the cycle before must be free of commands as
well. ``stk_chan`` drives ``commit_allow_i`` high while the owed refresh count
is zero or below and the channel is not in power-down, so every restart starts
with no refresh owed. From the following cycle every timer restarts as if
every command (ACT, PRE, PREA, RD, WR, REFPB, REFAB, MRS, PDE, PDX, SRE and
SRX) had been issued to every bank at slot 0 of that cycle, with the new
values. ``hold_o`` drops in the same cycle. The first command of each kind
therefore waits its full new spacing, whether the timing was lengthened or
shortened. The restart counts four ACTs for the window and no hidden PRE.

The restart includes T_RFC_AB and T_XS, so no command is ready for about
``max(T_RFC_AB, T_XS, T_XP) / 4`` cycles after a commit (130 cycles at the
reference set). A refresh can wait up to S of the refresh rule (interface
specification, section 8.3), which the rule allows for.

A commit request that arrives while a commit is pending is merged into it, and
the copy takes the committed set as it is in the copy cycle. ``stk_regs``
captures that set from the shadow registers at each accepted COMMIT.TIMING, so
writes to the shadow registers after the COMMIT never reach the channels
before the next COMMIT. A request in the copy
cycle itself starts a new drain. ``ready_next`` of the commands the scheduler
issues is low while ``hold_o`` is high and does not anticipate a hold that
starts in the next cycle.

An MRS from ``stk_init`` needs ``hold_o`` low, like every command outside the
drain. ``stk_chan`` registers each cycle whether an MRS is ready at slot 0 and
no commit pulse is arriving (``mrs_ready_o``), and ``stk_init`` sends an MRS
only while this flag is high in every channel. A commit made before init
therefore delays the MRS sequence until its restart ends. Commits are refused
while init is busy (interface specification, section 12.1).

``stk_chan`` registers the committed set and the commit pulse of ``stk_regs``
before they reach ``stk_bank``, because the set fans out to every bank timer
of the channel. The drain therefore starts one cycle after the pulse of
``stk_regs``. The channel's ``timing_pending_o`` includes the registered pulse,
so STATUS.TIMING_PENDING stays set without a gap from the commit to the copy.

The channel control fields (RL, WL, the refresh mode and limits, IDLE_CLOSE),
the power-state fields (POWER_CTRL, PD_IDLE, SR_IDLE) and the scheduling-policy
fields of the active QoS set are registered at the ``stk_chan`` boundary in the
same way, because they reach deep into the scheduler, the refresh unit and the
power-state machine. A change to any of them is in force in the channel one
cycle after it is in force at the outputs of ``stk_regs``. RL, WL and the
refresh fields are static and written before init, so the added cycle is seen
only in IDLE_CLOSE, the power fields and the policy fields.

5 Refresh
=========

5.1 Credit
----------

``stk_ref`` counts refresh credit from the first cycle in which ``enable_i`` is
high, which is when init completes. In all-bank mode (REFRESH.MODE = 0) one
credit is earned every T_REFI DRAM clocks. A phase accumulator adds 4 at every
cycle and earns a credit each time it reaches T_REFI, so the average interval
is exact. In per-bank mode (REFRESH.MODE = 1) the accumulator adds 64, so one
REFPB credit is earned every T_REFI / 16 clocks on average.

At most one credit is earned per cycle, so a T_REFI below 4 (below 64 in
per-bank mode) gives one credit per cycle. The phase carries across a timing
commit. When a commit shortens T_REFI to or below the phase already reached,
one credit is earned in the first cycle of the new set and the phase restarts
from zero, so the next credit is a whole new T_REFI later. Keeping the excess
instead would bring that credit early, which the restart budget of the
refresh rule (two whole intervals after the copy) does not hold. The
``stk_ref`` test of ``make test-bank`` checks the credit times after a commit
that shortens T_REFI from 5,616 to 3,000 at a phase of 5,000.

5.2 Owed count and request
--------------------------

The owed count is the number of credits earned minus the refreshes issued
(REFAB in all-bank mode, REFPB in per-bank mode). It is negative when refresh
has been pulled in. ``owed_o`` shows it as a 5-bit two's complement number. In
per-bank mode, owed counts REFPB commands, and the limits below apply to them.

With ``P`` = REFRESH.POSTPONE_MAX and ``L`` = REFRESH.PULLIN_MAX, the request
is defined as follows.

* ``urgent`` is set while owed is at least ``P``.
* ``valid`` is set while ``urgent`` is set, or while ``busy_i`` is low and owed
  is greater than ``-L``.
* ``per_bank`` follows REFRESH.MODE. In per-bank mode ``bank`` is the bank
  chosen for the next REFPB (section 5.3).
* With ``flush_i`` high (power-state entry), ``valid`` is also set while owed is
  above zero.
* In per-bank mode ``valid`` is also set while owed is above zero and the
  registered ``bank_pending_i`` bit of ``bank`` is clear, whether or not the
  channel is busy.

In all-bank mode, refresh is postponed until owed reaches ``P`` while the
channel is busy. In per-bank mode a busy channel is asked for each owed REFPB
as soon as the chosen bank has no queued work, and the scheduler issues it only
in a row-lane cycle that no other command uses (channel scheduler datasheet,
section 7.5). Refresh is postponed to ``P`` only while every bank left in the
round has queued work, or while the row lane has no free cycle. While the
channel is idle, refresh is requested until ``L`` refreshes are done ahead. The
request is computed from owed as it stands at the start of the cycle, so a
refresh issued in this cycle is seen in the next one.

Owed never exceeds ``P + 1`` when the scheduler issues the refresh within one
interval of the request becoming urgent, and at once when owed has reached
``P + 1``. ``stk_ref`` asserts that owed stays within ``-L`` and ``P + 1``, that
every refresh issued was requested, that a REFPB goes to the requested
bank, and that a request on a busy channel below ``P`` is a per-bank request
with owed above zero for a bank with no queued work.

``overrun_o`` pulses for one cycle when owed first passes ``P + 1``. It feeds
REFRESH_OVERRUN and can occur only when the scheduler breaks the rule above.

5.3 Per-bank choice
-------------------

``stk_ref`` keeps the set of banks refreshed in the current round and the bank
chosen for the next REFPB (``bank_q``). The candidates are the banks not yet
refreshed. Each has a class: 0 with no queued work (``bank_pending_i``,
registered) and no open row, 1 with no queued work, 2 otherwise. The best
candidate is the lowest-numbered bank of the lowest class.

* At a REFPB the bank is marked, and ``bank_q`` takes the best candidate of the
  remaining banks. After the sixteenth REFPB the set is cleared and every bank
  is a candidate again. This choice is made for both outcomes in parallel, so
  the issued command only selects.
* Otherwise ``bank_q`` moves to the best candidate when its class is lower than
  that of ``bank_q`` and the request is not urgent.
* Disable, all-bank mode and self-refresh clear the set and choose bank 0.

``stk_ref`` asserts that ``bank_q`` is never a bank already refreshed in the
round.

5.4 Power states
----------------

``stk_power`` runs the entry and exit of power-down and self-refresh
(interface specification, section 8.5). Its states are listed below.

=========== ========== ==========================================================
State       ``hold_o`` Behaviour
=========== ========== ==========================================================
ACTIVE      0          Counts idle cycles and starts entry. While a commit is
                       pending (``commit_i``) and a refresh is owed, issues
                       PREA and then the owed refreshes (``flush_o`` high)
ENTER       1          Issues PREA, the owed refreshes (``flush_o`` high), then
                       PDE or SRE. A wake ends it without a command
DOWN        1          Issues PDX when an exit condition holds, a pending
                       commit among them
SELF        1          Issues SRX when an exit condition holds, with
                       ``self_refresh_o`` high
=========== ========== ==========================================================

Each command is issued at the slot and in the cycle given by ``ready_now`` and
``chan_now``, so every timing rule is met by construction. The commands go on
the row lane, which ``stk_chan`` gives to init first, then to ``stk_power``, then
to the scheduler. ``stk_chan`` holds the scheduler with the OR of the commit hold
and ``hold_o``. The column lane is idle whenever ``stk_power`` issues, which
``stk_chan`` asserts.

``idle_i`` is the channel idle flag: no entry in the queue, no read tag in
flight, the write buffer, read path and response buffer empty. ``stk_power``
also counts cycles since the last column command and enters only after
``quiet_cycles_i`` (max(RL, WL) + 1) of them.

``enq_valid_i`` is registered once (``admit_q``) before any use. The admission
strobe is combinational from the port heads through the arbiter, and every
command of ``stk_power`` updates the bank timers in the same cycle, so the
register keeps the path from the port queues to the bank timers within one
cycle budget. Each decision of the unit therefore sees a request admitted in
cycle A from cycle A + 1 on, as the interface specification (section 8.5)
states: the idle counts, the end of an entry, and PDX or SRX on a request.
A command of entry in cycle A still issues, and a PDE or SRE in cycle A is
followed by PDX or SRX as soon as T_CKE (and T_CKESR) allows.

6 Init
======

``stk_init`` ignores ``start_i`` unless it is idle, so a start while busy, done
or failed has no effect. A start in cycle 0 gives the following sequence.

1. ``phy_init_req_o`` is high from cycle 1 until the cycle in which
   ``phy_init_done_i`` or ``phy_init_error_i`` is seen high, or for
   INIT_TRAIN_TIMEOUT cycles when neither is seen (0 waits forever).
2. An error, or the time-out, sets ``fail_o`` from the next cycle. An error
   seen in the same cycle as done also fails. ``fail_o`` stays set until reset,
   and no MRS is sent.
3. Done starts the table in the next cycle. Entry ``i`` sends one MRS on
   ``cmd_o`` (slot 0, mode register in ``addr[15:8]``, value in ``addr[7:0]``)
   in the first cycle in which ``mrs_ready_i`` is high, and the next entry
   follows ``1 + WAIT`` cycles later, or later still while ``mrs_ready_i`` is
   low.
4. ``done_o`` is set ``1 + WAIT`` cycles after the last MRS, or in the cycle
   after training when INIT_LEN is 0, and stays set until reset.

``mrs_ready_i`` is the AND of the ``mrs_ready_o`` flags of the channels
(section 4).

``busy_o`` is high from cycle 1 until the cycle before ``done_o`` or
``fail_o``. The INIT_LEN register refuses a value above 32 with PSLVERR
(Stikine-HBMC Interface Specification, section 12.5), so a length above the
table depth reaches the unit only at its own input (``len_i``), where it plays
the whole table.

7 Verification
==============

``make test-bank`` builds one Verilator testbench that runs four tests.

The ``stk_bank`` test drives random row and column commands, each issued only
when ``ready_now`` reports it legal, at the reported slot or a later one. A
model written from section 2 keeps the clock of every command and checks every
pair rule, the four-activate window and the state rules on every command. In
every cycle it also computes when each command becomes legal, and compares this
with ``ready_now`` and ``ready_next`` for every bank and kind. A view that is
ready too early is an error, and so is a view later than legal, because the
checker is exact. A command that stays legal but not ready for 256 cycles is an
error as well. Every other traffic period is a column stream, in which
banks stay open and a column command issues in every cycle that has one ready,
so the bypass of the previous cycle's column command is exercised at every
bank relation and slot. Timing commits are requested under traffic with the
reference set and random short, long and window-limited sets, some re-requested
during the drain, and the copy cycle, hold and restart are checked against the
model. The stand-in for the channel withholds ``commit_allow_i`` at random, and
while it is withheld the drain commands that become ready are issued in one
cycle of four, so the model checks them and the copy that follows them. One reset is applied in mid-traffic. A second run injects a command one
clock early into the model and passes only if the model flags it.

The ``stk_ref`` test checks the owed count, urgency, request and chosen bank in
every cycle against the count of intervals and refreshes and against its own
model of the choice rule, with a busy channel served at random delays, an idle
channel that pulls in to the limit, no pull-in budget, a late enable and
per-bank mode. Per-bank runs with random queued work and open rows check that
every round refreshes each bank exactly once, and a run with one bank always
busy and open checks the postponement limit and round completion while that
bank is flooded. In the per-bank early run the channel stays busy with random
queued work and the stand-in takes requests that are not urgent at random, as
free row-lane cycles would. The model's request includes the per-bank rule of
section 5.2, every such REFPB must go to a bank without queued work, and at
least 16 must issue. A run with every bank busy checks that nothing is
requested before ``P``. Flush and self-refresh runs check the request at entry and the
owed count held at zero. ``overrun_o`` must stay low throughout, except in a
last run in which the stand-in stops serving refresh twice. There
``overrun_o`` must pulse exactly in the cycle in which owed first passes
``P + 1``, stay low while owed stays above it, and pulse again after owed has
fallen back and passes it a second time.

The ``stk_power`` test connects ``stk_bank``, ``stk_ref`` and ``stk_power`` to a
scheduler stand-in that serves one-bank jobs and refresh and is held by
``hold_o``. Every command of both lanes goes through the timing model of the
``stk_bank`` test, which checks T_XP, T_XS, T_CKE and T_CKESR and the power
state rules. The test keeps its own idle count and checks in every cycle that
``hold_o`` rises exactly in the cycle after the idle limit, that PDE and SRE
issue only with every bank closed, nothing owed and the data bus quiet, that
owed stays zero in self-refresh, that SR_REQ holds self-refresh against
requests, and that the reported state matches the model. The model counts a
request from the cycle after its admission. An entry must end, with no
command, in the cycle after a request, and a PDX or SRX after a request must
issue in the first cycle that its timing allows. A PDX or SRX with no exit
condition is an error. Requests arrive at random, also during entry and in the
T_XP window after PDX. Directed runs place a request in the last idle cycle of
the count, which must start an entry that ends in its first cycle, and in the
cycle of PDE and of SRE, where the command must stand. The runs cover
all-bank and per-bank refresh. A last phase in each mode requests timing
commits at random under traffic, power-down and self-refresh, at
REF_POSTPONE_MAX 1, with every other commit taking the longest T_XS that the
refresh rule accepts at the reference T_REFI (583 in per-bank and 4,095 in
all-bank mode). It checks that the commit hold matches the model, that only
PDX and the drain commands issue while a commit is pending, that the drain
issues only while a refresh is owed, that every commit is applied within
4,000 cycles and that ``overrun_o`` never pulses. The test draws from its own
xorshift generator, seeded from the simulator seed, because the four tests
share the simulator's stream and a change to one test's draws would otherwise
change the draws of the others.

A final sweep in each mode commits the set at the restart edge of the refresh
rule under constant work at REF_POSTPONE_MAX 1. All-bank mode uses T_REFI 623
with T_XS 1,127 (2 x 623 = 1,127 + 103 + 16), and per-bank mode the reference
T_REFI with T_XS 583 (8 x (583 + 103 + 16) = 5,616). One commit is made at
every cycle offset of a credit period before a credit, 156 offsets in
all-bank and 88 in per-bank mode, and each is followed for three credit
periods after its copy. The edge set is taken before ``enable_i`` rises, so
T_REFI stays fixed while the test counts owed refreshes as the interface
specification defines them (section 8.3). In every cycle the owed count of
``stk_ref`` must equal that count and stay within POSTPONE_MAX + 1, and at
least one offset must reach POSTPONE_MAX + 1. For each refresh issued at
POSTPONE_MAX + 1 the test records the cycles left before the next credit
would have passed the limit. The same sweep with T_XS past the edge (1,300 in
all-bank and 760 in per-bank mode, applied to a copy of the test) fails with
an owed count of 3.

The ``stk_init`` test checks every output in every cycle of eleven runs: a
table with random waits, the full table, an empty table, a training error,
error and done together, a time-out, done in the last cycle before the
time-out and one cycle after it, and three runs in which ``mrs_ready_i`` is low
until well after training or drops at random, with extra start pulses
throughout.

The results of ``make test-bank`` (seed 1) at revision 85f849b are listed
below.

================================================== ==========
Result                                             Value
================================================== ==========
Cycles of random traffic                           32,000
Timing commits applied                             20
Drain commands issued while a commit was pending   30
Held cycles with the copy withheld                 365
ACTs held back by the four-activate window         1,177
Auto-precharges                                    1,851
Column commands in consecutive cycles, same group  1,756
Column commands in consecutive cycles, other group 5,514
``ready_now`` views later than legal               0
``ready_next`` views later than legal              0
Rule violations                                    0
Per-bank refresh rounds checked                    12
Per-bank REFPB requested ahead of urgency, taken   86
Overrun pulses of ``stk_ref``, expected 2          2
Power-down entries and exits                       133, 132
Self-refresh entries and exits                     19, 19
Entries ended by a request                         34
Entries ended by a request in their first cycle    10
PDE or SRE in the cycle of a request               14
Exits on a request in the first legal cycle        125
Requests in the T_XP window after PDX              180
Refreshes issued by the power unit at entry        196
Timing commits in the ``stk_power`` test           156
Drain refreshes and PREA in the ``stk_power`` test 139, 27
PDX issued for a commit                            1
Longest commit in the ``stk_power`` test, cycles   1,088
Commit sweep offsets, all-bank and per-bank        156, 88
Sweep offsets that reach POSTPONE_MAX + 1          156, 88
Fewest cycles to spare at POSTPONE_MAX + 1         29, 31
================================================== ==========

Seeds 2, 3 and 4 (``BANK_SEED``) were also run at the same revision and pass.
The random traffic runs 32,000 cycles, because at 24,000 seed 2 fell short of
the 1,000 same-group column pairs that the test requires once commits took
their drain.

``make test-bank`` does not check timing closure at 360 MHz. The synthesis of
``stk_bank`` alone (``make synth SYN_TOP=stk_bank SYN_F=rtl/bank/stk_bank.f``,
slow ASAP7 corner, before placement, 2,777 ps with 30 % of the period at each
port) gives the figures below, at revision ec2407a. The unit syntheses
before that had lost the readiness merge (Known Issues, section 1), and the
readiness paths of the present netlist were not read.

=============================================== ==========
Figure                                          Value
=============================================== ==========
Cells                                           35,488
Worst setup slack                               +912.9 ps
Worst register-to-register setup slack          +1,430.2 ps
=============================================== ==========

8 Timing closure
================

The block is timed at the slow ASAP7 corner before placement, at 2,777 ps
(360 MHz), with 30 % of the period as delay at every port and data pins only,
because resets are unbuffered before placement. ``make synth-block``
synthesizes each block whole with identical module copies shared, and ``make
synth-block-sta`` times it whole, so the paths from the ports and the
registers into the channels are timed with the channels (Data Path
datasheet, section 9.2). The figures are given in the README (Measured
results). Within the channel the worst paths of stk_axi run from the
scheduler's pickers into the bank timers (+93.1 ps at revision ec2407a).

The first whole-block run of stk_axi at this design's present boundary
missed by 43.5 ps on paths from a port's tenant queue through the admission
arbiter into ``stk_power`` and on into every bank timer, because the power
unit acted on the admission in the same cycle. ``stk_power`` now registers
the admission (interface specification, section 8.5). Unit syntheses of
``stk_bank`` and ``stk_chan`` made from revision bb3cc5a to 36106aa had lost
the readiness merge of ``stk_bank_ready`` (Known Issues, section 1), so their
earlier figures were optimistic. ``stk_bank`` alone now gives 35,488 cells and
+915.0 ps (section 7).

