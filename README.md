<!-- ========================================================================
     README.md
     Stikine-HBMC memory controller
     ======================================================================== -->

# Stikine-HBMC

Stikine-HBMC is a memory controller for one HBM-class stack of four
pseudo-channels, written in SystemVerilog. It shares the stack among eight
isolated tenants and protects every 64-byte line with an inline shortened
RS(72,64) code over GF(2^8) that corrects any mix of e symbol errors and f
erased byte lanes with 2e + f <= 8. The block ends at a decoded PHY command
interface with a 1:4 clock ratio. The reference flow is ASAP7 at one 360 MHz
clock.

The repository also holds the first companion block, the row-hammer
refresh-management unit `stk_rfm`, which is usable alone with its own top,
APB registers, testbench and layout (doc/rfm.rst). It watches the row-lane
commands of each pseudo-channel and asks, per bank, for RFM and DRFM
mitigations and holds banks that must take no ACT. stk_axi and stk_nat do not
instantiate it yet (Known Issues, section 3).

```
 AXI4 ports (4, stk_axi) or native ports (8, stk_nat)
   stk_port + stk_amap, queues per channel and tenant ──┐
   stk_port + stk_amap, queues per channel and tenant ──┼── stk_qos admission per channel ──┐
   ...                          stk_scrub patrol scrub ─┘   (shared token buckets)          │
              ┌──────────────── stk_chan, one per pseudo-channel ───────────────────────────┴─┐
              │ stk_sched 64-entry queue, policies ── row and column pickers ── PHY cmd (reg) │
              │ stk_bank timing checker     stk_ref refresh, stk_power power states           │
              │ stk_rmw write buffer ── merge ── stk_ecc_enc ── PHY wdata (reg)               │
              │ PHY rdata (reg) ── stk_ecc_dec ── poison record ── channel response buffer ─┐ │
              └─────────────────────────────────────────────────────────────────────────────┼─┘
 port response buffers <──────────── stk_xbar response crossbar ───────────────────────────┘
 stk_init, stk_regs (APB, shadows, counters, histograms), error log
```

## Features

The features are listed below with the units that implement them and the
tests that exercise them. A test is named by its make target and, in
parentheses, by its top-level runs (Stikine-HBMC Top-Level Verification,
sections 4 and 7.4) or by the runs or phases of a unit testbench. Every test
named runs in `make test` unless another target is given, and a part of a
feature that no test exercises is stated in its row.

