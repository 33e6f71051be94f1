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

```
 AXI4 ports (4)
   stk_port_axi + stk_amap ──┐
   stk_port_axi + stk_amap ──┼── stk_qos admission, one arbiter per channel ──┐
   ...                       ┘                                               │
              ┌──────────────── stk_chan, one per pseudo-channel ────────────┴───┐
              │ stk_sched 64-entry queue ── row and column pickers ── PHY cmd     │
              │ stk_bank timing checker          stk_ref refresh                  │
              │ stk_rmw write buffer ── merge ── stk_ecc_enc ── PHY wdata         │
              │ PHY rdata ── stk_ecc_dec ── channel response buffer ──┐           │
              └───────────────────────────────────────────────────────┼───────────┘
 port response buffers <──────────── stk_xbar response crossbar ─────┘
 stk_init, stk_regs (APB)
```

## Features

The features below are built and covered by the tests named in the
verification plan (doc/verification.rst).

| Feature | Units |
|---|---|
| stk_axi: four AXI4 slave ports of 512 bits, INCR, WRAP and FIXED bursts of every size, 128 reads and 64 writes outstanding per port, per-ID in-order read release, B after admission | stk_port_axi |
| Address map with bit selects, XOR hashing, tenant windows, confinement to channels and banks, per-tenant row base and a map conflict check | stk_amap, stk_regs |
| Admission by deficit-weighted round robin over tenants, one request per channel per cycle | stk_qos |
| 64-entry channel queue with same-address ordering, open-page reordering, one-cycle-ahead row picker and one column command per cycle | stk_sched |
| Every DRAM timing a register, checked per bank, bank group and channel with the four-activate window, committed through shadows at a safe point | stk_bank |
| All-bank refresh with postponement and pull-in, urgent refresh that blocks the affected banks | stk_ref |
| Programmable mode-register sequence and PHY training handshake | stk_init |
| Partial writes by read-modify-write, poisoned lines never re-encoded as good | stk_rmw |
| RS(72,64) errors-and-erasures decoder, fixed latency, reformulated inversionless Berlekamp-Massey with two iterations per stage, poison recognition | stk_ecc_enc, stk_ecc_dec |
| Per-port channel response queues and a round-robin channel-to-port matching | stk_chan_rsp, stk_xbar |
| APB registers with PSLVERR checks, interrupts, ECC and PHY error counters, C header (rtl/regs/stk_hbmc_regs.h) | stk_regs |

Not yet built: the stk_nat top and its native port, token buckets, the
latency-critical class, starvation caps and queue reservations, write batching
on watermarks, per-bank refresh, power-down and self-refresh, the patrol
scrubber and error log, and the per-tenant counters and latency histograms.
doc/known_issues.rst lists these and every open fault.

## Layout

| Folder | Contents |
|---|---|
| rtl/ | RTL by unit, file lists rtl/stk_axi.f and rtl/stk_core.f, register header |
| dv/ | Unit testbenches, the top-level testbench (dv/top), the ordering models (dv/model), the mutant table (dv/mutants) |
| doc/ | Specification (interface.rst) and unit datasheets, design review, verification plan, known issues |
| syn/ | One OpenROAD flow configuration and SDC for every unit |

## Use

The test command is `make lint elab test formal mutants`. The tools are Verilator 5.052,
Yosys with read_slang, slang, Python 3 with galois and reedsolo, and for
`make model` rumur, for `make formal` SymbiYosys, and for `make synth` the
OpenROAD flow with ASAP7 in `$FLOW_HOME`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator -Wall and slang on each shipped build |
| `make elab` | Yosys reads the whole design and finds no latch, initial value, loop, undriven or multiply driven net |
| `make test` | Every unit test and the top-level tests on fixed seeds |
| `make test-long` | More seeds |
| `make formal` | SymbiYosys proofs |
| `make mutants` | The 30 deliberate one-line faults of dv/mutants/mutants.tsv, each against its test |
| `make model` | Murphi models of the ordering protocol, outside CI |
| `make synth SYN_TOP=<module> SYN_F=<list>` | ASAP7 synthesis and pre-placement timing of one unit |

## Measured results

Every figure below names the make target that measured it, on the team's
reference timing set (doc/interface.rst, section 11.3). Synthesis figures are
at the slow ASAP7 corner before placement.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| ECC decoder latency | at most 12 cycles | 8 cycles | `make test-ecc` |
| Streaming-read data-bus utilization, lowest channel | 85 % | 91.0 % | `make test-top` (r10_stream) |
| Arbiter shares at quanta 4:3:2:1 over 20,000 cycles | within 5 % | 40.00 / 30.00 / 20.00 / 10.00 % | `make test-qos` |
| stk_ecc_dec: cells, worst setup slack at 2.78 ns | 0 ps or more | 120,968 cells, +1,047 ps | `make synth SYN_TOP=stk_ecc_dec` |
| stk_ecc_enc: cells, worst setup slack | 0 ps or more | 9,271 cells, +1,368 ps | `make synth SYN_TOP=stk_ecc_enc` |
| stk_regs: cells, worst setup slack | 0 ps or more | 25,820 cells, +298 ps | `make synth SYN_TOP=stk_regs SYN_F=rtl/regs/stk_regs.f` |
| stk_qos: cells, worst setup slack | 0 ps or more | 1,411 cells, +341 ps | `make synth SYN_TOP=stk_qos SYN_F=rtl/qos/stk_qos.f` |
| stk_sched with stk_bank at 16 entries | 0 ps or more | 50,941 cells, +130 ps | `make synth SYN_TOP=stk_sched_syn_small SYN_F=dv/sched/syn/stk_sched_syn.f` |

Not yet measured: the fairness target at the top level over 200,000 cycles,
the latency-critical p99 rise, random 2:1 utilization, timing of the 64-entry
scheduler and of the whole block, and coverage. stk_port_axi was synthesized
only with a stand-in for its RAMs (doc/port.rst). doc/known_issues.rst lists
these with the open faults.
