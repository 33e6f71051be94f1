.. ============================================================================
.. qos.rst
.. Admission arbiter and token bucket datasheet
.. ============================================================================

##############################
Stikine-HBMC Admission Arbiter
##############################

1 Design
========

Each pseudo-channel has one admission arbiter (``stk_qos``). Every port presents
one head per channel per tenant, and the scrubber presents at most one scrub
request per channel. In every cycle the arbiter chooses at most one of these
requesters, and only while the channel queue has a free entry (``enq_ready_i``).
A channel of stk_axi has 33 requesters (four ports times eight tenants, and the
scrubber), and a channel of stk_nat has 65.

The choice is made in four tiers. A head that has waited too long (starving) is
served first. Tenants of the latency class that hold tokens come next, then
every tenant that holds tokens, and last the work-conserving tenants that have
run out of tokens. The first tier that has a candidate is served by
deficit-weighted round robin over tenants, with round robin among the ports of
the winning tenant. Tenants that show a write head go ahead of the others in
that round robin, and a tenant whose head was hidden when a round ended keeps
its credit, because a port shows each write head only in some cycles. The
scrubber is served when no head is admissible, or when it is starving. Every admitted request is one line, so every grant costs its
tenant one line of deficit and one line of tokens.

The grant is combinational. ``grant_o``, ``enq_valid_o`` and ``enq_req_o`` are
valid in the same cycle, the port pops its head at the clock edge and the
channel enqueues the request at that edge. The arbiter holds no request and
adds no cycle of latency. It fills ``enq_req_o.lc`` from LATENCY_CLASS of the
granted tenant, so the class bit a port presents is ignored.

The token buckets are shared by the four channels and live in one
``stk_qos_tokens`` instance in ``stk_core``. It takes the granted tenant of every
channel in every cycle and returns a registered has-tokens vector.

The units of the admission path are listed below.

=================== ===================================================================
Module              Contents
=================== ===================================================================
``stk_qos``         Admission flags, tiers, deficits, tenant and port round robin
``stk_qos_wait``    Wait count and starving flag of one requester
``stk_qos_tokens``  Eight token buckets with four charges a cycle
``stk_rr_arb``      Round-robin arbiter with log-depth search (shared unit)
``stk_find_first``  First set bit with log-depth search (shared unit)
=================== ===================================================================

2 Ports
=======

2.1 stk_qos
-----------

The ports of ``stk_qos`` are listed below. ``P`` is ``CFG.num_ports`` and ``T``
is the number of tenants (8).

================== ===== ============================== ==============================================
Port               Dir   Type                           Meaning
================== ===== ============================== ==============================================
``clk_i``          in    logic                          Controller clock
``rst_ni``         in    logic                          Asynchronous reset, active low
``qos_cfg_i``      in    ``stk_qos_cfg_t``              Active QoS registers
``req_valid_i``    in    logic [T] [P]                  Port p presents a head of tenant t
``req_i``          in    ``req_t`` [P][T]               Head of port p for tenant t
``grant_o``        out   logic [T] [P]                  Head taken at the end of the cycle, one-hot
``scrub_valid_i``  in    logic                          Scrubber presents a request
``scrub_req_i``    in    ``req_t``                      Scrub request (``scrub``, ``write`` and
                                                        ``partial`` set)
``scrub_grant_o``  out   logic                          Scrub request taken
``tenant_count_i`` in    logic [7] [T]                  Entries of each tenant in the channel queue
``free_count_i``   in    logic [7]                      Free entries of the channel queue
``has_tokens_i``   in    logic [T]                      Tenant holds tokens (from ``stk_qos_tokens``)
``charge_o``       out   logic [T]                      Granted tenant, one-hot, zero for a scrub
``enq_ready_i``    in    logic                          Channel queue can take a request
``enq_valid_o``    out   logic                          A request is enqueued at the end of the cycle
``enq_req_o``      out   ``req_t``                      The granted request, zero without a grant
================== ===== ============================== ==============================================