| Feature | Units | Tests |
|---|---|---|
| stk_axi: four AXI4 slave ports of 512 bits, INCR, WRAP and FIXED bursts of every size, 128 reads and 64 writes outstanding per port, per-ID in-order read release in which a read starts on R only once all its lines are admitted, B after admission | stk_port_axi | `make test-top` (random, m1_slot_order, tracker_hold, write_trackers_full, m4_b_after_admission), `make test-port` (phases admit order, admit shapes, partial split) |
| stk_nat: eight native ports of 512 bits with request and response credits, tagged out-of-order responses and a poison status | stk_port_nat | `make test-top-nat` (smoke, random, order, poison, decerr), `make test-port-nat` |
| Queues per channel and tenant in every port, one tenant per AXI ID at a time, per-tenant response-slot and write-line caps, which a native port applies through its request credits | stk_port_tq, stk_port_txq, stk_port_nat_credit | `make test-port` (phases tenant hold, write rotation, caps, cap exact, id tenant), `make test-port-nat` (phases "caps, several tenants" and "caps, register tenant"), `make test-top` (tracker_hold, id_tenant_switch). No stk_nat top-level test checks the caps. A native port that takes its tenant from the request field limits its unused credits by the smallest room among the eight tenants, so one tightly capped tenant throttles the port (Known Issues, "Native per-tenant caps through credits"). |
| Address map with bit selects, XOR hashing, tenant windows, confinement to channels and banks, per-tenant row base and a map conflict check | stk_amap, stk_regs | `make test-amap` (phases random lookups, xor hashing, confined windows, window errors, two non-conflicting tenants), `make test-amap-rule-rows`, `make test-regs` (conflict), `make test-top` (map_rules, map_settle, window_straddle, apb_write_read) |
| Admission per channel: starvation caps, latency class, token buckets shared by the channels, deficit-weighted round robin, entry caps and a latency-class reservation, all committed through shadows | stk_qos, stk_qos_tokens | `make test-qos` (phases shares, bucket rate, bucket burst, precedence, starvation, reserve, entry cap), `make test-top` (qos_commit, qos_regs, qos_entry_cap, lc_throttled, lc_isolation), `make test-top-nat` (lc_isolation). The refusal of a STARVE_CAP of 0 and of a QoS commit that leaves a tenant without tokens and not work-conserving is checked by `make test-regs` (starve cap, qos admission) and `make test-top` (starve_cap_progress, apb_errors). |
| 64-entry channel queue with same-address ordering, age caps per class, column and row priorities, write batching on watermarks, an activate held for latency-class misses and a bank reservation that bounds an age-capped entry's wait | stk_sched | `make test-sched` (phases stream, collide, aging, colprio, rowprio, batch, lcact, bounded, and the bounded-wait harness of `make test-sched-live` at two and three entries), `make test-top` (p3_pre_rowhit, lc_row_bound). The bound is proved only at two entries and one old-data slot (`make formal`, task live_k), and its derivation does not cover a reserved RMW read that waits for an old-data slot (Known Issues, "Bounded-wait proof only at two entries"). |
| Every DRAM timing a register, checked per bank, bank group and channel with the four-activate window, readiness published from registers with an exact bypass, committed through shadows at a safe point | stk_bank | `make test-bank` (stk_bank part and its checker self-test), `make test-regs` (timing commit), `make test-top` (timing_commit, commit_while_pending, apb_back_to_back) |
| All-bank and per-bank refresh with postponement and pull-in and a per-bank choice that prefers idle banks, per-bank refresh of idle banks in row-lane cycles left empty, urgent refresh that blocks the affected banks | stk_ref | `make test-bank` (stk_ref part), `make test-sched` (phases flood, refspare, refidle), `make test-top` (r6_refresh_limit, r3_conflict, pullin_zero_per_bank, pullin_zero_all_bank, commit_urgent_refresh) |
| Power-down and self-refresh, entered after programmed idle times, and self-refresh on request (POWER_CTRL.SR_REQ) | stk_power | `make test-bank` (stk_power part), `make test-top` (pwr_down, pwr_self, self_refresh_hold, self_refresh_long_xs, self_refresh_quiet_entry) |
| Programmable mode-register sequence and PHY training handshake | stk_init | `make test-bank` (stk_init part), `make test-top` (init_fail, init_start_repeat, commit_before_init, reset_mid) |
| Partial writes by read-modify-write, poisoned lines never re-encoded as good, a per-channel poison record that holds at eight erased lanes | stk_rmw, stk_poison_rec | `make test-chan` (rmw), `make test-scrub` (record, complete), `make test-top` (r8_partial_poison, m3_partial_uncorrectable, poison_record_clean, poison_record_overflow). The record built by a scrub pass at the shipped geometry is tested only in `make test-top-pending` (poison_record), and no result of that run is recorded. |
| RS(72,64) errors-and-erasures decoder, fixed latency, reformulated inversionless Berlekamp-Massey with two iterations per stage, poison recognition | stk_ecc_enc, stk_ecc_dec | `make test-ecc` (generated vectors, exact latency), `make test-top` (erasure_errors, r9_erasure_commit, erasure8_refused), more seeds in `make test-long` |
| Patrol scrub of the lines of SCRUB_RANGE with write-back of corrected lines, error log with four-entry queues per channel and group ahead of a four-to-one arbiter with a correction cap, and a drop counter | stk_scrub, stk_elog_queue, stk_elog_arb, stk_elog | `make test-scrub` (walk, complete, elog), `make test-top` (scrub_correct, m2_scrub_race, r5_elog, poison_record_scrub). A pass over every row is checked only at a reduced geometry of one bank and two columns (complete). At the shipped geometry `walk` and the top-level runs scrub part of the rows, and a whole pass runs only in `make test-top-pending` (poison_record), with no recorded result. |
| Per-port channel response queues and a round-robin channel-to-port matching | stk_chan_rsp, stk_xbar | `make test-chan` (rsp, xbar, xbar_nat, chan), `make test-top` (r1_busy_channel, r10_stream) |
| APB registers with PSLVERR checks, a refresh rule on every timing commit, interrupts, ECC and PHY error counters, per-tenant line counters and 16-bin read-latency histograms with snapshot and clear, C header (rtl/regs/stk_hbmc_regs.h) | stk_regs | `make test-regs` (header, refresh rule, events, counters), `make test-top` (apb_errors, refresh_overrun, r7_read_valid, apb_counter_snapshot), `make test-top-nat` (r13_counters, counters_snap, counters_reset). At stk_nat a snapshot taken under traffic is checked only within a band of line counts (Known Issues, "Native tenant line counts under traffic are bounded, not exact"), and saturation of the counts is tested only by `make test-regs`. |
| stk_rfm: rolling activation counts per bank with RFM requests and an ACT hold at the stack's limit, a space-saving aggressor table of 8 entries per bank in a RAM with DRFM requests and a table hold, one request per bank, window clears from the refresh count, per-tenant ACT, RFM and DRFM trigger counts with a DRFM limit interrupt, APB registers with refused writes, C header (rtl/rfm/stk_rfm_regs.h) | stk_rfm, stk_rfm_chan, stk_rfm_raa, stk_rfm_track, stk_rfm_regs, stk_rfm_cnt | `make test-rfm` (25 phases against a reference model and a stack model that checks the row and victim bounds of the datasheet, section 5.2, at every ACT), `make formal-rfm` (counting, hold, requests and release of a held bank in one channel at 2 banks and 2 entries), more seeds in `make test-rfm-long`. Not instantiated by stk_axi or stk_nat (Known Issues, section 3). |
| RAM wrappers that map arrays above 4,096 bits to the ASAP7 register-file macros in synthesis | stk_ram_1r1w, stk_ram_tiles | `make test-ram` (buffer shapes on the register-file macro models). No test checks which arrays map to the macros in synthesis. |

Which units are laid out, and the top-level test of the synthesized
netlist, which passes smoke:1 and random:1, are given under Measured results,
Layout. The known issues list every
open fault, every missed or unmeasured target and every check not yet run.
A whole scrub pass is tested at a reduced geometry (`make test-scrub`, run
`complete`). The whole pass at the shipped geometry runs only in
`make test-top-pending`, and no result of it is recorded.

## Release

The controller is at release 1.0. Every feature of the controller's
requirements is built and tested as the feature table states, and the known
issues hold no known data corruption and no known hang. Of the companion
blocks that come after the release, the refresh-management unit is built and
tested alone and is not yet instantiated by stk_axi or stk_nat (Known Issues,
section 3). The sign-off checks that this release does not
meet in full are listed below, each with its entry in the known issues.

