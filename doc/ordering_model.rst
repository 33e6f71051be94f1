.. ============================================================================
.. ordering_model.rst
.. Murphi models of request ordering
.. ============================================================================

########################
Ordering Model Datasheet
########################

1 Design
========

The ordering protocol of the controller is checked by two Murphi models, run
with rumur. ``dv/model/stk_order_msg.m`` follows each request as a message
from the AXI port through the virtual output queue, admission, the channel
queue, the decoder and the merge unit back to the port. ``dv/model/stk_order_pipe.m``
steps the channel queue one controller cycle at a time, with the enqueue
compare, the dependency vectors, the age matrix, the row-hit bits, the row
command register, the decoder pipeline and the write buffer as tables. Both
models are built at the smallest size at which requests collide.

Both models check the properties below.

============ ==================================================================
Property     Check
============ ==================================================================
Ownership    At most one dependency-free entry per line unless all such
             entries are plain reads. The latest admitted value of a line is
             held by memory or by exactly one queued write, and memory holds
             it whenever the channel is idle.
Data         Every read sees the last write admitted before it. A read
             accepted after a B response sees that write or a later one. An
             RMW or scrub write finds the line it read unchanged. A merged
             line is poisoned exactly when its old line was lost.
Order        Same-line writes reach memory in admission order. R and B are
             released per ID in acceptance order. Dependencies name only
             older live entries, and every same-line hazard is one.
Deadlock     rumur's deadlock check, and an invariant that some rule can
             move while work is pending.
============ ==================================================================

Data is modelled as small integers. Each line starts with its own value and
every written line gets a new value, so a read names the write it saw.

2 Message model
===============

2.1 Contents
------------

Each port has read and write trackers, response slots taken at burst split
in acceptance order, and a virtual output queue. A write line enters the queue
only with complete data. Admission takes one port head or the scrubber's
request at a time into the lowest free channel queue entry and records the
same-line dependencies. An entry issues its first command only with no
dependency outstanding. A partial write becomes an RMW entry, and a scrub is
an RMW entry with an empty strobe. The decoder result of an RMW or scrub read
is a message to the merge unit, and read data is a message to the reserved
response slot. A message that arrives in a state that does not expect it is an
error. Faults are injected into memory as a correctable error outside the
erased lanes or as an uncorrectable error.

The message model runs in three configurations, because the full set of
requests does not finish within five minutes. ``msg_port`` covers the port
rules with plain reads and writes, ``msg_slot`` puts two reads on one response
slot, and ``msg_rmw`` covers partial writes, the scrub and faults. Their sizes
are listed below.

==================== ============= ============= ============
Size                 ``msg_port``  ``msg_slot``  ``msg_rmw``
==================== ============= ============= ============
Ports                2             2             1
Channels, lines      1, 2          1, 2          1, 2
Queue depth          3             3             3
VOQ depth per port   1             1             1
Read trackers, slots 2, 2 per port 2, 1 per port 1, 1
Write trackers       1 per port    1 per port    1
AXI IDs              2             2             1
Lines per burst      1 or 2        1             1
Read lines in a run  2             2             1
Write lines in a run 2             2             2
Partial writes       no            no            yes
Scrubs, faults       0, 0          0, 0          1, 1
Old-data buffers     1             1             1
==================== ============= ============= ============

2.2 Left out
------------

Each configuration leaves out the cases listed below.

============ ==================================================================
Run          Not covered
============ ==================================================================
``msg_port`` Partial writes, scrubs and faults. A response slot is never short,
             because each port has as many slots as lines in a burst.
``msg_slot`` Partial writes, scrubs and faults. Bursts of more than one line,
             so B after a two-line write is not exercised here.
``msg_rmw``  A second port, a second ID and a second transaction in flight in
             each direction, so per-ID release order and admission between
             ports are not exercised. Bursts of more than one line and more
             than one read in a run.
============ ==================================================================

``msg_rmw`` still holds the collisions of the read-modify-write path. An RMW
or scrub can race a host write to the same line in either admission order,
because a write is answered at admission and the next write can then be
accepted. A fault can make the old line uncorrectable before a partial write,
a read can follow an RMW of its line, and the single old-data buffer allows
at most one RMW or scrub read in flight. Every order of admission between the
port's reads and writes is reached, because both enter the one VOQ in any
order. A form of ``msg_rmw`` with two ports and two IDs did not finish within
300 seconds and was cut to the sizes above.