``req_t`` is a type parameter (``stk_chan_req_t`` by default) and must contain
the fields ``tenant``, ``lc``, ``scrub``, ``write`` and ``partial``. A head
presented in slot t must carry ``tenant`` equal to t. Both counts are registered
in the scheduler and include every enqueue up to the last clock edge.

2.2 stk_qos_tokens
------------------

The ports of ``stk_qos_tokens`` are listed below. ``C`` is ``CFG.num_channels``.

================== ===== ============================== ==============================================
Port               Dir   Type                           Meaning
================== ===== ============================== ==============================================
``clk_i``          in    logic                          Controller clock
``rst_ni``         in    logic                          Asynchronous reset, active low
``token_rate_i``   in    logic [T][12]                  TOKEN_RATE of every tenant
``token_depth_i``  in    logic [T][12]                  TOKEN_DEPTH of every tenant
``charge_i``       in    logic [T] [C]                  ``charge_o`` of every channel's arbiter
``has_tokens_o``   out   logic [T] [C]                  Registered has-tokens vector per channel
================== ===== ============================== ==============================================

3 Admission rule
================

3.1 State
---------

The arbiter of a channel keeps, for every tenant t, a deficit ``D[t]`` of 10 bits
and a port pointer ``P[t]``. It keeps one tenant pointer, one starvation pointer
over all requesters, and a 16-bit wait count ``W[r]`` with a starving flag for
every requester r. The requesters are numbered r = t * P + p for port p and
tenant t, and the scrubber is requester 8P. The buckets keep one level ``L[t]``
per tenant in 1/256 line. Reset clears every deficit, pointer, count and flag,
and sets every level to 256 lines (the reset TOKEN_DEPTH).

3.2 Terms of a cycle
--------------------

The terms that decide a cycle are listed below. Every term uses the registers in
force in that cycle.

===================== ====================================================================
Term                  Definition
===================== ====================================================================
Tokens ``t``          ``L[t] > 0``
Reserve open          ``free_count_i`` > LC_RESERVE
Admissible ``t``      ``tenant_count_i[t]`` < ENTRY_CAP[t], and LATENCY_CLASS[t] or the
                      reserve is open, and tokens or WORK_CONSERVING[t]
Ready ``t``           Tenant t presents a head on some port and is admissible
Tier 2                Ready tenants with tokens and LATENCY_CLASS set
Tier 3                Ready tenants with tokens
Tier 4                Ready tenants without tokens
Candidates            The first of tiers 2, 3 and 4 that is not empty
Members               The admissible tenants that would belong to the tier of the
                      candidates if they presented a head
Replenish             Some candidate exists and no candidate has ``D[t] > 0``
Eligible ``t``        t is a candidate, and ``D[t] > 0`` or the cycle replenishes
Writing ``t``         t presents a head with ``write`` set on some port
Picked                The eligible tenants that are writing, or every eligible
                      tenant when none of them is writing
Starving ``r``        The flag of r is set, r presents a request, and r is admissible (its
                      tenant for a head, an open reserve for the scrubber)
===================== ====================================================================

3.3 Choice
----------

The arbiter chooses one requester as follows. "In order from X" means the first
requester or tenant at or after pointer X, wrapping after the last.

1. When some requester is starving, the first starving requester in order from
   the starvation pointer.
2. Otherwise, when some tenant is eligible, the first picked tenant in order
   from the tenant pointer, and of that tenant the first presenting port in
   order from ``P[t]``.
3. Otherwise, the scrubber, when it presents a request and the reserve is open.

The choice is granted when ``enq_ready_i`` is high. Without ``enq_ready_i``
nothing is granted. Since a tier always holds an eligible tenant once it holds a
candidate, the arbiter grants in every cycle where the channel is ready and any
requester is admissible.

3.4 Update at the clock edge
----------------------------

The state changes at the end of the cycle as follows.

1. In a replenishing cycle every member with ``D[t] < 2 Q[t]`` gains its
   quantum ``Q[t]``, whether or not it presents a head and whether or not
   anything is granted. Deficits of other tenants are kept. A candidate of a
   replenishing cycle holds no credit, so it starts the round with exactly
   ``Q[t]``.