| Check | State at this release | Known Issues |
|---|---|---|
| Every unit through `make pnr` at 2,777 ps | Every other unit, or its submodules and the logic beside them, passes. 23 of the units laid out before and five new layout tops passed at 2,777 ps. stk_ecc_enc, stk_core_wsel, stk_chan_rsp, stk_scrub, stk_rmw, stk_bank, stk_chan_rest, stk_port_tq, stk_port_release and stk_rfm passed at 2,780 ps only. stk_sched missed setup by 11.7 ps at WC on its second attempt (2,780 ps). stk_port_nat (hold repair, then detailed placement) and stk_port_axi_rest (a full disk, then hold repair) missed on two attempts each. stk_xbar at eight ports, the four-port stk_chan_rsp and stk_rfm did not finish at 2,777 ps (`make pnr`) | Section 2, "Every unit routed with no DRC violation and no negative slack" |
| 360 MHz for the whole block after placement | Met before placement at 2,777 ps (+93.1 ps stk_axi, +265.7 ps stk_nat at ec2407a, `make synth-block-sta`). The block is laid out unit by unit only | Section 2, "360 MHz at the slow ASAP7 corner, whole design, after placement" |
| Write isolation of tenants on one AXI port | `write_isolation` of `make test-port` fails. The stall is bounded by the throttled tenant's token rate | Section 1, "Writes of a throttled tenant stall the port's later writes" |
| Bounded wait proved without a depth bound | Proved at two entries and one old-data slot (`make formal`). `make formal-sched-live` is undecided after 45 minutes | Section 1, "Bounded-wait proof only at two entries" |
| Poison record after a scrub pass at the shipped geometry | Checked at a reduced geometry by `make test-scrub` (complete). The run at the shipped geometry, `make test-top-pending` (poison_record, about 8.4 million cycles), has no result. A run of 2.5 hours was stopped unfinished | Section 1, "Poison record capacity" |

## Folders

| Folder | Contents |
|---|---|
| rtl/ | RTL by unit, file lists rtl/stk_axi.f, rtl/stk_nat.f, rtl/stk_core.f and rtl/stk_rfm.f, register headers |
| dv/ | Unit testbenches, the top-level testbenches of stk_axi (dv/top) and stk_nat (dv/top_nat), the stk_rfm testbench (dv/rfm), the ordering models (dv/model), the mutant table (dv/mutants) |
| doc/ | Specification (interface.rst), unit datasheets, the stk_rfm datasheet (rfm.rst), design review, verification plan, known issues |
| syn/ | One OpenROAD flow configuration and SDC for every unit |

## Use

The test command is `make ci`, which runs lint, elab, test, formal, mutants and coverage in one make with job counts taken from the number of cores. The tools are Verilator 5.052, ccache,
Yosys with read_slang, slang, Python 3 with galois and reedsolo, and for
`make model` rumur, for `make formal` SymbiYosys, for `make synth` and
`make pnr` the OpenROAD flow with ASAP7 in `$FLOW_HOME`, and for `make gate`
Icarus Verilog.

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on each shipped build (stk_axi, stk_nat and stk_rfm), and no `ref` argument in the slang AST |
| `make elab` | Yosys reads the whole design and finds no latch, initial value, loop, undriven or multiply driven net |
| `make test` | Every unit test and the top-level tests on fixed seeds |
| `make test-long` | More seeds and the 200,000-cycle share runs |
| `make test-top-pending` | Top-level runs that wait on a listed issue, with the tenant counter check |
| `make formal` | SymbiYosys proofs without a depth bound: scheduler order, the scheduler's bounded wait at two entries, the AXI port's read release (per-ID order, one line per slot, start rule), the channel response buffer and crossbar, stk_rmw's old-data slots and poison, and one stk_rfm channel (the bounded wait by abc pdr runs alone by `make formal-sched-live`) |
| `make mutants` | The deliberate one-line faults of dv/mutants/mutants.tsv, each against its test, and the equivalence proofs of `make mutants-equiv` |
| `make coverage` | Line, branch and cover-point coverage of both top-level testbenches and of stk_rfm, merged from the runs of `make test-top`, `make test-top-nat` and `make test-rfm` |
| `make ci` | All of the above from `make lint` to `make coverage`, as `.ci/run` calls it |
| `make model` | Murphi models of the ordering protocol, outside CI |
| `make synth SYN_TOP=<module> SYN_F=<list>` | ASAP7 synthesis and pre-placement timing of one unit |
| `make synth-block SYN_TOP=stk_axi` (or `stk_nat`) | The whole block, synthesized with its hierarchy kept and identical module copies shared (one channel module for four channels), timed whole, with its cells and area by instance. `make synth-block-report` times the netlist again from the flow's database at both corners, `make synth-block-sta` times its setup at WC in OpenSTA without the database, and `make synth-block-units` lists it by instance |
| `make pnr SYN_TOP=<module> [SYN_F=<list>]` | Place and route of one unit from the same configuration and SDC, then its checks: every net routed, no router DRC violation, no negative setup or hold slack at either corner after extraction, and `make gate` |
| `make gate SYN_TOP=<module> [GATE_NETLIST=<netlist>] [GATE_SEED=<n>]` | The routed netlist of one unit (or GATE_NETLIST) beside the unit's RTL, written at word level by Yosys from the synthesis reading, in Icarus with the ASAP7 cell models and both started from X: reset, idle cycles and 500 random cycles of seed GATE_SEED (1 by default), in which every output bit that the RTL shows as known must be equal in the netlist in every cycle |
| `make gate-rtl-icarus SYN_TOP=<module>` | The unit's own sources compiled in Icarus, which fails for every laid-out unit at this revision, so `make gate` uses the word-level RTL |
| `make gate-faults SYN_TOP=<module>` | The deliberate faults of dv/gate/faults.tsv, each in a copy of the unit's netlist or RTL, each of which `make gate` must fail |
| `make gate-top` | Synthesizes stk_axi at a reduced configuration and runs top-level tests on the netlist in Verilator, outside CI |
| `make gate-top-x` | The netlist of `make gate-top` beside its RTL in Icarus from X through reset with idle inputs, compared as by `make gate`, outside CI and alone on the machine |

## Measured results

