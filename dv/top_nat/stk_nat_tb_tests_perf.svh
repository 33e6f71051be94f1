// ============================================================================
// stk_nat_tb_tests_perf.svh
// Latency isolation of the latency class on stk_nat
// ============================================================================

// Included in the body of stk_nat_tb_tests.

// ---- Helpers -------------------------------------------------------------------

bit flood_on;

task write_tenant_qos(int unsigned tenant, bit work_conserving, bit latency_class,
                      int unsigned entry_cap);
  env.apb.write(REG_TENANT_QOS + 4 * tenant, {
                17'd0, 7'(entry_cap), 6'd0, latency_class, work_conserving});
endtask

function longint unsigned line_at(int unsigned tenant, int unsigned channel,
                                  int unsigned bank_group, int unsigned bank,
                                  int unsigned row_offset, int unsigned column);
  longint unsigned line;
  if (!env.map.encode_line(tenant, channel, bank_group, bank, row_offset, column, line))
    stk_tb_log::error($sformatf(
                      "test setup: no line of tenant %0d at ch%0d bg%0d ba%0d row+%0d col %0d",
                      tenant,
                      channel,
                      bank_group,
                      bank,
                      row_offset,
                      column
                      ));
  return line;
endfunction

// Same rank as stk_tb_stats::percentile, on samples already sorted
function int unsigned percentile(int unsigned sorted[$], int unsigned percent);
  int unsigned index;
  if (sorted.size() == 0) return 0;
  index = (sorted.size() * percent + 99) / 100;
  if (index > 0) index--;
  return sorted[index];
endfunction

// Write lines of a port answered so far
function longint writes_answered(int unsigned port);
  return env.nat[port].count_wr - env.nat[port].wr_out.size();
endfunction

// Keeps a port busy with full writes of one tenant to random lines of its
// window, one new request a cycle up to depth queued, until flood_on falls.
// The port sends at most one request a cycle, so it always has a write to
// send while it holds a write credit.
task flood(int unsigned port, int unsigned tenant, int unsigned depth);
  fork
    begin
      while (flood_on) begin
        if (env.nat[port].queued() < depth)
          env.nat[port].push(make(port, 1, tenant, base(tenant) + rng.below(
                                  env.setup.tenant[tenant].lines())));
        @(env.clock.tick);
      end
    end
  join_none
endtask

task flood_stop(string what);
  flood_on = 0;
  env.drain(what);
endtask

// ---- Latency isolation of the latency-critical tenant ------------------------------
// As lc_isolation of the stk_axi testbench. Tenant 0 is latency-critical,
// confined to bank groups 0 and 1 of every channel and carried by port 0.
// Tenants 1 to 3 are confined to bank groups 2 and 3 and carried by the seven
// other ports, tenant 1 by ports 1, 4 and 7, tenant 2 by ports 2 and 5 and
// tenant 3 by ports 3 and 6. Tenant 0's single-line reads are measured from
// send to response with the writers idle and then writing full lines to
// random rows, per-bank refresh in both.

task lc_phase(string what, int unsigned reads, int unsigned gap_max, output int unsigned p99);
  stk_nat_tb_req sent   [$];
  int unsigned   latency[$];
  longint        checked;
  longint        sum;
  checked = env.sb.count_checked_bytes;
  for (int i = 0; i < int'(reads); i++) begin
    stk_nat_tb_req req;
    req = make(0, 0, 0, line_at(0, rng.below(4), rng.below(2), rng.below(4),
                                rng.below(env.setup.rows_of(0)), rng.below(16)));
    env.nat[0].push(req);
    sent.push_back(req);
    env.clock.wait_cycles(1 + rng.below(gap_max));
  end
  while (env.nat[0].outstanding() != 0) @(env.clock.tick);

  // every read answered NAT_OK and compared byte by byte
  sum = 0;
  foreach (sent[i]) begin
    if (!sent[i].done || sent[i].status != NAT_OK) begin
      stk_tb_log::error($sformatf("lc_isolation %s: %s read %s", what, sent[i].done ?
                                  sent[i].status.name() : "without a response", sent[i].text()));
      continue;
    end
    latency.push_back(int'(sent[i].rsp_cycle - sent[i].send_cycle));
    sum += latency[$];
  end
  checked = env.sb.count_checked_bytes - checked;
  if (checked != longint'(reads) * STRB_W)
    stk_tb_log::error($sformatf(
                      "lc_isolation %s: %0d bytes compared by the scoreboard for %0d reads, expected %0d",
                      what,
                      checked,
                      reads,
                      longint'(reads) * STRB_W
                      ));
  latency.sort();
  p99 = percentile(latency, 99);
  stk_tb_log::info($sformatf(
                   "lc_isolation %s: tenant 0 read latency, sent to response, %0d reads, mean %.1f, p50 %0d, p99 %0d, max %0d cycles",
                   what,
                   latency.size(),
                   (latency.size() == 0) ? 0.0 : real'(sum) / latency.size(),
                   percentile(latency, 50),
                   p99,
                   percentile(latency, 100)
                   ));
endtask

task lc_isolation();
  int unsigned reads;
  int unsigned idle_p99;
  int unsigned busy_p99;
  real         rise;
  longint      start;
  longint      cycles;
  longint      answered [NUM_TENANTS];
  longint      total;
  real         bank_rate;
  real         least;
  if (!$value$plusargs("lc_reads=%d", reads)) reads = 3000;
  foreach (env.port_from_field[p]) begin
    env.port_from_field[p] = 0;
    env.port_tenant[p]     = (p == 0) ? 0 : 1 + (p - 1) % 3;
  end
  env.setup.tenant[0].bank_mask  = 4'h8;
  env.setup.tenant[0].bank_value = 4'h0;
  for (int t = 1; t < 4; t++) begin
    env.setup.tenant[t].bank_mask  = 4'h8;
    env.setup.tenant[t].bank_value = 4'h8;
  end
  env.setup.pack_rows();
  env.setup.refresh_per_bank = 1;
  env.bring_up();
  write_tenant_qos(0, 1, 1, 64);
  env.apb.write(REG_COMMIT, 32'h2);

  // writers idle
  env.clock.wait_cycles(500);
  lc_phase("idle", reads, 24, idle_p99);

  // writers thrashing rows
  start = env.clock.cycle;
  env.start_window();
  foreach (answered[t]) answered[t] = 0;
  for (int p = 1; p < 8; p++) answered[env.port_tenant[p]] -= writes_answered(p);
  flood_on = 1;
  for (int p = 1; p < 8; p++) flood(p, env.port_tenant[p], 12);
  env.clock.wait_cycles(2000);
  lc_phase("with writers", reads, 24, busy_p99);
  cycles = env.clock.cycle - start;
  for (int p = 1; p < 8; p++) answered[env.port_tenant[p]] += writes_answered(p);
  env.report_bus("lc_isolation");
  flood_stop("lc_isolation writers");

  // The writers offer more than their banks can take. A write to a random
  // row needs an ACT of its own, and each of the eight writer banks of a
  // channel takes one ACT per T_RC (four DRAM clocks a cycle). Each tenant
  // must be answered at least half of its equal share of that rate.
  bank_rate = 4.0 * $size(env.phy.chan) * 8 / env.setup.timing[T_RC];
  least = 0.5 * bank_rate * cycles / 3;
  total = 0;
  for (int t = 1; t < 4; t++) begin
    total += answered[t];
    if (answered[t] < least)
      stk_tb_log::error($sformatf(
                        "lc_isolation: tenant %0d was answered %0d write lines in %0d cycles, fewer than %.0f",
                        t,
                        answered[t],
                        cycles,
                        least
                        ));
  end
  stk_tb_log::info($sformatf(
                   "lc_isolation: writers answered %0d, %0d and %0d lines in %0d cycles, %.2f a cycle, floor %.0f each (row-miss limit %.2f a cycle)",
                   answered[1],
                   answered[2],
                   answered[3],
                   cycles,
                   real'(total) / cycles,
                   least,
                   bank_rate
                   ));

  rise = (idle_p99 == 0) ? 1.0e9 : real'(busy_p99) / real'(idle_p99) - 1.0;
  stk_tb_log::info($sformatf(
                   "lc_isolation: p99 read latency %0d cycles idle, %0d with writers, rise %.1f%%, target 20%%",
                   idle_p99,
                   busy_p99,
                   100.0 * rise
                   ));
  if (rise > 0.20) stk_tb_log::error("lc_isolation: p99 latency rise above the 20% target");
  env.quiesce();
endtask