2. A granted head lowers its tenant's deficit by one unless it is zero, whichever
   step of section 3.3 chose it.
3. A grant of step 1 moves the starvation pointer past the winner. A grant of
   step 2 moves the tenant pointer past the winning tenant and ``P[t]`` of that
   tenant past the winning port. Without a grant no pointer moves.
4. The wait count of a requester that presents a request and is not granted
   rises by one, saturating at 65,535. A granted requester's count returns to
   zero. A requester that presents nothing keeps its count, because a port may
   hide a write head in cycles where it shows a write to another channel.
5. The starving flag of the next cycle is set when STARVE_CAP is not zero, the
   new wait count is at least STARVE_CAP and the requester was not granted.
   The register block refuses a STARVE_CAP of 0 (interface specification,
   section 12.7), so in the block every requester has a starvation cap. It
   also refuses a COMMIT.QOS that gives a tenant TOKEN_RATE 0 with
   WORK_CONSERVING clear (section 6.2 there), so every tenant is admissible
   again within a bounded time.
6. Every level becomes ``L[t] + TOKEN_RATE[t] - 256 n``, where n is the number of
   channels that granted tenant t in the cycle (0 to 4). The result is limited
   to at most 256 TOKEN_DEPTH[t] and at least -1,024 (one line per channel).

Because a quantum is added only below two quanta, a tenant never holds more
than ``3 Q[t] - 1`` lines of deficit, counted in the quantum in force when it
was added. Because a charge is applied in the cycle of the grant and
the has-tokens flag is registered from the new level, a tenant with tokens can
be charged on every channel in its last cycle with tokens, so its level can fall
to at most four lines below zero. The floor keeps the debt that a
work-conserving tenant builds while it borrows to those four lines.

3.5 Consequences
----------------

When every tenant of a set saturates its heads with tokens in hand, each round
of replenishment gives tenant t exactly ``Q[t]`` grants in a channel, so its
share of the channel is ``Q[t]`` divided by the sum of the quanta of the set.
This holds under any pattern of ``enq_ready_i``.

A port shows a write head only in the cycles in which its one write-buffer read
serves the head's channel (AXI Host Port datasheet, section 6.2), so a
saturating tenant is often not presenting when a round ends. Its remaining
credit is then carried by the refill of step 1 of section 3.4, and the
write-first pick lets it spend the credit in the cycles in which its write is
shown. Without the two rules a tenant at quantum 4 among quanta 4:3:2:1
received 34.79 % of the grants in the eight-port test of section 8 that models
this presentation, and with them it receives 39.98 %. The shares are exact only while
no tenant reaches the carry limit, which a tenant can do if its heads stay
hidden for several rounds.

A non-work-conserving tenant
starting from a full bucket receives at most TOKEN_DEPTH[t] + 4 +
TOKEN_RATE[t] N / 256 lines over N cycles across the four channels, and no more
than two lines fewer when it saturates its heads and nothing else competes. A work-conserving tenant without tokens is
served only in cycles where no tenant with tokens is ready.

4 Entry caps and the reservation
================================

The scheduler counts its entries per tenant and its free entries in registers
that include the enqueue of the cycle in which they are written. The arbiter
compares these counts with ENTRY_CAP and LC_RESERVE in the cycle of the grant
and grants at most one request per cycle. A tenant's count can therefore rise by
at most one between the check and the next check, so a tenant admitted at
``ENTRY_CAP - 1`` entries ends at exactly ENTRY_CAP and is refused in the next
cycle. In the same way a request outside the latency class is granted only while
more than LC_RESERVE entries are free, so it leaves at least LC_RESERVE entries
for the latency class. Neither check can be passed by two grants in one cycle,
and neither waits on a count that lags an enqueue. A count may lag a release by
one cycle, which only delays the next admission of that tenant. A cap lowered
below a tenant's count by COMMIT.QOS takes no entries away and stops further
admission of that tenant until its count falls below the new cap.

