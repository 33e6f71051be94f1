// ============================================================================
// stk_tb_tests_perf.svh
// Measured targets: shares, latency isolation, utilization
// ============================================================================

// Included in the body of stk_tb_tests.

// ---- Helpers -------------------------------------------------------------------

// Four tenants, one per port by PORT_CFG, each with its own rows
function void tenant_per_port();
  foreach (env.setup.port_from_user[p]) begin
    env.setup.port_from_user[p] = 0;
    env.setup.port_tenant[p] = p;
  end
endfunction

task write_tenant_qos(int unsigned tenant, bit work_conserving, bit latency_class,
                      int unsigned entry_cap);
  env.apb.write(REG_TENANT_QOS + 4 * tenant, {
                17'd0, 7'(entry_cap), 6'd0, latency_class, work_conserving});
endtask

// Data-bus cycles of a tenant over the window, summed over channels
function longint tenant_busy(int unsigned tenant);
  longint sum;
  sum = 0;
  foreach (env.phy.chan[c]) sum += env.phy.chan[c].busy_tenant[tenant];
  return sum;
endfunction

// ---- Fair shares at quanta 4:3:2:1 -------------------------------------------------
// Four tenants on their own ports keep reads and writes of 16-line bursts
// queued without pause. All four are confined to channel 0, so its arbiter
// decides the shares. Over two or more channels the 128 response slots of a
// port, held from burst split to delivery, limit the tenant of the largest
// share before the arbiters do. Each tenant's data-bus cycles are counted by
// the PHY model from the rows it owns.

task fair_share();
  int unsigned cycles;
  int unsigned warm;
  real         share         [4];
  real         target        [4];
  longint      total;
  longint      empty_cycles  [4];
  int unsigned write_percent;
  if (!$value$plusargs("window=%d", cycles)) cycles = 200000;
  if (!$value$plusargs("write_percent=%d", write_percent)) write_percent = 33;
  warm = 3000;
  env.max_cycles = longint'(cycles) + 200000;
  tenant_per_port();
  for (int t = 0; t < 4; t++) begin
    env.setup.tenant[t].channel_mask  = 2'b11;
    env.setup.tenant[t].channel_value = 2'b00;
  end
  env.setup.pack_rows();
  env.setup.quantum = '{4, 3, 2, 1, 1, 1, 1, 1};
  env.setup.refresh_per_bank = 1;
  env.bring_up();
  set_backpressure(100, 0);
  foreach (empty_cycles[p]) empty_cycles[p] = 0;
  for (int n = 0; n < int'(cycles + warm); n++) begin
    if (n == int'(warm)) env.start_window();
    foreach (env.axi[p]) begin
      if (n >= int'(warm) && env.axi[p].queued() == 0) empty_cycles[p]++;
      while (env.axi[p].queued() < 6) begin
        env.axi[p].push(make(
                        p,
                        rng.chance(
                            write_percent
                        ),
                        p,
                        line_at(
                            p, 0, rng.below(4), rng.below(4), rng.below(env.setup.rows_of(p)), 0
                        ),
                        15,
                        0,
                        8'(rng.below(
                            4))
                        ));
      end
    end
    @(env.clock.tick);
  end
  total = 0;
  for (int t = 0; t < 4; t++) total += tenant_busy(t);
  target = '{0.4, 0.3, 0.2, 0.1};
  for (int t = 0; t < 4; t++) begin
    share[t] = (total == 0) ? 0.0 : real'(tenant_busy(t)) / real'(total);
    stk_tb_log::info($sformatf(
                     "fair_share: tenant %0d %.2f%% of %0d data-bus cycles, target %.0f%%, port idle %0d cycles",
                     t,
                     100.0 * share[t],
                     total,
                     100.0 * target[t],
                     empty_cycles[t]
                     ));
    if (share[t] < 0.95 * target[t] || share[t] > 1.05 * target[t])
      stk_tb_log::error($sformatf(
                        "fair_share: tenant %0d share %.2f%% is not within 5%% of %.0f%%",
                        t,
                        100.0 * share[t],
                        100.0 * target[t]
                        ));
    if (empty_cycles[t] != 0)
      stk_tb_log::error(
          $sformatf("fair_share: tenant %0d was not saturating for %0d cycles", t, empty_cycles[t]
          ));
  end
  if (tenant_busy(NUM_TENANTS) != 0)
    stk_tb_log::error("fair_share: data-bus cycles on rows of no tenant");
  env.report_bus("fair_share");
  env.drain("fair_share");
  env.quiesce();
endtask

// ---- Latency isolation of the latency-critical tenant ------------------------------
// Tenant 0 is latency-critical and confined to bank groups 0 and 1 of every
// channel. Tenants 1 to 3 are confined to bank groups 2 and 3 and write full
// lines to random rows, which thrashes rows and fills the four-activate
// window. Tenant 0's single-line reads are measured with the writers idle
// and then running, per-bank refresh in both.

task lc_phase(int unsigned reads, int unsigned gap_max);
  for (int i = 0; i < int'(reads); i++) begin
    env.axi[0].push(make(
                    0,
                    0,
                    0,
                    line_at(
                        0,
                        rng.below(
                            4
                        ),
                        rng.below(
                            2
                        ),
                        rng.below(
                            4
                        ),
                        rng.below(
                            env.setup.rows_of(0)
                        ),
                        rng.below(
                            16))
                    ));
    env.clock.wait_cycles(1 + rng.below(gap_max));
  end
  while (env.axi[0].outstanding() != 0) @(env.clock.tick);
endtask

task lc_isolation();
  int unsigned reads;
  int unsigned idle_p99;
  int unsigned busy_p99;
  real         rise;
  if (!$value$plusargs("lc_reads=%d", reads)) reads = 3000;
  tenant_per_port();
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
  set_backpressure(100, 0);

  // writers idle
  env.clock.wait_cycles(500);
  env.stats.clear();
  lc_phase(reads, 24);
  idle_p99 = env.stats.percentile(0, 99);
  env.stats.report();

  // writers thrashing rows
  flood_on = 1;
  for (int p = 1; p < 4; p++) flood(p, p, -1, 100, 12);
  env.clock.wait_cycles(2000);
  env.stats.clear();
  lc_phase(reads, 24);
  busy_p99 = env.stats.percentile(0, 99);
  env.stats.report();
  env.report_bus("lc_isolation");
  flood_stop("lc_isolation writers");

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

// ---- Row-lane breakdown ----------------------------------------------------------
// Reported only. The categories are those of stk_tb_phy_chan::row_lane.

function void report_row_lane(string what);
  foreach (env.phy.chan[c]) begin
    longint total;
    total = 0;
    foreach (env.phy.chan[c].lane_count[k]) total += env.phy.chan[c].lane_count[k];
    if (total == 0) continue;
    $display(
        "INFO    %s ch%0d row lane: ACT %.1f%%, PRE %.1f%%, REFPB or T_RREFD %.1f%%, T_RRD_S %.1f%%, T_RRD_L %.1f%%, T_FAW %.1f%%, ACT dropped %.1f%%, no ACT held %.1f%% of %0d cycles",
        what, c, 100.0 * env.phy.chan[c].lane_count[LANE_ACT] / total,
        100.0 * env.phy.chan[c].lane_count[LANE_PRE] / total,
        100.0 * env.phy.chan[c].lane_count[LANE_REFRESH] / total,
        100.0 * env.phy.chan[c].lane_count[LANE_RRD_S] / total,
        100.0 * env.phy.chan[c].lane_count[LANE_RRD_L] / total,
        100.0 * env.phy.chan[c].lane_count[LANE_FAW] / total,
        100.0 * env.phy.chan[c].lane_count[LANE_DROPPED] / total,
        100.0 * env.phy.chan[c].lane_count[LANE_NO_MISS] / total, total);
    $display(
        "INFO    %s ch%0d no ACT held: PRE or refresh held %.2f%%, miss in the bank of a held row command %.2f%%, miss in the bank of the spare refresh %.2f%%, urgent refresh %.2f%%, bank kept by the other direction %.2f%%, reservation or slot %.2f%%, PRE timing %.2f%%, ACT timing %.2f%%, bank kept by a hit %.2f%%, dependency %.2f%%, miss in the enqueue stage %.2f%%, request at admission %.2f%%, no request %.2f%%, mean pending %.1f, peak REFPB owed %0d",
        what, c, 100.0 * env.phy.chan[c].noact_count[NOACT_ROW_CMD] / total,
        100.0 * env.phy.chan[c].noact_count[NOACT_LANE_BANK] / total,
        100.0 * env.phy.chan[c].noact_count[NOACT_SPARE_BANK] / total,
        100.0 * env.phy.chan[c].noact_count[NOACT_REFRESH] / total,
        100.0 * env.phy.chan[c].noact_count[NOACT_DIRECTION] / total,
        100.0 * env.phy.chan[c].noact_count[NOACT_POLICY] / total,
        100.0 * env.phy.chan[c].noact_count[NOACT_PRE_TIMING] / total,
        100.0 * env.phy.chan[c].noact_count[NOACT_ACT_TIMING] / total,
        100.0 * env.phy.chan[c].noact_count[NOACT_KEPT] / total,
        100.0 * env.phy.chan[c].noact_count[NOACT_DEPENDENCY] / total,
        100.0 * env.phy.chan[c].noact_count[NOACT_STAGED] / total,
        100.0 * env.phy.chan[c].noact_count[NOACT_ADMISSION] / total,
        100.0 * env.phy.chan[c].noact_count[NOACT_NO_REQUEST] / total,
        (env.phy.chan[c].lane_count[LANE_NO_MISS] == 0) ? 0.0 :
        real'(env.phy.chan[c].noact_pending_sum) / env.phy.chan[c].lane_count[LANE_NO_MISS],
        env.phy.chan[c].owed_refpb_peak);
  end
endfunction

// ---- Random 64-byte traffic, two reads to one write --------------------------------

task random_util();
  int unsigned cycles;
  real         worst;
  real         mean;
  if (!$value$plusargs("window=%d", cycles)) cycles = 20000;
  env.setup.shared_windows(18);
  env.setup.refresh_per_bank = 1;
  env.bring_up();
  set_backpressure(100, 0);
  for (int n = 0; n < int'(cycles) + 2000; n++) begin
    if (n == 2000) env.start_window();
    // Each tenant uses its own two IDs, because a port holds an AR or AW
    // whose ID has outstanding transactions of another tenant
    foreach (env.axi[p]) begin
      while (env.axi[p].queued() < 8) begin
        int unsigned   tenant;
        stk_tb_axi_txn txn;
        tenant = rng.below(NUM_TENANTS);
        txn = make(
            p,
            rng.below(
                3
            ) == 0,
            tenant,
            env.setup.tenant[tenant].base_line + rng.below(
                env.setup.tenant[tenant].lines()
            ),
            0,
            0,
            8'(tenant * 2 + rng.below(2))
        );
        env.axi[p].push(txn);
      end
    end
    @(env.clock.tick);
  end
  env.report_bus("random_util");
  report_row_lane("random_util");
  worst = 1.0;
  mean  = 0.0;
  foreach (env.phy.chan[c]) begin
    if (env.bus_utilization(c) < worst) worst = env.bus_utilization(c);
    mean += env.bus_utilization(c) / 4.0;
  end
  stk_tb_log::info($sformatf(
                   "random_util: lowest channel %.1f%%, mean %.1f%% over %0d cycles, target 60%%",
                   100.0 * worst,
                   100.0 * mean,
                   cycles
                   ));
  if (worst < 0.60) stk_tb_log::error("random_util: 2:1 random utilization below the 60% target");
  env.drain("random_util");
  env.quiesce();
endtask

// ---- Two tenants on one port, one of them throttled ----------------------------------
// Tenants 0 and 1 share port 0 through AxUSER, each on its own IDs. Tenant 1
// holds 8/256 line of tokens per cycle and a depth of 4 lines, is not work-
// conserving and keeps four 16-line bursts in flight. Tenant 0 sends single
// lines. Its latency is measured over two windows of equal length, tenant 1
// idle and then throttled and busy, from acceptance to the first R beat for
// reads and to the B handshake for writes. The p99 may rise by at most 20 %.
// W beats follow AW order on the one W channel, so a write may also wait for
// the beats of every tenant 1 burst in flight, 16 cycles each, which the write
// bound adds.

task isolation_window(bit write, int unsigned cycles, int unsigned bursts, stk_tb_stats latency,
                      output longint throttled_lines);
  stk_tb_axi_txn measured[$];
  stk_tb_axi_txn throttled[$];
  int unsigned   serial;
  int unsigned   in_flight;

  serial = 0;
  if (bursts != 0) begin
    for (int n = 0; n < 2000 + int'(cycles); n++) begin
      if (n == 2000) env.start_window();
      in_flight = 0;
      foreach (throttled[i]) if (!throttled[i].done) in_flight++;
      if (in_flight < bursts) begin
        throttled.push_back(make(0, write, 1, line_at(1, serial % 4, rng.below(4), rng.below(4),
                                                      rng.below(env.setup.rows_of(1)), 0), 15, 0,
                                 8'(8'h20 + serial % 4)));
        env.axi[0].push(throttled[$]);
        serial++;
      end
      if (n >= 2000 && rng.below(12) == 0) begin
        measured.push_back(make(0, write, 0, line_at(0, rng.below(4), rng.below(4), rng.below(4),
                                                     rng.below(env.setup.rows_of(0)),
                                                     rng.below(16)), 0, 0, 8'h10));
        env.axi[0].push(measured[$]);
      end
      @(env.clock.tick);
    end
    throttled_lines = tenant_busy(1);
  end else begin
    env.start_window();
    for (int n = 0; n < int'(cycles); n++) begin
      if (rng.below(12) == 0) begin
        measured.push_back(make(0, write, 0, line_at(0, rng.below(4), rng.below(4), rng.below(4),
                                                     rng.below(env.setup.rows_of(0)),
                                                     rng.below(16)), 0, 0, 8'h10));
        env.axi[0].push(measured[$]);
      end
      @(env.clock.tick);
    end
    throttled_lines = tenant_busy(1);
  end

  foreach (measured[i]) wait_done(measured[i], 40000);
  foreach (measured[i]) begin
    if (!measured[i].done) continue;
    if (write) latency.add_latency(0, int'(measured[i].t_b - measured[i].t_addr));
    else latency.add_latency(0, int'(measured[i].t_first_r - measured[i].t_addr));
  end
  foreach (throttled[i]) wait_done(throttled[i], 40000);
endtask

task tenant_isolation(bit write);
  string       name;
  int unsigned cycles;
  int unsigned rate;
  int unsigned depth;
  int unsigned starve_cap;
  int unsigned bursts;
  int unsigned allowance;
  int unsigned idle_p99;
  int unsigned busy_p99;
  longint      throttled_lines;
  real         expected_lines;
  real         most_lines;
  real         rise;
  stk_tb_stats idle_latency;
  stk_tb_stats busy_latency;

  name = write ? "tenant_w_isolation" : "tenant_r_isolation";
  if (!$value$plusargs("window=%d", cycles)) cycles = 10000;
  rate       = 8;
  depth      = 4;
  starve_cap = 'h400;
  if (!$value$plusargs("throttled_bursts=%d", bursts)) bursts = 4;
  allowance = write ? 16 * bursts : 0;
  env.setup.pack_rows();
  env.bring_up();
  env.apb.write(REG_TOKEN_RATE + 4, rate);
  env.apb.write(REG_TOKEN_DEPTH + 4, depth);
  write_tenant_qos(1, 0, 0, 64);
  env.apb.write(REG_COMMIT, 32'h2);
  set_backpressure(100, 0);
  idle_latency = new();
  busy_latency = new();

  // tenant 1 idle
  env.clock.wait_cycles(500);
  isolation_window(write, cycles, 0, idle_latency, throttled_lines);
  idle_p99 = idle_latency.percentile(0, 99);
  if (throttled_lines != 0)
    stk_tb_log::error($sformatf("%s: %0d lines of tenant 1 while it was idle", name,
                                throttled_lines));

  // tenant 1 throttled and busy
  isolation_window(write, cycles, bursts, busy_latency, throttled_lines);
  busy_p99 = busy_latency.percentile(0, 99);
  env.report_bus(name);

  // The throttled tenant must have been busy at its rate and no faster, or
  // the window measured nothing. The upper bound adds the depth, the four
  // lines of overdraft and one starvation grant per channel and STARVE_CAP.
  expected_lines = real'(cycles) * rate / 256.0;
  most_lines = expected_lines + depth + 4 + 4 * (cycles / starve_cap + 1) + 16;
  stk_tb_log::info($sformatf(
                   "%s: tenant 1 moved %0d lines in %0d cycles, %.0f at its token rate",
                   name, throttled_lines, cycles, expected_lines));
  if (throttled_lines < 0.5 * expected_lines || throttled_lines > most_lines)
    stk_tb_log::error($sformatf(
                      "%s: tenant 1 moved %0d lines, outside %.0f to %.0f, so it was not busy at its token rate",
                      name, throttled_lines, 0.5 * expected_lines, most_lines));
  if (idle_latency.latency[0].size() < cycles / 24 || busy_latency.latency[0].size() < cycles / 24)
    stk_tb_log::error($sformatf("%s: too few completed samples (%0d idle, %0d busy)", name,
                                idle_latency.latency[0].size(), busy_latency.latency[0].size()));

  rise = (idle_p99 == 0) ? 1.0e9 : real'(busy_p99) / real'(idle_p99) - 1.0;
  stk_tb_log::info($sformatf(
                   "%s: tenant 0 p99 %s latency %0d cycles with tenant 1 idle, %0d with %0d bursts of it in flight, rise %.1f%%, limit 20%% plus %0d cycles",
                   name, write ? "write" : "read", idle_p99, busy_p99, bursts, 100.0 * rise,
                   allowance));
  stk_tb_log::info($sformatf(
                   "%s: tenant 0 %0d samples idle (max %0d), %0d busy (max %0d)", name,
                   idle_latency.latency[0].size(), idle_latency.percentile(0, 100),
                   busy_latency.latency[0].size(), busy_latency.percentile(0, 100)));
  if (real'(busy_p99) > 1.2 * real'(idle_p99) + allowance)
    stk_tb_log::error($sformatf("%s: p99 latency of tenant 0 rose past its bound of %.0f cycles",
                                name, 1.2 * real'(idle_p99) + allowance));
  env.quiesce();
endtask
