.. ============================================================================
.. rfm_formal_section.rst
.. Formal section of the refresh-management channel, for verification.rst
.. ============================================================================

9.10 Refresh-management channel
-------------------------------

``make formal-rfm`` (dv/rfm/formal.mk) checks ``stk_rfm_chan`` against the
refresh-management unit datasheet. dv/rfm/formal/stk_rfm_chan_fv.sv places
the channel engine at 2 banks (one bank group of 2) and 2 table entries per
bank, with the full widths of counts, estimates, progress and rows, beside a
model of datasheet sections 3.1 to 3.3. The model keeps per bank the RAA
count with its floor and saturation, the table with its three update rules,
the refresh count with the window clear and the TRACK_WINDOW restart, and
the candidate, request and hold of the next cycle. Rows, tenants and commands
are free, so an ACT can come in every cycle to either bank, and the unit can
be reset in any cycle. The properties are listed below.

========================== ==================================================================
Property                   Claim
========================== ==================================================================
``a_raa_count``            RAA_COUNT of each bank equals the model's count, so every ACT,
                           REFAB, REFPB and RFM is counted exactly once
``a_hold``                 ``hold_o`` in cycle t + 1 is RAA(t) >= RAA_MMT, or ENABLE and
                           P(t-1) >= TRACK_THRESHOLD + TRACK_SLACK, with P from the model's
                           table
``a_request_stable``       A shown request stays until its naming command, or until a DRFM
                           request meets ENABLE clear
``a_held_shows_request``   A held bank shows a request, except in the cycle after a DRFM to it
``a_rfm_cause``            A newly taken RFM request had RAA >= RAA_IMT in the cycle it was
                           taken
``a_drfm_cause``           A newly taken DRFM request had ENABLE and P >= TRACK_THRESHOLD, and
                           names ROW, in the cycle it was taken
``a_request_form``         The kind is legal, and the row is 0 except in a DRFM request
``a_request``              ``req_o`` equals the model's request in every cycle
``a_raa_released``         Under the channel conditions below, RAA stays at or above RAA_MMT
                           for at most 2 x K cycles in a row
``a_hold_released``        Under the same conditions, ``hold_o`` stays high for at most
                           3 x K + 2 cycles in a row
========================== ==================================================================

The environment keeps the registers as the register slave accepts them
(refresh-management unit datasheet, section 7.3, with ``threshold_slack`` equal to
TRACK_THRESHOLD + TRACK_SLACK), changes TRACK_WINDOW only with its restart
pulse and only with ENABLE clear, and names a bank of the channel in every
bank command. Any register can change in any cycle. The progress harness
adds the channel conditions of datasheet section 9 with K = 3: no ACT to a
bank in a cycle after a held cycle, ACTs of a bank at least three cycles
apart, RFM and DRFM only as the shown request names them, every request
served by its third cycle, and registers that stay constant after reset.

The tasks of dv/rfm/formal/stk_rfm_chan.sby are listed below. Each has a
limit of 240 s, and a limit reached is a failure. The strengthening
invariants (``h_`` names) tie the unit's table RAM, update stage, summary
registers and refresh counts to the model, so that an induction step starts
from a reachable table. Those of the progress harness bound, for each
shown request, the cycles that the count and the hold can still last, and
keep at most one entry at the hold level while ENABLE is set. The
reachability tasks show a count run of the full 2 x K cycles and a hold of
2 x K + 1 cycles, which needs the table part. A hold of the full
3 x K + 2 cycles was not reached within depth 19, and the search at depth
20 was stopped after about four minutes.

=============== ======================== ============== ===================== ====================
Task            Settings                 Engine         Depth                 Target
=============== ======================== ============== ===================== ====================
``prove``       Registers in full range  smtbmc yices   k = 4, unbounded      ``make formal-rfm``
``bmc``         RAA_MMT and T + S at     smtbmc yices   8, keeps going after  ``make formal-rfm``
                most 6, windows of at                   a failure, bounded
                most 4 refreshes
``progress``    Channel conditions,      smtbmc yices   k = 4, unbounded      ``make formal-rfm``
                K = 3
``cover``       As ``bmc``               smtbmc yices   16                    ``make formal-rfm``
``cover_serve`` As ``progress``, levels  smtbmc yices   16                    ``make formal-rfm``
                and windows as ``bmc``
=============== ======================== ============== ===================== ====================

Before the tasks, the target runs tb_rfm_chan_fv.sv in Verilator on seeds
1 to 3, 40,000 cycles each, with every property as a concurrent assertion.
One harness takes free commands, register writes, ENABLE changes and
TRACK_WINDOW writes, and the other follows the channel conditions and also
checks ``a_hold_released``. A seed passes only when no assertion fails,
including those inside the RTL, and a minimum of holds, served DRFMs,
window clears, restarts and served mitigations was seen.

At this revision ``make formal-rfm`` fails, because ``stk_rfm_chan``
predates the revision of the datasheet that the properties follow. The
failures fall into the four cases below. The first three were each seen in
a short BMC trace, the candidate case in a variant of ``bmc`` with ENABLE
held set and no TRACK_WINDOW write, which is not part of the target.

============================================ ==================================================
RTL behaviour                                Properties that fail
============================================ ==================================================
ENABLE clear also removes the count hold     ``a_hold``, ``a_request``, ``a_raa_released``,
and the RFM requests                         ``a_request_stable``, ``h_raa_budget``,
                                             ``h_raa_level``, ``h_raa_no_act``, and
                                             ``c_disabled_held`` is unreached
Candidate 1 covers only the table, so a      ``a_request``, ``h_none_after_drfm``
DRFM cycle can take an RFM request
``window_restart`` is not used, so a         ``h_table``, ``h_summary``, ``h_ref_count``,
TRACK_WINDOW write clears neither the tables ``h_empty``, ``a_drfm_cause``, ``a_request``,
nor the refresh counts                       ``a_hold``
RTL assertions ``a_disabled`` and            Simulation only
``a_hold_level`` state the old ENABLE rule
============================================ ==================================================

The RTL assertion ``a_request_stable`` of bank 1 also fails in Verilator
while ``req_o`` of that bank is steady (seed 1, from the first cycles), and
the harness's ``a_request_stable`` of the same bank holds. This looks like
a sampling fault of Verilator for ``$stable`` of that struct, which was not
pursued. It fails the simulation step whatever the RTL.

At this revision the whole target ends in 37 s. A copy of the two RTL
files with the four changes of the revision passed every task, run one
after the other (``prove`` in 35 s, ``bmc`` 11 s, ``progress`` 59 s,
``cover`` 3 s, ``cover_serve`` 7 s), and every harness property in
simulation. The proofs do not cover the tenant and saturation events
(``evt_o``), the register slave, the tenant counts, sizes other than 2
banks and 2 entries, or register and ENABLE changes during the progress
bounds. The RTL's own concurrent assertions are not part of the proofs,
because they sit under ``ifndef SYNTHESIS`` and read_slang defines
SYNTHESIS. Only simulation checks them.