Every figure below names the make target that measured it and the revision at
which it was recorded. Simulation figures use the reference timing set
(interface specification, section 12.3) and seed 1. Synthesis figures are at
the slow ASAP7 corner before placement, with the 360 MHz clock rounded down to
2,777 ps, except where a row gives 2,780 ps. The runs of
`make test-ecc`, `make test-top` and `make test-top-nat` fail when their figure
misses its target, and those targets passed in `.ci/run` at revision
e170db1, whose RTL is that of this revision.
A figure recorded earlier was not printed again by those runs. The runs of `make test-top-long` and
`make test-top-nat-long` are not part of CI.

| Figure | Target | Measured | Make target | Revision and conditions |
|---|---|---|---|---|
| ECC decoder latency | at most 12 cycles | 8 cycles | `make test-ecc` | 94cb77c, 8,700 decoder vectors. rtl/ecc has changed since only by the split of stk_ecc_correct into 64 lane units (d05b5a2), proved equivalent by Yosys, and `make test-ecc` passed at 8beba5b. |
| Streaming-read data-bus utilization, lowest channel, with 64-beat (4 KiB) INCR bursts | 85 % | 93.8 % | `make test-top` (r10_stream) | dfbbedd, 6,000 cycles. One tenant reads a 4,096-line region from all four ports, each port keeping six 64-beat INCR bursts outstanding, per-bank refresh. The figure holds only for 64-beat bursts. 91.1 % at 25c0323, before the row select took the bank of a refused ACT |
| Shares of four saturating tenants at quanta 4:3:2:1 over 200,000 cycles, at the data bus | within 5 % of each share (0.95 to 1.05 of it) | 40.00 / 30.00 / 20.00 / 10.00 % | `make test-top-long` (fair_share) | be71e33, passed. Tenants confined to channel 0, one third writes, per-bank refresh, 193,329 data-bus cycles in the window (channel 0 busy 96.7 %). The run was started alone by dv/top/run_top.sh on the model of `make test-top-long`. |
| Latency-class p99 read latency, idle against three row-thrashing writers, with the latency-critical tenant confined to banks of its own and the QoS registers at reset apart from its LATENCY_CLASS | rise of at most 20 % | 84 to 88 cycles, 4.8 % | `make test-top` (lc_isolation) | dfbbedd, 3,000 reads per phase, per-bank refresh. Tenant 0 has LATENCY_CLASS set, with LC_RESERVE 0, LC_WAIT 32 and LC_PASS_MAX 4 at reset, and sends single-line reads from port 0, 1 to 24 cycles apart, to bank groups 0 and 1 of every channel. Tenants 1 to 3 write full lines to random lines of their windows in bank groups 2 and 3, each from its own port with 12 single-line writes kept queued. A latency-critical tenant that shares banks with row-thrashing writers is not held to a 20 % rise. 82 to 89 cycles, 8.5 % at 57928f9 |
| stk_nat latency-class p99 read latency, idle against three row-thrashing writers, with the latency-critical tenant confined to banks of its own and the QoS registers at reset apart from its LATENCY_CLASS | rise of at most 20 % | 77 to 77 cycles, 0.0 % on seed 1, and 2.6, 2.6 and 6.6 % on seeds 2 to 4 | `make test-top-nat` (lc_isolation:1), `make test-top-nat-long` (lc_isolation:2 and 3) | b9c2932, 3,000 reads per phase, per-bank refresh. Tenant 0 sends single-line reads from port 0, 1 to 24 cycles apart, to bank groups 0 and 1 of every channel, with the class settings of the stk_axi run. Tenants 1 to 3 write full lines to random lines of bank groups 2 and 3 from the seven other ports, each port with 12 writes kept queued, and were answered 1.70 to 1.81 lines a cycle in all. Seeds 2 to 4 were run by dv/top/run_top.sh on the model of `make test-top-nat`. |
| Random 64-byte 2:1 read/write traffic, lowest channel | 60 % | 60.4 % (mean 61.0 %) on seed 1, and 60.8, 61.4, 60.5 and 61.4 % on seeds 2 to 5. The margin is smaller than the spread between runs (Known Issues, section 1) | `make test-top` (random_util:1), `make test-top-long` (random_util:2 to 5) | dfbbedd, 20,000 cycles, per-bank refresh |
| Shares at quanta 1:1, then 3:1 after a QoS commit under traffic | within 5 % of each share (0.95 to 1.05 of it) | 50.04 / 49.96 %, 75.00 / 25.00 % | `make test-top` (qos_commit) | 1700ea8, 15,000 cycles per phase |
| p99 read latency of a tenant beside a throttled tenant on its AXI port, against the same tenant alone | rise of at most 20 % | 157 to 156 cycles, -0.6 % | `make test-top` (tenant_r_isolation) | e1cb769, two windows of 10,000 cycles |
| stk_nat shares at quanta 4:3:2:1, reads only, 20,000 cycles | within 5 % of each share (0.95 to 1.05 of it) | 39.82 / 29.85 / 20.06 / 10.27 % | `make test-top-nat` (fair_share_read_short) | fff227b |
| stk_nat shares at quanta 4:3:2:1, half writes, over 200,000 cycles | within 5 % of each share (0.95 to 1.05 of it) | 40.03 / 29.85 / 19.97 / 10.15 % | `make test-top-nat-long` (fair_share) | be71e33, passed, 558,890 data-bus cycles over four channels in the window. The figures equal those recorded at 7e3ca29. The run was started alone by dv/top/run_top.sh on the model of `make test-top-nat-long`. |
| stk_nat shares at quanta 4:3:2:1, half writes, 20,000 cycles | within 5 % of each share (0.95 to 1.05 of it) | 39.66 / 29.96 / 20.25 / 10.13 % | `make test-top-nat` (fair_share_short) | fff227b |
| Line coverage of rtl/, both top-level testbenches and the stk_rfm test | 90 % | 99.3 % (2,600 of 2,619) | `make coverage` | e170db1 inside `.ci/run`, the stk_axi and stk_nat runs of `make test-top` and `make test-top-nat` and seed 1 of `make test-rfm`, no exclusion besides assertions |
| Branch coverage of rtl/, both top-level testbenches and the stk_rfm test | 90 % | 98.1 % (1,471 of 1,500) | `make coverage` | As above |
| Cover points | every point hit | 66 of 66 | `make coverage` | As above. The stk_rfm testbench counts its own cover points and fails when one is zero (`make test-rfm`). |
| Mutants of dv/mutants/mutants.tsv | every row killed or proved equivalent | 42 of 45 killed, m03, m37 and m44 proved equivalent | `make mutants` | 344f299 inside `.ci/run`, with the eight rows of stk_rfm (m47 to m54). The proofs hold at the stk_axi configuration and the default parameters. |
| Formal proofs of `make formal` | every task proved or its cover points reached | every task passed | `make formal` | 344f299 inside `.ci/run`, with `formal-rfm`. The bounded wait is proved at two entries only, and `make formal-sched-live` (abc pdr) is undecided after 45 minutes and fails. |
| CI time of the six targets on 8 cores | about 30 minutes | 19 minutes | `.ci/run` (`make ci`) | e170db1, clean clone, empty HOME, passed, beside two layouts and their gate checks. Alone on the machine at 17eb72f, before `make test-rfm`, `make formal-rfm`, eight more mutant rows and the stk_nat `lc_isolation` run, it took 14.6 minutes (verification plan, section 11.3) |
| CI time of the six targets on 2 cores | within 120 minutes, aim about 70 | 50.7 minutes at e0fca22, not measured at this revision | `.ci/run` (`make ci`) under `taskset -c 0,1` | e0fca22, clean clone, empty HOME, passed, with no other build, test or layout on the machine (verification plan, section 11.3). The eight-core run at 344f299 used about 133 minutes of processor time against 113 for the eight-core run at e0fca22, so a two-core run is expected near 60 minutes, but none was made (Known Issues, section 2). |
| stk_ecc_dec: cells, worst setup slack | 0 ps or more | 121,420 cells, +1,014.6 ps | `make synth SYN_TOP=stk_ecc_dec` | ec2407a, at 2,777 ps. The worst path runs from `word_i` into the syndrome stage. |
| stk_ecc_enc: cells, worst setup slack | 0 ps or more | 9,271 cells, +1,365.4 ps | `make synth SYN_TOP=stk_ecc_enc` | ec2407a, at 2,777 ps |
| stk_bank: cells, worst setup slack | 0 ps or more | 35,488 cells, 4,303.7 um^2, +912.9 ps (register to register +1,430.2 ps) | `make synth SYN_TOP=stk_bank SYN_F=rtl/bank/stk_bank.f` | ec2407a, at 2,777 ps. The worst path runs from `timing_shadow_i`, given 30 % of the period as input delay, into the readiness registers of `stk_bank_ready`. |
| stk_regs: cells, worst setup slack | 0 ps or more | 99,568 cells, 13,615.7 um^2, +604.2 ps (register to register +604.2 ps) | `make synth SYN_TOP=stk_regs SYN_F=rtl/regs/stk_regs.f` | ec2407a, at 2,777 ps. The worst path runs inside stk_regs_timing from the timing registers to the register of the committed refresh rule. PRDATA and the address decode of PSLVERR come from registers loaded in the APB setup phase. |
| stk_qos at four ports (stk_axi): cells, worst setup slack | 0 ps or more | 10,473 cells, 1,282 um^2, +224.8 ps (register to register +1,661.9 ps) | `make synth SYN_TOP=stk_qos SYN_F=rtl/qos/stk_qos.f` | ec2407a, at 2,777 ps |
| stk_qos at eight ports (stk_nat): cells, worst setup slack | 0 ps or more | 17,990 cells, 2,240 um^2, +222.0 ps (register to register +1,632.3 ps) | `make synth SYN_TOP=stk_qos SYN_F=rtl/qos/stk_qos.f VERILOG_TOP_PARAMS="CFG stk_pkg::STK_CFG_NAT"` | ec2407a, at 2,777 ps |
| stk_port_axi with its RAM macros: cells, worst setup slack | 0 ps or more | 232,328 cells, 37,866 um^2, 30 macros, +126.0 ps (register to register +317.9 ps) | `make synth SYN_TOP=stk_port_axi SYN_F=rtl/port/stk_port_axi.f SYNTH_HIERARCHICAL=1 VERILOG_TOP_PARAMS=` | ec2407a, at 2,777 ps. The worst path runs from `qos_cfg_i` into the read splitter. |
| stk_port_nat with its RAM macros: cells, worst setup slack | 0 ps or more | 111,080 cells, 21,535 um^2, 26 macros, +581.3 ps (register to register +581.3 ps) | `make synth SYN_TOP=stk_port_nat SYN_F=rtl/port/stk_port_nat.f SYNTH_HIERARCHICAL=1 VERILOG_TOP_PARAMS=` | ec2407a, at 2,777 ps. The worst path runs from a tenant queue stage into the write credit counts. |
| Whole stk_axi (four channels, four ports, RAMs on register-file macros) | 0 ps or more | 2,587,425 cells, 378,902 um^2, 252 macros, +93.1 ps | `make synth-block SYN_TOP=stk_axi`, timed by `make synth-block-sta SYN_TOP=stk_axi` | ec2407a, at 2,777 ps. Synthesis 26 minutes on one core beside other jobs, timing 3 minutes. |
| Whole stk_nat (four channels, eight ports, RAMs on register-file macros) | 0 ps or more | 2,593,313 cells, 405,180 um^2, 340 macros, +265.7 ps | `make synth-block SYN_TOP=stk_nat`, timed by `make synth-block-sta SYN_TOP=stk_nat` | ec2407a, at 2,777 ps, with the row select of the random 2:1 change. Synthesis 31 minutes on one core beside other jobs, timing 3 minutes. |
| stk_chan, stk_axi configuration: 64-entry scheduler, timing checker, refresh, RMW and decoder | 0 ps or more | 352,320 cells, 48,643 um^2, +157.9 ps (register to register +336.9 ps) | `make synth SYN_TOP=stk_chan SYN_F=rtl/chan/stk_chan.f SYNTH_HIERARCHICAL=1` | 0ce73cd, at 2,780 ps, not synthesized again at 2,777 ps, before the readiness merge of `stk_bank_ready` was synthesized (Known Issues, section 1), so the figure is optimistic. The channels of the whole-block rows are of the present RTL. |
| stk_chan, stk_nat configuration (eight ports) | 0 ps or more | 354,128 cells, 48,853 um^2, +157.9 ps (register to register +336.9 ps) | `make synth SYN_TOP=stk_chan SYN_F=rtl/chan/stk_chan.f SYNTH_HIERARCHICAL=1 VERILOG_TOP_PARAMS="CFG stk_pkg::STK_CFG_NAT"` | At 2,780 ps, not synthesized again at 2,777 ps. As above. Optimistic, as above. |
| stk_rfm, four channels (refresh-management unit, tables on 40 register-file macros) | 0 ps or more | 139,265 cells, 20,018 um^2, +78.5 ps (register to register +919.8 ps) | `make synth SYN_TOP=stk_rfm SYN_F=rtl/stk_rfm.f VERILOG_TOP_PARAMS=` | ec2407a, at 2,777 ps. The worst path runs from `obs_i`, given 30 % of the period as input delay, through the tenant decode into a tenant count of `stk_rfm_cnt`. |
| stk_rfm unit test: outputs and APB checked against the reference model in every cycle, row and victim bounds checked at every ACT | no mismatch, no bound passed | 25 phases pass, 4,805,148 cycles, 3,471,794 bound checks, largest share of the victim bound 0.81 and of the row bound 0.83 | `make test-rfm` | 526c32c, seed 1. `make test-rfm-long` passed seeds 2 to 4 at 4ac8df9, whose unit RTL is the same. |
| stk_rfm channel proofs | every task proved or its cover points reached | every task passed | `make formal-rfm` | 88cfa88, 2 banks and 2 entries (verification plan, section 9.10) |
| stk_rfm lines and branches, from its own test | 90 % | 99.1 % of lines, 99.4 % of branches | `make coverage` (run of `make test-rfm`) | 453b129. The two lines missed saturate the 32-bit tenant counts. |

