// ============================================================================
// stk_tb_tests_qos.svh
// QoS commit, caps, latency class, starvation and counters
// ============================================================================

// Included in the body of stk_tb_tests.

// ---- Helpers -------------------------------------------------------------------

// Keeps a port's queue of 16-line bursts of one tenant on one channel full
task saturate(int unsigned port, int unsigned tenant, int unsigned channel);
  fork
    begin
      while (flood_on) begin
        while (env.axi[port].queued() < 6) begin
          env.axi[port].push(make(
                             port,
                             rng.chance(
                                 33
                             ),
                             tenant,
                             line_at(
                                 tenant,
                                 channel,
                                 rng.below(
                                     4
                                 ),
                                 rng.below(
                                     4
                                 ),
                                 rng.below(
                                     env.setup.rows_of(tenant)
                                 ),
                                 0
                             ),
                             15,
                             0,
                             8'(rng.below(
                                 4))
                             ));
        end
        @(env.clock.tick);
      end
    end
  join_none
endtask

function void check_share(string what, int unsigned tenant, real target, longint total);
  real share;
  share = (total == 0) ? 0.0 : real'(tenant_busy(tenant)) / real'(total);
  stk_tb_log::info($sformatf(
                   "%s: tenant %0d %.2f%% of %0d data-bus cycles, target %.0f%%",
                   what,
                   tenant,
                   100.0 * share,
                   total,
                   100.0 * target
                   ));
  if (share < 0.95 * target || share > 1.05 * target)
    stk_tb_log::error($sformatf(
                      "%s: tenant %0d share %.2f%% is not within 5%% of %.0f%%",
                      what,
                      tenant,
                      100.0 * share,
                      100.0 * target
                      ));
endfunction

// ---- QoS commit under traffic --------------------------------------------------------
// Tenants 0 and 1 saturate channel 0 at quanta 1:1, then 3:1 is committed
// under traffic. QUANTUM reads the shadow before the commit, and the shares
// follow the committed quanta.