The message model has one channel, so B responses and R releases of one ID
across channels are not exercised. Native ports, tenant windows, QoS
arbitration, the channel response buffer and the read-valid error paths are
not modelled. A correctable error confined to erased lanes is not injected,
because it behaves as a clean line for ordering. Write data lag that depends
on a read (the case that requires write lines to enter only with complete
data) is not modelled, because the model's master does not wait on data.

3 Pipeline model
================

3.1 Contents
------------

One rule is one controller cycle. Its inputs are an enqueue request, the
column pick and the row command chosen for the next cycle, each chosen freely
among the legal ones. The pickers are work-conserving, so a lane stays idle
only when nothing is eligible. In one cycle, the registered row command issues,
the column command issues, the decoder result reaches the merge unit, the
row-hit bits follow the bank, the new entry is compared against the registered
queue and the releases of the cycle are broadcast.

The model keeps only the stalls and bypasses listed below. Decisions D2 to D6
in section 5 are among them.

* The row command is chosen one cycle ahead from registered state, and the
  column picker skips its bank when it is a precharge or a refresh.
* The registered row command is dropped when its bank changed state in the
  previous cycle.
* An entry enqueued in the cycle of an ACT, PRE or auto-precharge to its bank
  takes its row-hit bit from the bank state after that command.
* A release in the enqueue cycle is left out of the new entry's dependencies.
* An RMW or scrub read never carries auto-precharge.

Its sizes are one bank with each of the 2 lines on its own row, a queue depth
of 3, a decoder latency of 1 cycle, 1 old-data buffer, 2 writes (full or
partial), 1 read, 1 scrub, 1 fault and 1 urgent refresh in a run.

3.2 Left out
------------

Timing parameters are not modelled, so every command is legal in timing as
soon as the bank state allows it. A precharge is chosen only when no entry
that could issue hits the open row, or for an urgent refresh. Age caps, batching
and the latency class are covered by letting the pickers choose any eligible
entry. The model compares in the enqueue cycle. The scheduler's separate
compare stage, in which an entry is written in cycle N and compared in cycle
N + 1, has the same hazard one cycle later and is not modelled separately.

4 Results
=========

The runs below were measured by ``make model`` (``dv/model/model.mk``) on a
shared host with 2 verifier threads and a load of about 12 on 8 cores. The
target fails when rumur reports an error or a run exceeds 300 seconds. Every
run explored its full state space and reported no error. Times depend on the
load of the host, and state counts do not.

=============== ============ ============== ==========
Run             States       Rules fired    Time (s)
=============== ============ ============== ==========
``msg_port``    1,444,792    5,433,153      70
``msg_slot``    815,914      3,151,621      25
``msg_rmw``     700,608      2,419,006      13
``pipe``        633,276      1,931,336      73
=============== ============ ============== ==========

``make model-variants`` rebuilds each model with one rule changed and passes
only when each change is caught with the error named in ``model.mk``. Every
variant is built on the configuration listed below, with no other change, and
the target passed with all ten caught.

======== ============ ==================================================
Variant  Run          Error reported
======== ============ ==================================================
M1       ``msg_slot`` invariant "pending work can progress"
M2       ``msg_rmw``  invariant "exclusive ownership"
M3       ``msg_rmw``  merged line poison differs from the old line
M4       ``msg_port`` read older than a write acknowledged before the read
                      was accepted
M5       ``msg_rmw``  invariant "exclusive ownership"
P1       ``pipe``     invariant "dependencies name older live entries"
P2       ``pipe``     invariant "row-hit bits match the bank"
P3       ``pipe``     column command to a row that is not open
P4       ``pipe``     ACT to an open bank
P5       ``pipe``     deadlock
======== ============ ==================================================

The progress invariant catches M1 before rumur's own deadlock check. M2 and
M5 are caught by the ownership invariant, which fails as soon as a second
dependency-free entry owns the line, before the data goes wrong. In a separate
run outside ``make``, with that invariant removed from the built model, M2
failed with "line changed between the read and the write of an RMW or scrub"
and M5 with "read does not see the last write admitted before it", which are
the outcomes given in section 6.

5 Decisions
===========

The decisions below were needed to make the models pass or to close a gap in
the ordering rules. Each is stated in the specification. D1, D7 and D8 are checked by
the pipeline model and by ``msg_rmw``, which hold the RMW, scrub and fault
cases for one channel.

==== ==========================================================================
ID   Decision
==== ==========================================================================
D1   A scrub entry counts as a writer in the dependency compare until its
     decoder result, and when no write-back is needed it releases its
     dependents at that result.