The whole-block rows keep the hierarchy. `make synth-block` first points
identical module copies at one module, so the four channels, with the decoder
inside each, are one module synthesized once, and so is every port unit that
does not depend on the port's index. `make synth-block-sta` reads the Yosys
netlist into OpenSTA with the block's constraints (the clock at 2,777 ps, 30 %
of the period as maximum and 5 % as minimum delay at every port), so the
paths between units are timed as well, and it gives the worst setup slack by
pair of start unit and end unit. It times setup at WC only. Hold before
placement was not timed for these netlists. In stk_axi the worst paths stay
inside each channel, from the scheduler's pickers into the bank timers
(+93.1 ps). In stk_nat the worst paths run from a port's tenant queue into a
channel's scheduler (+265.7 ps), and the worst inside a channel has +283.1 ps.

Two faults of the block were found by the first whole-block runs of this
revision and fixed before the rows above. At 36106aa stk_axi missed by
43.5 ps on paths from a port's tenant queue through the admission arbiter
into `stk_power`, whose wake issued PDX in the same cycle, and on into the
timers of every bank. `stk_power` now registers the admission before every
power decision (interface specification, section 8.5). At the same revision
stk_nat missed by 391.9 ps on paths from the line counts of the channel
response buffers through the eight-port matching of `stk_xbar` into the read
address of each buffer's RAM. The crossbar now matches one cycle ahead on
next-cycle availability and registers its take (Data Path, section 5). Both
misses were measured on netlists that also lacked the readiness merge of
`stk_bank_ready` (Known Issues, section 1). The figure of revision 9a169db
(-526.9 ps) linked one channel netlist into the rest of the block.