task qos_commit();
  int unsigned cycles;
  if (!$value$plusargs("window=%d", cycles)) cycles = 15000;
  tenant_per_port();
  for (int t = 0; t < 2; t++) begin
    env.setup.tenant[t].channel_mask  = 2'b11;
    env.setup.tenant[t].channel_value = 2'b00;
  end
  env.setup.pack_rows();
  env.setup.refresh_per_bank = 1;
  env.bring_up();
  set_backpressure(100, 0);
  flood_on = 1;
  saturate(0, 0, 0);
  saturate(1, 1, 0);
  env.clock.wait_cycles(2000);
  env.start_window();
  env.clock.wait_cycles(cycles);
  check_share("qos_commit 1:1", 0, 0.5, tenant_busy(0) + tenant_busy(1));
  check_share("qos_commit 1:1", 1, 0.5, tenant_busy(0) + tenant_busy(1));

  env.apb.write(REG_QUANTUM, 3);
  env.apb.expect_read(REG_QUANTUM, 3, 32'hFF, "QUANTUM[0] shadow before the commit");
  env.apb.write(REG_QUANTUM, 0, 1);
  env.apb.expect_read(REG_QUANTUM, 3, 32'hFF, "QUANTUM[0] after an illegal write");
  env.apb.write(REG_COMMIT, 32'h2);
  env.clock.wait_cycles(2000);
  env.start_window();
  env.clock.wait_cycles(cycles);
  check_share("qos_commit 3:1", 0, 0.75, tenant_busy(0) + tenant_busy(1));
  check_share("qos_commit 3:1", 1, 0.25, tenant_busy(0) + tenant_busy(1));
  flood_stop("qos_commit");
  env.quiesce();
endtask

// ---- QoS registers: reset values, shadow and legality ----------------------------------

task qos_regs();
  env.bring_up();
  for (int t = 0; t < NUM_TENANTS; t++) begin
    env.apb.expect_read(REG_TOKEN_RATE + 4 * t, 1024, 32'hFFF, "TOKEN_RATE reset");
    env.apb.expect_read(REG_TOKEN_DEPTH + 4 * t, 256, 32'hFFF, "TOKEN_DEPTH reset");
    env.apb.expect_read(REG_TENANT_QOS + 4 * t, 32'h4001, 32'h7F03, "TENANT_QOS reset");
    env.apb.expect_read(REG_PORT_CAP + 4 * t, 32'h0040_0080, 32'h007F_00FF, "PORT_CAP reset");
  end
  env.apb.expect_read(REG_STARVE_CAP, 1024, 32'hFFFF, "STARVE_CAP reset");
  env.apb.expect_read(REG_LC_RESERVE, 0, 32'h7F, "LC_RESERVE reset");
  env.apb.expect_read(REG_AGE_CAP_LC, 64, 32'hFFF, "AGE_CAP_LC reset");
  env.apb.expect_read(REG_AGE_CAP_RD, 512, 32'hFFF, "AGE_CAP_RD reset");
  env.apb.expect_read(REG_AGE_CAP_WR, 1024, 32'hFFF, "AGE_CAP_WR reset");
  env.apb.expect_read(REG_WR_BATCH, 32'h0008_0820, 32'h007F_7F7F, "WR_BATCH reset");
  env.apb.expect_read(REG_LC_POLICY, 32'h0004_0020, 32'h000F_0FFF, "LC_POLICY reset");

  // illegal values are refused and leave the shadow
  env.apb.write(REG_TOKEN_DEPTH, 0, 1);
  env.apb.write(REG_TENANT_QOS, 32'h0001, 1);
  env.apb.write(REG_TENANT_QOS, 32'h4101, 1);
  env.apb.write(REG_LC_RESERVE, 33, 1);
  env.apb.write(REG_AGE_CAP_LC, 0, 1);
  env.apb.write(REG_AGE_CAP_RD, 0, 1);
  env.apb.write(REG_AGE_CAP_WR, 0, 1);
  env.apb.write(REG_WR_BATCH, 32'h0008_2020, 1);
  env.apb.write(REG_WR_BATCH, 32'h0008_0841, 1);
  env.apb.write(REG_WR_BATCH, 32'h0000_0820, 1);
  env.apb.write(REG_LC_POLICY, 32'h0004_0000, 1);
  env.apb.write(REG_PORT_CAP, 32'h0040_0000, 1);
  env.apb.write(REG_PORT_CAP, 32'h0040_0081, 1);
  env.apb.write(REG_PORT_CAP, 32'h0000_0080, 1);
  env.apb.write(REG_PORT_CAP, 32'h0041_0080, 1);
  env.apb.expect_read(REG_TOKEN_DEPTH, 256, 32'hFFF, "TOKEN_DEPTH after refused writes");
  env.apb.expect_read(REG_TENANT_QOS, 32'h4001, 32'h7F03, "TENANT_QOS after refused writes");
  env.apb.expect_read(REG_WR_BATCH, 32'h0008_0820, 32'h007F_7F7F, "WR_BATCH after refused writes");
  env.apb.expect_read(REG_PORT_CAP, 32'h0040_0080, 32'h007F_00FF, "PORT_CAP after refused writes");

  // legal edge values are taken into the shadow and committed under traffic
  env.apb.write(REG_TOKEN_RATE, 4095);
  env.apb.write(REG_TOKEN_DEPTH, 4095);
  env.apb.write(REG_TENANT_QOS, 32'h0103);
  env.apb.write(REG_LC_RESERVE, 32);
  env.apb.write(REG_WR_BATCH, 32'h0001_3F40);
  env.apb.write(REG_PORT_CAP, 32'h0001_0001);
  env.apb.expect_read(REG_TENANT_QOS, 32'h0103, 32'h7F03, "TENANT_QOS shadow");
  foreach (env.traffic[p]) env.traffic[p].region_lines = 1024;
  foreach (env.axi[p]) env.start_traffic(p, txns / 2);
  env.clock.wait_cycles(500);
  env.apb.write(REG_COMMIT, 32'h2);
  env.drain("qos_regs traffic");
  env.quiesce();
endtask

// ---- A tenant over its entry cap -------------------------------------------------------
// Tenant 0 has ENTRY_CAP 4 and floods one bank of channel 0 with row misses,
// next to tenant 1 on the same channel. The entries tenant 0 holds are its
// admitted read lines (RD_LINES snapshot) less its RD commands seen by the
// PHY model at the snapshot, which must stay within the cap.

task qos_entry_cap();
  int unsigned cap;
  longint      most;
  cap = 4;
  tenant_per_port();
  for (int t = 0; t < 2; t++) begin
    env.setup.tenant[t].channel_mask  = 2'b11;
    env.setup.tenant[t].channel_value = 2'b00;
  end
  env.setup.pack_rows();
  env.bring_up();
  write_tenant_qos(0, 1, 0, cap);
  env.apb.write(REG_COMMIT, 32'h2);
  set_backpressure(100, 0);
  flood_on = 1;
  fork
    begin
      while (flood_on) begin
        if (env.axi[0].queued() < 8)
          env.axi[0].push(make(
                          0,
                          0,
                          0,
                          line_at(
                              0, 0, 2, 1, rng.below(env.setup.rows_of(0)), rng.below(16)
                          ),
                          0,
                          0,
                          8'(rng.below(
                              8))
                          ));
        @(env.clock.tick);
      end
    end
  join_none
  saturate(1, 1, 0);
  env.clock.wait_cycles(1000);
  most = 0;
  for (int i = 0; i < 40; i++) begin
    stk_tb_apb_op        op;
    longint              issued;
    bit           [31:0] low;
    bit           [31:0] high;
    longint              held;
    op = new();
    op.write = 1;
    op.addr = REG_CNT_CTRL;
    op.wdata = 32'h1;
    env.apb.access(op);
    issued = env.phy.chan[0].cmd_rd_tenant[0];
    env.apb.read(REG_RD_LINES, low);
    env.apb.read(REG_RD_LINES + 4, high);
    held = longint'({high[15:0], low}) - issued;
    if (held > most) most = held;
    if (held > longint'(cap) + 2)
      stk_tb_log::error($sformatf(
                        "qos_entry_cap: tenant 0 holds %0d entries, ENTRY_CAP is %0d", held, cap));
    env.clock.wait_cycles(50 + rng.below(50));
  end
  stk_tb_log::info($sformatf(
                   "qos_entry_cap: at most %0d entries of tenant 0 seen, cap %0d", most, cap));
  if (most < longint'(cap) - 1) stk_tb_log::error("qos_entry_cap: tenant 0 never reached its cap");
  flood_stop("qos_entry_cap");
  env.quiesce();
endtask

// ---- Throttled tenant and latency tenant on one port and channel ----------------------
// Tenant 1 has almost no tokens and 32 reads queued on port 0. Tenant 0 is
// latency-critical on the same port and channel. Each of its reads must return
// within its idle worst latency plus the admission wait bound of a latency-
// class head (R + P - 2 = 35 cycles) and one per-bank refresh.

task lc_throttled();
  int unsigned   idle_max;
  int unsigned   worst;
  stk_tb_axi_txn throttled[$];
  int unsigned   bound;
  env.setup.tenant[0].channel_mask = 2'b11;
  env.setup.tenant[1].channel_mask = 2'b11;
  env.setup.pack_rows();
  env.setup.refresh_per_bank = 1;
  env.bring_up();
  env.apb.write(REG_TOKEN_RATE + 4, 1);
  env.apb.write(REG_TOKEN_DEPTH + 4, 1);
  write_tenant_qos(1, 0, 0, 64);
  write_tenant_qos(0, 1, 1, 64);
  env.apb.write(REG_COMMIT, 32'h2);
  set_backpressure(100, 0);

  idle_max = 0;
  for (int i = 0; i < 50; i++) begin
    stk_tb_axi_txn txn;
    txn = make(
        0,
        0,
        0,
        line_at(
            0, 0, rng.below(4), rng.below(4), rng.below(16), rng.below(16)
        ),
        0,
        0,
        8'h10
    );
    run_txn(txn);
    if (txn.t_first_r - txn.t_addr > idle_max) idle_max = txn.t_first_r - txn.t_addr;
  end

  for (int i = 0; i < 32; i++) begin
    throttled.push_back(make(
                        0,
                        0,
                        1,
                        line_at(
                            1, 0, rng.below(4), rng.below(4), rng.below(16), rng.below(16)
                        ),
                        0,
                        0,
                        8'h20
                        ));
    env.axi[0].push(throttled[$]);
  end
  env.clock.wait_cycles(200);
  worst = 0;
  for (int i = 0; i < 40; i++) begin
    stk_tb_axi_txn txn;
    txn = make(
        0,
        0,
        0,
        line_at(
            0, 0, rng.below(4), rng.below(4), rng.below(16), rng.below(16)
        ),
        0,
        0,
        8'h10
    );
    run_txn(txn);
    if (txn.t_first_r - txn.t_addr > worst) worst = txn.t_first_r - txn.t_addr;
  end
  bound = idle_max + 35 + (env.setup.timing[T_RFC_PB] + SLOTS - 1) / SLOTS;
  stk_tb_log::info($sformatf(
                   "lc_throttled: latency tenant worst %0d cycles, idle worst %0d, bound %0d",
                   worst,
                   idle_max,
                   bound
                   ));
  if (worst > bound)
    stk_tb_log::error("lc_throttled: latency tenant waited behind the throttled tenant");
  foreach (throttled[i]) wait_done(throttled[i], 20000);
  env.quiesce();
endtask

// ---- Latency tenant opening rows of bank 0 while another tenant's read waits ----------
// The scheduler bounds the wait of every entry by W = C_max + 3 + Q S, with
// S = (P + 1)(G + 1) + R + D + F + 3 for a plain read (Channel Scheduler
// datasheet, section 8.4), plus ceil(T_RFC_PB / 4) + S for every refresh of
// the bank in that time. The testbench adds 64 cycles for the port, the
// admission and the read return.

task lc_row_bound();
  int unsigned bound;
  int unsigned worst;
  tenant_per_port();
  for (int t = 0; t < 2; t++) begin
    env.setup.tenant[t].channel_mask = 2'b11;
    env.setup.tenant[t].channel_value = 2'b00;
    env.setup.tenant[t].bank_mask = 4'hF;
    env.setup.tenant[t].bank_value = 4'h0;
  end
  env.setup.pack_rows();
  env.setup.refresh_per_bank = 1;
  env.bring_up();
  write_tenant_qos(0, 1, 1, 64);
  env.apb.write(REG_COMMIT, 32'h2);
  set_backpressure(100, 0);
  begin
    int unsigned g;
    int unsigned service;
    int unsigned wait_bound;
    int unsigned refreshes;
    g = env.setup.timing[T_RAS];
    if (env.setup.timing[T_RD2PRE] > g) g = env.setup.timing[T_RD2PRE];
    if (env.setup.timing[T_WR2PRE] > g) g = env.setup.timing[T_WR2PRE];
    service = 5 * ((g + SLOTS - 1) / SLOTS + 1) + (env.setup.timing[T_RP] + SLOTS - 1) / SLOTS +
        (env.setup.timing[T_RCD_RD] + SLOTS - 1) / SLOTS + (env.setup.timing[T_FAW] + 2) / SLOTS + 3;
    wait_bound = 1024 + 3 + 64 * service;
    refreshes = wait_bound * SLOTS / env.setup.timing[T_REFI] + 1;
    bound = wait_bound + refreshes * ((env.setup.timing[T_RFC_PB] + SLOTS - 1) / SLOTS + service) + 64;
  end
  flood_on = 1;
  fork
    begin
      int unsigned row;
      row = 0;
      while (flood_on) begin
        env.axi[0].push(make(0, 0, 0, line_at(0, 0, 0, 0, row, 0), 0, 0, 8'(row % 8)));
        row = (row + 1) % env.setup.rows_of(0);
        env.clock.wait_cycles(16);
      end
    end
  join_none
  env.clock.wait_cycles(500);
  worst = 0;
  for (int i = 0; i < 20; i++) begin
    stk_tb_axi_txn txn;
    txn = make(1, 0, 1, line_at(1, 0, 0, 0, rng.below(env.setup.rows_of(1)), rng.below(16)));
    run_txn(txn);
    if (txn.t_first_r - txn.t_addr > worst) worst = txn.t_first_r - txn.t_addr;
  end
  flood_stop("lc_row_bound");
  stk_tb_log::info($sformatf("lc_row_bound: waiting read worst %0d cycles, bound %0d", worst, bound
                   ));
  if (worst > bound)
    stk_tb_log::error("lc_row_bound: read of the other tenant waited past its bound");
  env.quiesce();
endtask

// ---- R13: every port returning every cycle, counters cleared under traffic ------------

task r13_counters();
  env.bring_up();
  fill(0, 0, 1024);
  env.quiesce();
  set_backpressure(100, 0);
  foreach (env.traffic[p]) begin
    env.traffic[p].read_percent = 85;
    env.traffic[p].region_lines = 1024;
    env.traffic[p].max_len = 7;
  end
  foreach (env.axi[p]) env.start_traffic(p, txns);
  env.clock.wait_cycles(3000);
  env.read_counters(1, env.prev_rd_lines, env.prev_wr_lines, env.prev_hist);
  env.drain("r13");
  env.quiesce();
endtask

// ---- Starvation cap and a tenant without tokens ---------------------------------------
// A COMMIT.QOS that gives tenant 1 TOKEN_RATE 0 with WORK_CONSERVING clear
// must be refused, since that tenant would never be admitted again. Writes of
// 0 to STARVE_CAP must be refused too and leave 64 in force across a
// COMMIT.QOS.
// Tenant 1 on port 0 then runs at TOKEN_RATE 0 and TOKEN_DEPTH 1 with
// WORK_CONSERVING set, so after its first line it holds no tokens and is
// admitted only as a starving head or when no tenant with tokens is ready.
// Its write-line cap of 4 equals its burst length, so each of its 4-line
// writes waits at the head of the AW order until the one before it is
// admitted, and the single-line write of tenant 2 queued behind it waits too.
//
// A line of tenant 1 is granted within S + R - 1 shown cycles and its grant,
// and a write head is shown at least once in 32 cycles, so it waits at most
// L = 32 (S + R) = 3,104 cycles. A write of tenant 2 waits for the four lines
// of the tenant 1 write before the one ahead of it and then for its own line
// (5 L), a write of tenant 1 for eight lines (8 L). 256 cycles are added as
// margin for the map pipeline, the W beats and the B queue.

task starve_cap_progress();
  int unsigned   cap;
  int unsigned   requesters;
  int unsigned   shown_every;
  int unsigned   margin;
  int unsigned   rounds;
  int unsigned   per_line;
  int unsigned   throttled_bound;
  int unsigned   behind_bound;
  int unsigned   rows;
  longint        worst_throttled;
  longint        worst_behind;
  longint        worst_read;
  bit            stuck;
  bit     [31:0] value;
  longint        pushed       [$];
  stk_tb_axi_txn throttled    [$];
  stk_tb_axi_txn behind       [$];
  stk_tb_axi_txn reads        [$];
  stk_tb_axi_txn checks       [$];

  cap             = 64;
  requesters      = 8 * 4 + 1;
  shown_every     = 4 * NUM_TENANTS;
  margin          = 256;
  per_line        = shown_every * (cap + requesters);
  behind_bound    = 5 * per_line + margin;
  throttled_bound = 8 * per_line + margin;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 12;
  env.bring_up();
  set_backpressure(100, 0);
  rows = env.setup.rows_of(1);
  if (env.setup.rows_of(2) < rows) rows = env.setup.rows_of(2);

  // tenant 1 never admissible refused, then work-conserving, STARVE_CAP 64
  env.apb.expect_read(REG_STARVE_CAP, 'h400, '1, "starve_cap_progress: STARVE_CAP reset");
  env.apb.write(REG_STARVE_CAP, cap);
  env.apb.write(REG_TOKEN_RATE + 4, 0);
  env.apb.write(REG_TOKEN_DEPTH + 4, 1);
  write_tenant_qos(1, 0, 0, 64);
  env.apb.write(REG_PORT_CAP + 4, 32'h0004_0080);
  env.apb.write(REG_COMMIT, 32'h2, 1);
  write_tenant_qos(1, 1, 0, 64);
  env.apb.write(REG_COMMIT, 32'h2);

  // writes of 0, then COMMIT.QOS
  env.apb.write(REG_STARVE_CAP, 0, 1);
  env.apb.expect_read(REG_STARVE_CAP, cap, '1, "starve_cap_progress: STARVE_CAP after a write of 0");
  env.apb.write(REG_STARVE_CAP, 32'hFFFF_0000, 1);
  env.apb.read(REG_STARVE_CAP, value);
  if (value != cap) begin
    stk_tb_log::error($sformatf(
                      "starve_cap_progress: STARVE_CAP reads 0x%08h after a write of reserved bits only, expected %0d",
                      value,
                      cap
                      ));
    // The traffic below checks the arbiter, so it runs with the cap put back.
    env.apb.write(REG_STARVE_CAP, cap);
    env.apb.expect_read(REG_STARVE_CAP, cap, '1, "starve_cap_progress: STARVE_CAP put back");
  end
  env.apb.write(REG_COMMIT, 32'h2);

  // interleaved writes, tenant 1 ahead of tenant 2 in AW order
  stuck = 0;
  for (int k = 0; k < int'(rounds) && !stuck; k++) begin
    throttled.push_back(make(0, 1, 1, line_at(1, k % 4, rng.below(4), rng.below(4), k % rows,
                                              4 * rng.below(4)), 3, 0, 8'h10));
    behind.push_back(make(0, 1, 2, line_at(2, rng.below(4), rng.below(4), rng.below(4), k % rows,
                                           rng.below(16)), 0, 0, 8'h20));
    env.axi[0].push(throttled[$]);
    env.axi[0].push(behind[$]);
    pushed.push_back(env.clock.cycle);
    if (k > 0) begin
      reads.push_back(make(0, 0, 2, behind[k-1].lines[0].line, 0, 0, 8'h30));
      env.axi[0].push(reads[$]);
    end
    reads.push_back(single_read(0, 2, rng.below(4), 8'h30));
    env.axi[0].push(reads[$]);
    while (!behind[k].done && env.clock.cycle - pushed[k] <= behind_bound) @(env.clock.tick);
    if (!behind[k].done) stuck = 1;
  end
  if (!stuck) begin
    foreach (throttled[k])
      while (!throttled[k].done && env.clock.cycle - pushed[k] <= throttled_bound)
        @(env.clock.tick);
  end
  foreach (reads[i]) wait_done(reads[i]);

  // waits against the bounds
  worst_throttled = 0;
  worst_behind    = 0;
  worst_read      = 0;
  foreach (behind[k]) begin
    if (!behind[k].done) begin
      stk_tb_log::error($sformatf(
                        "starve_cap_progress: write %0d of tenant 2 not complete %0d cycles after its AW, bound %0d",
                        k,
                        env.clock.cycle - pushed[k],
                        behind_bound
                        ));
      continue;
    end
    if (behind[k].t_b - pushed[k] > worst_behind) worst_behind = behind[k].t_b - pushed[k];
    if (behind[k].t_b - pushed[k] > behind_bound)
      stk_tb_log::error($sformatf(
                        "starve_cap_progress: write %0d of tenant 2 took %0d cycles, bound %0d",
                        k,
                        behind[k].t_b - pushed[k],
                        behind_bound
                        ));
    if (behind[k].bresp != RESP_OKAY)
      stk_tb_log::error($sformatf("starve_cap_progress: write %0d of tenant 2 BRESP %s", k,
                                  behind[k].bresp.name()));
  end
  foreach (throttled[k]) begin
    if (!throttled[k].done) begin
      stk_tb_log::error($sformatf(
                        "starve_cap_progress: write %0d of tenant 1 not complete %0d cycles after its AW, bound %0d",
                        k,
                        env.clock.cycle - pushed[k],
                        throttled_bound
                        ));
      continue;
    end
    if (throttled[k].t_b - pushed[k] > worst_throttled)
      worst_throttled = throttled[k].t_b - pushed[k];
    if (throttled[k].t_b - pushed[k] > throttled_bound)
      stk_tb_log::error($sformatf(
                        "starve_cap_progress: write %0d of tenant 1 took %0d cycles, bound %0d",
                        k,
                        throttled[k].t_b - pushed[k],
                        throttled_bound
                        ));
    if (throttled[k].bresp != RESP_OKAY)
      stk_tb_log::error($sformatf("starve_cap_progress: write %0d of tenant 1 BRESP %s", k,
                                  throttled[k].bresp.name()));
  end
  foreach (reads[i]) begin
    expect_rresp(reads[i], RESP_OKAY, "starve_cap_progress read of tenant 2");
    if (reads[i].done && reads[i].t_first_r - reads[i].t_addr > worst_read)
      worst_read = reads[i].t_first_r - reads[i].t_addr;
  end
  stk_tb_log::info($sformatf(
                   "starve_cap_progress: %0d rounds, tenant 2 write worst %0d cycles (bound %0d), tenant 1 write worst %0d (bound %0d), tenant 2 read worst %0d to the first beat",
                   throttled.size(),
                   worst_behind,
                   behind_bound,
                   worst_throttled,
                   throttled_bound,
                   worst_read
                   ));

  // tenant 1 at its reset settings, every line read back
  env.apb.write(REG_TOKEN_RATE + 4, 'h400);
  env.apb.write(REG_TOKEN_DEPTH + 4, 'h100);
  write_tenant_qos(1, 1, 0, 64);
  env.apb.write(REG_PORT_CAP + 4, 32'h0040_0080);
  env.apb.write(REG_COMMIT, 32'h2);
  foreach (throttled[k]) wait_done(throttled[k]);
  foreach (behind[k]) wait_done(behind[k]);
  foreach (throttled[k]) checks.push_back(make(0, 0, 1, throttled[k].lines[0].line, 3, 0, 8'h11));
  foreach (behind[k]) checks.push_back(make(0, 0, 2, behind[k].lines[0].line, 0, 0, 8'h21));
  foreach (checks[i]) env.axi[0].push(checks[i]);
  foreach (checks[i]) begin
    wait_done(checks[i]);
    expect_rresp(checks[i], RESP_OKAY, "starve_cap_progress read-back");
  end
  env.quiesce();
endtask