5 Wait bounds
=============

The bounds below count the cycles in which a head is presented before its
grant, with ``S`` for STARVE_CAP and ``R`` for the number of requesters of the
channel (8P + 1: 33 in stk_axi, 65 in stk_nat). They hold while the channel
queue accepts (``enq_ready_i`` high) and the head's tenant stays admissible in
every one of those cycles.

1. With ``S`` > 0, any head, and the scrubber, is granted after at most
   ``S + R - 1`` cycles. From its wait count ``S`` on it is starving, and the
   starvation round robin serves at most ``R - 1`` others before it. The head
   must be presented in each of these cycles, because a hidden head can miss
   its turn.
2. A head of the latency class, with one latency-class tenant and tokens in
   hand, is granted after at most ``P - 1`` cycles when no other requester is
   starving, because every other grant goes to the other ports of its own
   tenant in round robin.
3. Starvation grants can delay it further. Within a window of ``S + 1`` cycles
   every other requester can be granted as starving at most once, since its
   next head needs ``S`` more cycles to starve. With ``S >= R + P - 2`` a
   latency-class head is therefore granted after at most ``R + P - 2`` cycles,
   which is 35 cycles in stk_axi and 71 in stk_nat. With a smaller ``S`` the
   bound of item 1 applies. With ``S = 0``, which the specification makes
   illegal, the bound of item 2 holds without condition.

With more than one latency-class tenant, the deficit round robin among them adds
to these bounds at most the deficits that the other latency-class tenants can
hold, ``3 Q[u] - 1`` lines for each other tenant u.

6 Configuration changes
=======================

All registers come from COMMIT.QOS (interface specification, section 12.7),
which changes ``qos_cfg_i`` of every channel and of the buckets in the same
cycle, also under traffic. The arbiter and the buckets apply the new values
from that cycle on as follows.

* Caps, the reservation, the classes and WORK_CONSERVING decide the first cycle
  in force.
* A new quantum takes effect at the next replenishment. Deficits held at the
  commit are not rescaled.
* A new rate or depth is used by the level update of the first cycle in force,
  so a level above a lowered depth is cut at that edge. Raising the depth does
  not add tokens.
* A starving flag is computed at the clock edge with the STARVE_CAP in force in
  the cycle before it. A new STARVE_CAP therefore decides the flags from the
  second cycle in force on. Wait counts are kept across the commit.

The registers refuse a quantum of 0. An arbiter that sees one reports it by
assertion, and such a tenant is then served only in replenishing cycles.

7 Implementation
================

The wait counts and starving flags are registered per requester in
``stk_qos_wait``. The compare against STARVE_CAP is made before the grant is
known, so the late grant only clears the flag. The has-tokens vector is a
register of ``stk_qos_tokens``. Each bucket computes its new level for every
possible number of charges (0 to 4) from registered state, and the charges of
the cycle only select one, so the grant path does not pass through an adder.

The compares of ``tenant_count_i`` with ENTRY_CAP and of ``free_count_i`` with
LC_RESERVE are the slowest terms of a cycle, because each compares two 7-bit
inputs. The choice is therefore built so that they enter only in its last
gates. Admissible is split into room (below
the entry cap, and in the latency class or with the reserve open) and funded
(tokens or WORK_CONSERVING), and every term other than room is formed first.

The tenant choice of section 3.3 is evaluated as one order over the tenants
that present a head and are funded. Each of them gets a key of five bits, which
are, from the most significant: the tier (two bits, 0 for the latency class
with tokens, 1 for other tenants with tokens and 2 for tenants without), no
credit (``D[t]`` is zero), no write head shown, and a place below the tenant
pointer. Equal keys
are ordered by tenant number. The winner is the first tenant in this order
that has room. The order equals the rule because the rule, unrolled, is a
sequence of searches (tier, then candidates with credit or all candidates,
then writing tenants or all, then the round robin above the pointer or from
the start), and the first search that holds a tenant depends on that tenant's
own flags alone. The keys and their pairwise comparisons are formed from the
heads, the tokens, the class flags and registers, so room reaches the tenant
grant through one AND-OR of eight terms and one AND.