The cells and area of both blocks by unit are listed below, summed over
instances from the hierarchical statistics of the runs above
(`make synth-block-units`), stk_axi at a61bbd1 and stk_nat at d4bb66e. In stk_nat the top module of each port is
flattened into the block, so its row is the block less the other units.

| Unit | stk_axi cells | stk_axi area (um^2) | stk_nat cells | stk_nat area (um^2) |
|---|---|---|---|---|
| Host ports with their RAM macros (4 in stk_axi, 8 in stk_nat) | 937,851 | 152,158.1 | 885,080 | 172,018.1 |
| of which address maps | 56,584 | 7,137.2 | 105,944 | 13,491.2 |
| Admission arbiters, QoS (4) | 40,676 | 5,016.4 | 70,096 | 8,817.6 |
| Write-data steering (4) | 20,348 | 1,861.2 | 34,004 | 3,109.6 |
| Registers, stk_regs | 104,057 | 14,179.4 | 113,080 | 15,189.0 |
| Token buckets | 9,209 | 1,014.3 | 8,827 | 981.2 |
| Response crossbar | 5,535 | 696.1 | 11,076 | 1,372.4 |
| Scrub and error log | 17,047 | 2,338.2 | 17,078 | 2,339.0 |
| Init | 2,599 | 242.1 | 2,427 | 239.7 |
| Channels (4) | 1,438,620 | 198,400.0 | 1,442,920 | 199,066.0 |
| One channel | 359,655 | 49,600.0 | 360,730 | 49,766.5 |
| of which scheduler | 161,115 | 19,127.8 | 161,513 | 19,196.2 |
| of which ECC decoder | 126,284 | 16,733.0 | 126,210 | 16,731.2 |
| of which timing checker, stk_bank | 44,764 | 5,266.4 | 44,016 | 5,202.6 |
| of which RMW with its encoder | 14,232 | 5,369.3 | 14,203 | 5,361.1 |
| of which poison record | 3,929 | 566.2 | 3,952 | 577.3 |
| of which response buffer | 2,434 | 1,293.9 | 4,021 | 1,463.1 |
| of which refresh and power | 1,679 | 196.5 | 1,597 | 188.1 |
| of which glue and read return | 5,218 | 1,046.9 | 5,218 | 1,046.9 |
| Whole block | 2,575,952 | 375,907.6 | 2,584,600 | 403,134.1 |

