.. ============================================================================
.. qos.rst
.. Admission arbiter datasheet
.. ============================================================================

##############################
Stikine-HBMC Admission Arbiter
##############################

1 Design
========

Each pseudo-channel has one admission arbiter (``stk_qos``). Every cycle it
chooses at most one request among the heads that the ports present to the
channel, and only while the channel queue has a free entry. The choice is
deficit-weighted round robin over tenants, followed by round robin among the
requesters of the winning tenant. Every admitted request is one line, so a
grant costs its tenant exactly one line of deficit.

The grant is combinational. ``grant_o``, ``enq_valid_o`` and ``enq_req_o`` are
valid in the same cycle, the port pops its head at the clock edge and the
channel enqueues the request at that edge. The arbiter holds no request and
adds no cycle of latency.

Token buckets, the latency-critical class, starvation caps and queue-entry
reservations are not implemented in this release. The arbiter computes one
tenant eligibility vector from the request and deficit state, and those
features are intended to narrow that vector.

2 Ports
=======

The ports of ``stk_qos`` are listed below. ``N`` is ``CFG.num_ports``, the
number of requesters of the channel.

================ ===== ========================== =============================================
Port             Dir   Type                       Meaning
================ ===== ========================== =============================================
``clk_i``        in    logic                      Controller clock
``rst_ni``       in    logic                      Asynchronous reset, active low
``qos_cfg_i``    in    ``stk_qos_cfg_t``          Active quanta, one per tenant
``req_valid_i``  in    logic [N]                  Requester presents a head
``req_i``        in    ``req_t`` [N]              Head of each requester, tenant in ``tenant``
``grant_o``      out   logic [N]                  Head taken at the end of the cycle
``enq_ready_i``  in    logic                      Channel queue has a free entry
``enq_valid_o``  out   logic                      A request is enqueued at the end of the cycle
``enq_req_o``    out   ``req_t``                  The granted head
================ ===== ========================== =============================================

``req_t`` is a type parameter (``stk_chan_req_t`` by default) and must contain a
``tenant`` field. ``enq_req_o`` is zero when no request is granted.

3 Admission rule
================

3.1 State
---------

The arbiter keeps, for every tenant ``t``, a deficit ``D[t]`` of 8 bits and a
requester pointer ``P[t]``, and one tenant pointer ``T``. Reset clears every
deficit and every pointer.

3.2 Decision in a cycle
-----------------------

The terms of one cycle are listed below. Tenant ``t`` requests when at least
one requester with ``req_valid_i`` high presents ``tenant`` equal to ``t``.

================== ==================================================================
Term               Definition
================== ==================================================================
Replenish          Some tenant requests, and no requesting tenant has ``D[t] > 0``
Eligible ``t``     Tenant ``t`` requests, and ``D[t] > 0`` or the cycle replenishes
Winning tenant     The first eligible tenant in the order ``T``, ``T + 1``, and so on,
                   wrapping after tenant 7
Winning requester  The first requester of the winning tenant in the order ``P[t]``,
                   ``P[t] + 1``, and so on, wrapping after requester ``N - 1``
Grant              ``enq_ready_i`` is high and some tenant is eligible
================== ==================================================================

Whenever a tenant requests, some tenant is eligible, so the arbiter grants in
every cycle where the channel is ready and any head is presented.

3.3 Update at the clock edge
----------------------------

The state changes at the end of the cycle as follows.

1. In a replenishing cycle every deficit is set to its tenant's quantum,
   whether or not the tenant requests and whether or not ``enq_ready_i`` is
   high.
2. On a grant, the winning tenant's deficit is lowered by one (it never goes
   below zero), ``T`` moves to the tenant after the winner, and ``P`` of the
   winning tenant moves to the requester after the winner.
3. Without a grant the pointers do not move.

Because replenishment sets rather than adds, a tenant that was idle keeps at
most one quantum of credit and cannot build up a burst. The grant of the
replenishing cycle already sees the new deficits, so a round costs no idle
cycle.

3.4 Consequences
----------------

When every tenant ``t`` in a set saturates its requests, each round of
replenishment gives tenant ``t`` exactly ``Q[t]`` grants, so its share of the
admitted lines is ``Q[t]`` divided by the sum of the quanta of the set. This
holds under any pattern of ``enq_ready_i``, because a round ends only when the
requesting tenants have used their deficits. Within one tenant, saturating
requesters are granted in strict rotation in ascending order.

A tenant that stops requesting in the middle of a round keeps its remaining
deficit until the next replenishment, which clears it to the quantum.

4 Configuration
===============

The quanta come from the QUANTUM registers (interface specification, section
11.7) through COMMIT.QOS, which changes ``qos_cfg_i`` of every channel in one
cycle. A new quantum takes effect at the next replenishment, and deficits held
at the commit are not rescaled. The registers refuse a quantum of 0. An
arbiter that sees one anyway reports it by assertion, and such a tenant is then
served only in replenishing cycles.

5 Verification
==============

The unit test is run by ``make test-qos``. Its testbench instantiates the
arbiter with nine requesters and eight tenants and compares every cycle with a
reference model of section 3 (grant, ``enq_valid_o`` and ``enq_req_o``). It
also checks that at most one requester is granted per cycle and that nothing is
granted while ``enq_ready_i`` is low. The RTL carries the same properties as
concurrent assertions, together with work conservation.

The runs and their results are listed below. Shares are measured on four
tenants with quanta 4, 3, 2 and 1, served by 3, 2, 2 and 2 saturating
requesters. The pass limit on each share is 1 % of the share.

================================== =========== ========================================
Run                                Cycles      Result (``make test-qos``, seed 1)
================================== =========== ========================================
Saturation, ``enq_ready_i`` always 20,000      40.00 %, 30.00 %, 20.00 %, 10.00 %
Saturation, ``enq_ready_i`` 60 %   20,000      39.99 %, 30.00 %, 20.00 %, 10.00 %
Random heads, tenants and quanta   20,000      Equal to the reference model
Reset under traffic                67          Equal to the reference model
================================== =========== ========================================

6 Synthesis
===========

The arbiter is synthesized for ASAP7 with the shared synthesis set-up at a
clock period of 2.78 ns (360 MHz). Input and output ports each keep 30 % of the
period for the neighbouring units. Slack is taken at the slow (WC) corner
before placement. The results for both shipped requester counts are listed
below.

=============== ========== ====== ========== ============ =============================================
Build           Requesters Cells  Area       Setup slack  Worst path
=============== ========== ====== ========== ============ =============================================
AXI (default)   4          1,411  169.6 um2  +340.5 ps    ``req_i`` to ``enq_req_o``, 17 cells
Native          8          2,183  251.1 um2  +281.5 ps    ``req_valid_i`` to ``enq_req_o``, 17 cells
=============== ========== ====== ========== ============ =============================================

The AXI row is measured by ``make synth SYN_TOP=stk_qos SYN_F=rtl/qos/stk_qos.f``
and the native row by the same command with
``VERILOG_TOP_PARAMS="CFG stk_pkg::STK_CFG_NAT"`` on a clean
``build/syn/stk_qos``. The flow does not rebuild when only a parameter changes,
so the work directory must be removed between the two runs. Both worst paths
run from the port inputs through the tenant and requester choice to the
granted head, because the grant is combinational. No RTL change was needed.
Timing after placement and routing has not been run.