The starvation choice is made in the same way over nine groups, one for each
tenant and one for the scrubber. In every group ``stk_find_first`` finds the
first starving head above the starvation pointer and the first starving head.
A group with a head above the pointer comes before every group without one,
and groups are otherwise in order. The winner is the first group with room,
and its head is the one found above the pointer, or the first one when none is
above.

The port choice of each tenant uses ``stk_rr_arb`` on the valids alone, so it
is ready before the tenant choice. The request of each tenant is selected by
its port grant, and the request of each starvation group by its in-group
search, in parallel with the choices. A starving requester overrides the eight
tenant grants, not every head grant, which keeps the fanout of the override
small. The replenish decision and the member set, which only update the
deficits, are formed from the tier terms beside the choice. The refill of every
tenant (the compare with two quanta and the sum) is computed from registers
and only selected in the cycle.

The RTL carries these properties as concurrent assertions: one grant per cycle,
no grant without ``enq_ready_i`` or without a request, ``enq_valid_o`` equal to
a grant, ``charge_o`` one-hot and zero for a scrub, the tenant field of every
head equal to its slot, no grant at or above an entry cap, no grant into the
reserve outside the latency class, no grant without tokens outside a
work-conserving tenant, a starving requester first, work conservation, the
class bit of ``enq_req_o``, a writing tenant first when one is eligible, a
member holding at least its quantum after a replenishment, legal quanta, the
tenant and starvation choices equal to the rule of section 3.3 written as tier
selection and round-robin search, and in the buckets a level never below the
floor and a has-tokens flag equal to a positive level.

8 Verification
==============

The unit test is run by ``make test-qos``. The testbench instantiates four
arbiters and one ``stk_qos_tokens``, wired as in ``stk_core``, and is built twice,
with four ports (33 requesters) and with eight ports (65 requesters). A
reference model of sections 3 and 4 is compared with the design in every cycle
(the grant of every requester, ``enq_valid_o``, ``enq_req_o`` with its class
bit, ``charge_o`` and every has-tokens flag). The testbench models the channel
queues that drive ``tenant_count_i``, ``free_count_i`` and ``enq_ready_i``, and
checks independently that no grant passes an entry cap or the reservation.
Heads carry a random class bit that the arbiter must replace. Runs with hidden
heads, random ``enq_ready_i`` and commits under traffic exercise section 6. The
runs with one write shown per port model the presentation of ``stk_port_tq``:
every port shows its read heads and one write head per cycle, rotating over its
queues whose head is a write, and tenant t sends from the ports p with
p % 4 = t.

The runs and their results with ``QOS_SEED=1`` are listed below. Seeds 2 and 3
also pass. The share limit
is 1 % of the share, which is tighter than the 5 % of the requirements.

======================================== ========= ===================================================
Run                                      Cycles    Result, 4 ports / 8 ports
======================================== ========= ===================================================
Shares at quanta 4:3:2:1, saturating     200,000   40.00 / 30.00 / 20.00 / 10.00 % on every channel,
                                                   both builds
Shares with ``enq_ready_i`` at 60 %      20,000    40.00 / 30.00 / 20.00 / 10.00 % (within 0.01 %)
Shares with one write shown per port     100,000   8 ports: 39.98 / 30.00 / 20.01 / 10.01 %,
                                                   4 ports: 38.45 / 29.18 / 20.97 / 11.41 %
                                                   (reported, not checked)
Same with ``enq_ready_i`` at 35 %        100,000   8 ports: 39.91 / 30.01 / 20.04 / 10.03 %,
                                                   4 ports: 36.00 / 30.42 / 21.83 / 11.74 %
                                                   (reported, not checked)