The two stk_chan rows of the table above were
synthesized alone at revision 0ce73cd, and their worst path runs from the
`enable_i` input, given 30 % of the period as input delay, into a bank timer.
The port rows are of the current port RTL. The synthesis of stk_qos alone
was run with its inputs given 30 % of the period as port delay, although
they come from registers in the block. The known issues (section 2) list
these with the open faults.

### Layout

The block holds about 2.6 million cells, far past 40,000, so `make pnr` lays
it out unit by unit.
Each unit is laid out at its full size from the shared configuration and SDC,
with its ports constrained as in synthesis. The units in the table below
passed every check of `make pnr` at their layouts. The rows without a period
beside the unit were laid out at the 2,777 ps clock at revision ec2407a,
whose RTL is that of this revision, and their routed netlists pass the
comparison of `make gate` (seed 1) against the unit's RTL. The rows marked
2,780 ps were laid out at that period at the revision they name, with the
reset check that `make gate` made then, and were not laid out again at
2,777 ps (Known Issues, section 2). Slack is measured after detailed route
and extraction with propagated clocks, and includes reset recovery and
removal. Run time is the sum of the flow steps from floorplan to finish.

| Unit | Cells | Cell area (um^2) | Setup slack, WC | Hold slack, BC | Router DRC | Run time | Make target |
|---|---|---|---|---|---|---|---|
| stk_power | 909 | 95.6 | +339.6 ps | +42.3 ps | 0 | 3 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_power` |
| stk_ref | 981 | 111.7 | +734.9 ps | +45.8 ps | 0 | 4 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_ref` |
| stk_init | 3,383 | 308.9 | +787.2 ps | +37.9 ps | 0 | 7 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_init` |
| stk_elog | 6,926 | 980.0 | +844.6 ps | +42.7 ps | 0 | 15 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_elog` |
| stk_ecc_enc, at 2,780 ps | 10,521 | 1,689.2 | +1,078.1 ps | +51.2 ps | 0 | 94 min (three threads) | `make pnr SYN_TOP=stk_ecc_enc` |
| stk_xbar (core utilization 5 %, pin-limited) | 9,101 | 968.2 | +803.7 ps | +32.8 ps | 0 | 45 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_xbar` |
| stk_regs_err (register group of stk_regs) | 1,971 | 238.2 | +519.0 ps | +37.0 ps | 0 | 5 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_regs_err` |
| stk_regs_ecc (register group of stk_regs) | 2,273 | 285.3 | +663.0 ps | +47.9 ps | 0 | 5 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_regs_ecc` |
| stk_regs_timing (register group of stk_regs) | 5,612 | 679.2 | +423.9 ps | +47.9 ps | 0 | 10 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_regs_timing` |
| stk_regs_map (register group of stk_regs) | 4,831 | 554.8 | +244.1 ps | +47.0 ps | 0 | 11 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_regs_map` |
| stk_core_wsel (write-data steering of one channel, core utilization 5 %, pin-limited), at 2,780 ps | 7,095 | 565.8 | +790.5 ps | +92.7 ps | 0 | 50 min wall | `make pnr SYN_TOP=stk_core_wsel` |
| stk_poison_rec | 4,311 | 608.6 | +943.3 ps | +47.1 ps | 0 | 10 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_poison_rec` |
| stk_regs_qos (register group of stk_regs) | 6,441 | 851.8 | +363.0 ps | +40.8 ps | 0 | 14 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_regs_qos` |
| stk_regs_conflict (register group of stk_regs) | 5,339 | 652.5 | +591.6 ps | +34.2 ps | 0 | 9 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_regs_conflict` |
| stk_ecc_init (decoder stage of stk_ecc_dec) | 5,888 | 737.6 | +927.2 ps | +87.2 ps | 0 | 8 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_ecc_init` |
| stk_ecc_erasure (decoder stage of stk_ecc_dec) | 7,202 | 929.5 | +1,149.6 ps | +37.3 ps | 0 | 11 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_ecc_erasure` |
| stk_ecc_bm_stage (decoder stage, FIRST_SLOT 6) | 10,537 | 1,273.1 | +497.5 ps | +74.7 ps | 0 | 14 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_ecc_bm_stage` |
| stk_ecc_syndrome (decoder stage of stk_ecc_dec) | 10,872 | 1,685.3 | +791.5 ps | +207.5 ps | 0 | 27 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_ecc_syndrome` |
| stk_chan_rsp, at 2,780 ps | 4,673 | 1,673.9 | +1,467.6 ps | +32.6 ps | 0 | 47 min wall (three threads, three layouts at once) | `make pnr SYN_TOP=stk_chan_rsp` |
| stk_qos (stk_axi configuration, four ports) | 12,274 | 1,415.2 | +70.2 ps | +40.4 ps | 0 | 29 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_qos` |
| stk_scrub (patrol scrub and error log), at 2,780 ps | 17,309 | 2,387.5 | +838.0 ps | +36.0 ps | 0 | 85 min wall (three threads, three layouts at once) | `make pnr SYN_TOP=stk_scrub` |
| stk_amap (stk_axi configuration) | 16,090 | 1,884.4 | +452.9 ps | +48.3 ps | 0 | 27 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_amap` |
| stk_regs_cnt_tenant (tenant bank of stk_regs_cnt) | 8,550 | 1,128.0 | +418.4 ps | +35.7 ps | 0 | 16 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_regs_cnt_tenant` |
| stk_rmw (21 register-file macros and 9,726 hold buffers, revision 51e49da), at 2,780 ps | 27,157 | 6,585.5 | +678.2 ps | +14.0 ps | 0 | 85 min wall (three threads, beside the block timing, lint and test builds) | `make pnr SYN_TOP=stk_rmw` |
| stk_ecc_chien (decoder stage of stk_ecc_dec) | 16,274 | 2,692.4 | +1,092.6 ps | +72.4 ps | 0 | 30 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_ecc_chien` |
| stk_regs_cnt_rest (logic of stk_regs_cnt beside its tenant banks, core utilization 20 %) | 10,456 | 1,137.3 | +367.4 ps | +62.9 ps | 0 | 22 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_regs_cnt_rest` |
| stk_ecc_forney (one data lane of stk_ecc_correct) | 822 | 89.5 | +1,093.8 ps | +116.0 ps | 0 | 3 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_ecc_forney` |
| stk_bank (bank, bank-group and four-activate-window timing checker, revision bee9f94), at 2,780 ps | 38,522 | 4,534.9 | +687.4 ps | +41.6 ps | 0 | 71 min wall (three threads, beside the netlist build and two other layouts), detailed route peak 11.5 GB | `make pnr SYN_TOP=stk_bank` |
| stk_chan_rest (logic of stk_chan beside its units, feedthroughs dropped, core utilization 12 %, pin-limited, 5,670 hold buffers, revision 9445326), at 2,780 ps | 16,323 | 1,863.3 | +535.5 ps | +34.0 ps | 0 | 43 min (two threads, detailed route 35 min at 7.2 GB) | `make pnr SYN_TOP=stk_chan_rest` |
| stk_port_tq (tenant queues of stk_port_axi, `STK_CFG_AXI_PORT_PNR`, revision c249c1f), at 2,780 ps | 20,799 | 2,933.5 | +567.1 ps | +38.9 ps | 0 | 45 min wall (beside other layouts and netlist builds) | `make pnr SYN_TOP=stk_port_tq` |
| stk_port_release (read release of stk_port_axi, `STK_CFG_AXI_PORT_PNR`, revision c249c1f), at 2,780 ps | 17,212 | 2,417.2 | +611.7 ps | +38.6 ps | 0 | 55 min wall (about 25 min of it paused for other work) | `make pnr SYN_TOP=stk_port_release` |
| stk_port_txq (AR tracker queue of stk_port_axi, N 8) | 8,567 | 1,184.1 | +262.3 ps | +44.7 ps | 0 | 17 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_port_txq` |
| stk_rfm at one channel (`STK_CFG_RFM_PNR`, registers and tenant counts whole, 10 register-file macros, revision 24466bb), at 2,780 ps | 46,090 | 6,727.4 | +337.8 ps | +21.8 ps | 0 | 84 min wall (three threads, beside unit builds) | `make pnr SYN_TOP=stk_rfm` |
| stk_ecc_dec_rest (valid, tag and data delay of stk_ecc_dec beside its stages, core utilization 30 %, 1,521 hold buffers) | 8,069 | 1,846.7 | +892.1 ps | +27.0 ps | 0 | 20 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_ecc_dec_rest` |
| stk_regs_rest (logic of stk_regs beside its register groups, core utilization 20 %) | 10,305 | 1,186.9 | +591.1 ps | +38.8 ps | 0 | 17 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_regs_rest` |
| stk_qos_tokens (token buckets shared by the channels, the same at both builds) | 8,793 | 969.5 | +771.2 ps | +53.8 ps | 0 | 16 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_qos_tokens` |
| stk_qos at eight ports (stk_nat configuration, core utilization 25 %) | 21,460 | 2,500.9 | +35.4 ps | +40.5 ps | 0 | 50 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_qos PNR_VARIANT=nat` |
| stk_chan_rsp at eight ports (stk_nat configuration) | 6,452 | 1,861.5 | +649.1 ps | +29.5 ps | 0 | 18 min wall (two threads, beside other layouts) | `make pnr SYN_TOP=stk_chan_rsp PNR_VARIANT=nat` |

Larger units are laid out by their submodules, with layout tops for the logic
beside them, or at reduced configurations (verification plan, section 12).
The routed netlist of stk_rfm passes `make gate` with the comparison of
revision 7cea706, run beside the RTL of 24466bb from which it was built.
Since 24466bb, `stk_rfm_cnt` counts the tenant events in their own cycle
instead of one cycle later, and that change has not been laid out. Its layout
at 2,777 ps was stopped by the kernel for memory in detailed route (Known
Issues, section 2).
The parts that have not passed a layout are stk_sched (setup -11.7 ps at WC
on its second attempt at 2,780 ps, revision 8a9baf8), stk_port_axi_rest, the
whole port stk_port_nat and stk_xbar at eight ports, whose layout was stopped
by the kernel for memory in detailed route (Known Issues, section 2).
The synthesized netlist of a reduced stk_axi configuration passes smoke:1 and
random:1 in `make gate-top` at revision dedd8a4 (verification plan, sections
10.2 and 10.3). The netlist of revision 2ca5599, started from X in Icarus,
left reset with every control output known in the check that `make
gate-top-x` made then (named control fields against fixed values,
verification plan, section 10.4). The comparison with the RTL that the target
makes now has not been run.