D2   A release in the cycle of the dependency compare is masked out of the new
     entry's dependency vector.
D3   A queue entry freed in a cycle can be allocated from the next cycle.
D4   The registered row command is dropped at issue when its bank is no longer
     in the state it was chosen for (an ACT to an open bank, or a PRE to a bank
     closed by an auto-precharge of the previous cycle).
D5   An RMW or scrub read never carries auto-precharge, because its own write
     needs the row.
D6   An entry's row hit keeps the row open against the row picker only while
     the entry is dependency-free and is not an RMW or scrub read waiting for
     an old-data slot.
D7   An RMW keeps its old-data slot from its read to its write, and a scrub
     frees its slot at a result without write-back or at its write.
D8   A plain read is ordered behind a scrub of the same line, although its
     value would be the same, so the dependency rule needs no scrub exception.
==== ==========================================================================

6 Counterexamples and directed tests
====================================

Each counterexample below is given by a model variant, and each becomes one
directed top-level test. The first five come from the message model and
show what the ordering rules prevent. The last five come from the pipeline
model. P5 was found in the first version of the pipeline model, which followed
the first rule that a row is precharged only when no queued entry hits it.

======== ====================================== ======================================================
Variant  Counterexample                         Directed test (stimulus, expected outcome)
======== ====================================== ======================================================
M1       Response slots taken out of            Hold one channel busy while a port issues two reads
         acceptance order. A younger read of    of one ID to it and long bursts to other channels
         the same ID holds the slot that the    until every response slot is taken. All reads
         older read needs, and neither can be   complete in AR order per ID, with the watchdog armed.
         released.
M2       Scrub releases its dependents at its   Inject a correctable error outside the erased lanes
         read. A host write to the line issues  into line L, start a scrub of L and write L from a
         before the write-back, which then      port while the scrub read is in flight. A later read
         restores the old data.                 of L returns the host data with OKAY.
M3       Partial write to an uncorrectable      Inject an uncorrectable error into line L, then write
         line stored as good.                   one byte of L. BRESP is OKAY, a read of L returns
                                                SLVERR, and the event is logged.
M4       B sent after the first line of a       Write two lines on one channel while the second
         two-line write is admitted. A read     line's admission is held off by a full queue. B
         accepted after B sees the old second   comes only after both lines are admitted, and a read
         line.                                  of the second line from another port after B
                                                returns the new data.
M5       RMW treated as a plain read until its  Write one byte of line L, then read L from another
         read issues. A younger read of the     port after B. The read returns the merged line.
         line bypasses it and sees the old
         data.
P1       No masking of a release in the         Issue the final WR of line L in the cycle a read of
         compare cycle. The new entry keeps a   L reaches the dependency compare, then enqueue a
         bit for a freed entry and can wait on  request to L into the freed entry. The read
         its next occupant.                     completes with the written data and no hang.
P2       Row-hit bit taken from the bank state  Enqueue a read of row R in the cycle of the RDA that
         before the cycle's command.            closes R, and another in the cycle of the ACT that
                                                opens R. The PHY model sees no column command to a
                                                closed row, and both reads complete.
P3       Column picker does not skip the bank   Let an idle-close or refresh PRE of bank B be
         of the registered PRE. A row hit       registered while a row hit to B is the oldest column
         issues to a precharged bank.           candidate. The PHY model sees no RD or WR to B
                                                between the PRE and the next ACT.
P4       Registered row command issued without  Issue an RDA to bank B in the cycle in which the row
         checking bank state. A PRE follows an  picker registers a PRE of B. The PHY model sees no
         RDA, or an ACT follows an ACT.         PRE to a precharged bank and no ACT to an open bank.
P5       A row hit of an RMW read that waits    With row A of bank B open, queue a partial write to
         for an old-data slot keeps the row     row C of B, then 16 partial writes to row A whose
         open. The RMW holding the last slot    reads take every old-data slot, and raise an urgent
         needs another row of that bank, so     refresh of B after those reads. Every write
         the bank deadlocks.                    completes, with the watchdog armed.
======== ====================================== ======================================================

7 Specification gaps
====================

The ordering table of the interface specification has no row for a scrub
write-back that meets a host write, which is a corner case of the
requirements. The model's outcome is that the host write is ordered by
admission against the scrub, and the scrub writes back only data it read with
no write in between. The channel queue description lists reads, writes and
partial-write RMWs but not scrub RMWs. The row picker's precharge rule (a row
that no pending entry hits) needs decision D6, and its issue check needs the
bank state of D4 as well as timing.