Bucket at rate 300/256, depth 64         20,000    23,504 lines against 23,501.5
Bucket at rate 40/256, depth 16          20,000    3,144 lines against 3,141.0
Burst of a 64-line bucket at rate 0      64        16 cycles of four charges, 64 lines
Work-conserving tenant at rate 0, alone  2,000     8,000 lines, every channel every cycle
Precedence order                         30        Latency class, tokens, borrowing, scrub
Starving head behind the latency class   21        Granted at wait 20 with STARVE_CAP 20
Starvation without a cap                 3,000     Longest wait and scrub wait 2,999 cycles (the
                                                   whole run), latency class 3 / 7 (bounds 3 / 7)
Starvation, cap 50                       20,000    Longest wait 77 / 105 cycles (bounds 82 / 114),
                                                   latency class 32 / 66 (bounds 35 / 114)
Starvation, cap 100                      20,000    Longest wait 127 / 155 cycles (bounds 132 / 164),
                                                   latency class 32 / 64 (bounds 35 / 71)
Reservation of 8 entries                 20,000    Latency-class lines admitted at wait 0 on a full
                                                   queue, no more than 56 other entries
Entry cap of 3                           5,000     Tenant reaches exactly 3 entries
Random traffic with commits              100,000   Equal to the model
Reset under traffic                      300       Equal to the model from the first cycle
======================================== ========= ===================================================

The four-port runs with one write shown per port are reported and not checked.
Each tenant then has a single port, whose one shown write is granted only when
its channel is ready in that cycle, and at ``enq_ready_i`` of 35 % this limits
the tenant of quantum 4 to about 36 % whatever the arbiter does. The same runs
under the rule before revision d0ebe6d (deficits set at replenishment and no
write-first pick) gave 34.79 / 30.37 / 22.36 / 12.48 % at 8 ports and ready 100 %.

Note that the model and the tests were written from this document alongside
the RTL, so an error in the document would reach both. The 40/30/20/10 target
of the requirements is measured here at the arbiter, and at the data bus by
``fair_share`` of the top-level testbenches (README, Measured results).

9 Synthesis
===========

The arbiter is synthesized for ASAP7 with the shared synthesis set-up at a
clock period of 2,777 ps (360 MHz). Input and output ports each keep 30 % of the
period for the neighbouring units, which leaves 1,111 ps for a path from an
input to an output. Slack is taken at the slow (WC) corner before placement.
The results are listed below.

================ ========== ====== ========= ========== ============ ==============================
Build            Requesters Cells  Area      Setup      Register to  Worst path
                                             slack      register
================ ========== ====== ========= ========== ============ ==============================
stk_qos, AXI     33         10,473 1,282 um2 +224.8 ps  +1,661.9 ps  ``req_valid_i`` through the
                                                                     starvation and tenant order
                                                                     to ``enq_req_o``
stk_qos, native  65         17,990 2,240 um2 +222.0 ps  +1,632.3 ps  ``req_valid_i`` through the
                                                                     starvation group order to
                                                                     ``grant_o``
stk_qos_tokens   4 channels 8,908  977 um2   +896.1 ps  not recorded ``charge_i`` to the level
                                                                     registers
================ ========== ====== ========= ========== ============ ==============================

Both arbiter rows were recorded at revision ec2407a and the
``stk_qos_tokens`` row at revision ff4fd1d at 2,780 ps. The
AXI row is measured by
``make synth SYN_TOP=stk_qos SYN_F=rtl/qos/stk_qos.f``
and the native row by the same command with
``VERILOG_TOP_PARAMS="CFG stk_pkg::STK_CFG_NAT"`` in a separate ``BUILD``
folder, because the flow does not rebuild when only a parameter changes. The
native build of the revision before, which searched the tiers one after the
other on the live heads, gave 18,127 cells and -10.5 ps. The buckets are
measured with ``SYN_TOP=stk_qos_tokens`` and were not run again at this
revision. The worst paths run from the head inputs, which the constraints give
30 % of the period although they come from registers of the neighbouring
units. The arbiter at both configurations and the buckets are laid out by
``make pnr`` (README, Layout).
