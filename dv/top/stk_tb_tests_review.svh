// ============================================================================
// stk_tb_tests_review.svh
// Read trackers, SR_REQ hold, pull-in and double commits
// ============================================================================

// Included in the body of stk_tb_tests.

// ---- Helpers -------------------------------------------------------------------

function int unsigned cycles_of(int unsigned clocks);
  return (clocks + SLOTS - 1) / SLOTS;
endfunction

// A single-line read of a tenant at a random cell of one channel
function stk_tb_axi_txn single_read(int unsigned port, int unsigned tenant, int unsigned channel,
                                    bit [7:0] id);
  return make(
      port,
      0,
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
          rng.below(
              16)
      ),
      0,
      0,
      id
  );
endfunction

function void report_waits(string what, longint waits[$]);
  longint sum;
  longint most;
  sum  = 0;
  most = 0;
  foreach (waits[i]) begin
    sum += waits[i];
    if (waits[i] > most) most = waits[i];
  end
  stk_tb_log::info($sformatf(
                   "%s: %0d samples, mean %.1f, max %0d cycles",
                   what,
                   waits.size(),
                   waits.size() ? real'(sum) / waits.size() : 0.0,
                   most
                   ));
endfunction

// ---- A throttled tenant holding every read tracker of its port -----------------
// Tenant 1 on port 0 at TOKEN_RATE 8 and TOKEN_DEPTH 4, not work-conserving,
// capped at 64 response slots, keeps single-line reads of channel 0 in
// flight until the port holds 128 reads, one per read tracker (interface
// specification, section 1). Tenant 0 on the same port then presents one
// single-line read of channels 1 to 3, and the wait from AR valid to the AR
// handshake is measured. A tracker frees only when a read of tenant 1
// completes, so the wait must end within two token periods plus the
// service of one line (tenant 0's worst latency alone) and one all-bank
// refresh. Tenant 0's p99 latency from the AR handshake may rise by at most
// 20 % over its value alone (section 4.4). Every read must return its data
// in AR order per ID.

task tracker_hold();
  int unsigned   rate;
  int unsigned   samples;
  int unsigned   period;
  int unsigned   idle_max;
  int unsigned   idle_p99;
  int unsigned   busy_p99;
  int unsigned   bound;
  longint        idle_waits   [$];
  longint        busy_waits   [$];
  longint        held_peak;
  stk_tb_stats   idle_latency;
  stk_tb_stats   busy_latency;
  stk_tb_axi_txn measured     [$];
  stk_tb_axi_txn held         [$];
  stk_tb_axi_txn every        [$];

  rate   = 8;
  period = (256 + rate - 1) / rate;
  if (!$value$plusargs("samples=%d", samples)) samples = 150;
  env.setup.pack_rows();
  env.bring_up();
  env.apb.write(REG_TOKEN_RATE + 4, rate);
  env.apb.write(REG_TOKEN_DEPTH + 4, 4);
  write_tenant_qos(1, 0, 0, 64);
  env.apb.write(REG_PORT_CAP + 4, 32'h0040_0040);
  env.apb.write(REG_COMMIT, 32'h2);
  set_backpressure(100, 0);
  idle_latency = new();
  busy_latency = new();

  // tenant 0 alone
  for (int i = 0; i < int'(samples); i++) begin
    stk_tb_axi_txn txn;
    longint        pushed;
    txn = single_read(0, 0, 1 + rng.below(3), 8'h10);
    pushed = env.clock.cycle;
    run_txn(txn);
    every.push_back(txn);
    idle_waits.push_back(txn.t_addr - pushed - 1);
    idle_latency.add_latency(0, int'(txn.t_first_r - txn.t_addr));
  end
  idle_max = idle_latency.percentile(0, 100);
  idle_p99 = idle_latency.percentile(0, 99);
  bound = 2 * period + idle_max + cycles_of(env.setup.timing[T_RFC_AB]) + 64;

  // tenant 1 takes every tracker, then tenant 0 presents one read
  held_peak = 0;
  for (int i = 0; i < int'(samples); i++) begin
    stk_tb_axi_txn txn;
    longint        pushed;
    int unsigned   spent;
    spent = 0;
    while (env.axi[0].r_queue.size() < READ_TRACKERS || env.axi[0].ar_queue.size() != 0) begin
      if (env.axi[0].ar_queue.size() == 0) begin
        held.push_back(single_read(0, 1, 0, 8'h20));
        env.axi[0].push(held[$]);
      end
      @(env.clock.tick);
      if (++spent > 20000) break;
    end
    if (spent > 20000) begin
      stk_tb_log::error($sformatf(
                        "tracker_hold: port 0 never held %0d reads (%0d outstanding, AR %s)",
                        READ_TRACKERS,
                        env.axi[0].r_queue.size(),
                        env.axi[0].ar_queue.size() ? "waiting" : "idle"
                        ));
      break;
    end
    if (env.axi[0].r_queue.size() > held_peak) held_peak = env.axi[0].r_queue.size();
    txn = single_read(0, 0, 1 + rng.below(3), 8'h10);
    pushed = env.clock.cycle;
    env.axi[0].push(txn);
    measured.push_back(txn);
    while (txn.t_addr < 0 && env.clock.cycle - pushed <= 4 * longint'(bound)) @(env.clock.tick);
    if (txn.t_addr < 0) begin
      stk_tb_log::error($sformatf(
                        "tracker_hold: AR of tenant 0 not taken %0d cycles after it was presented",
                        env.clock.cycle - pushed
                        ));
      break;
    end
    busy_waits.push_back(txn.t_addr - pushed - 1);
  end

  // tenant 1 released, so its reads drain
  env.apb.write(REG_TOKEN_RATE + 4, 1024);
  env.apb.write(REG_TOKEN_DEPTH + 4, 256);
  env.apb.write(REG_COMMIT, 32'h2);
  foreach (measured[i]) wait_done(measured[i], 40000);
  foreach (held[i]) wait_done(held[i], 40000);
  foreach (measured[i]) begin
    if (measured[i].done)
      busy_latency.add_latency(0, int'(measured[i].t_first_r - measured[i].t_addr));
    expect_rresp(measured[i], RESP_OKAY, "tracker_hold read of tenant 0");
    every.push_back(measured[i]);
  end
  foreach (held[i]) every.push_back(held[i]);
  check_id_order(every, "tracker_hold");
  busy_p99 = busy_latency.percentile(0, 99);

  report_waits("tracker_hold: tenant 0 AR wait alone", idle_waits);
  report_waits("tracker_hold: tenant 0 AR wait beside tenant 1", busy_waits);
  stk_tb_log::info($sformatf(
                   "tracker_hold: %0d reads of tenant 1, at most %0d reads of port 0 outstanding, AR wait bound %0d cycles (token period %0d, idle worst %0d)",
                   held.size(),
                   held_peak,
                   bound,
                   period,
                   idle_max
                   ));
  stk_tb_log::info($sformatf(
                   "tracker_hold: tenant 0 p99 latency from the AR handshake %0d cycles alone, %0d beside tenant 1, limit %.0f",
                   idle_p99,
                   busy_p99,
                   1.2 * real'(idle_p99)
                   ));
  foreach (busy_waits[i]) begin
    if (busy_waits[i] > bound) begin
      stk_tb_log::error($sformatf(
                        "tracker_hold: AR of tenant 0 waited %0d cycles, past the token-rate bound of %0d",
                        busy_waits[i],
                        bound
                        ));
      break;
    end
  end
  if (busy_waits.size() < samples)
    stk_tb_log::error($sformatf(
                      "tracker_hold: %0d of %0d reads measured", busy_waits.size(), samples));
  if (real'(busy_p99) > 1.2 * real'(idle_p99))
    stk_tb_log::error($sformatf(
                      "tracker_hold: p99 latency of tenant 0 rose from %0d to %0d cycles, past 20 %%",
                      idle_p99,
                      busy_p99
                      ));
  env.quiesce();
endtask

// ---- A read held on R by a channel in self-refresh by SR_REQ -------------------
// Tenant 3 on port 1 fills channel 1 with reads of one bank, each to its own
// row. Tenant 1 on port 0 reads two lines, the first of channel 0 and the
// second of that bank of channel 1, so the second waits behind the flood.
// Once its first beat is sent, tenant 2 on port 0 reads four lines of
// channels 2 and 3. When the stack has read all four, SR_REQ is set, which
// holds every channel in self-refresh (POWER_CTRL is common to the
// channels), so tenant 1's second line stays queued and R of port 0 waits
// with it. SR_REQ is held for two T_REFI and cleared. Every read must then
// complete within the exit and the service of a full channel queue, with
// OKAY and its data, in AR order per ID. The waits of tenant 2 on R are
// reported.

task self_refresh_hold();
  longint unsigned first_line;
  stk_tb_phys_t    first_cell;
  stk_tb_phys_t    second_cell;
  stk_tb_axi_txn   held;
  stk_tb_axi_txn   waiting      [$];
  stk_tb_axi_txn   flood_txns   [$];
  stk_tb_axi_txn   every        [$];
  longint          read_before;
  longint          set_cycle;
  longint          clear_cycle;
  longint          last_rd;
  longint          held_done;
  int unsigned     bound;
  int unsigned     done_in_hold;
  bit              built;

  // tenant 3 alone in bank group 1, bank 2 of channel 1, a row for each read
  env.setup.tenant[3].channel_mask  = 2'b11;
  env.setup.tenant[3].channel_value = 2'd1;
  env.setup.tenant[3].bank_mask     = 4'hF;
  env.setup.tenant[3].bank_value    = 4'h6;
  env.setup.pack_rows();
  env.bring_up();
  first_line  = line_at(1, 0, 1, 2, 3, 15);
  first_cell  = env.map.decode_line(1, first_line);
  second_cell = env.map.decode_line(1, first_line + 1);
  if (first_cell.channel != 0 || second_cell.channel != 1 || second_cell.bank_group != 1 || second_cell.bank != 2)
    stk_tb_log::error($sformatf(
                      "self_refresh_hold: lines on ch%0d and ch%0d bg%0d ba%0d, expected ch0 and ch1 bg1 ba2",
                      first_cell.channel,
                      second_cell.channel,
                      second_cell.bank_group,
                      second_cell.bank
                      ));
  set_backpressure(100, 0);

  // known data in every line read
  run_txn(make(0, 1, 1, first_line, 1));
  for (int i = 0; i < 4; i++) begin
    waiting.push_back(single_read(0, 2, 2 + i % 2, 8'h30));
    run_txn(make(0, 1, 2, waiting[i].lines[0].line));
  end
  env.quiesce();

  for (int i = 0; i < 60; i++) begin
    flood_txns.push_back(make(1, 0, 3, line_at(3, 1, 1, 2, i, 0), 0, 0, 8'(i % 4)));
    env.axi[1].push(flood_txns[$]);
  end
  while (env.axi[1].ar_queue.size() != 0) @(env.clock.tick);
  env.clock.wait_cycles(100);

  held = make(0, 0, 1, first_line, 1, 0, 8'h20);
  env.axi[0].push(held);
  for (int i = 0; i < 2000 && held.beats_seen == 0; i++) @(env.clock.tick);
  if (held.beats_seen == 0) stk_tb_log::error("self_refresh_hold: tenant 1 never started on R");

  read_before = env.phy.chan[2].cmd_rd_tenant[2] + env.phy.chan[3].cmd_rd_tenant[2];
  foreach (waiting[i]) env.axi[0].push(waiting[i]);
  for (int i = 0; i < 2000; i++) begin
    if (env.phy.chan[2].cmd_rd_tenant[2] + env.phy.chan[3].cmd_rd_tenant[2] - read_before >= 4)
      break;
    @(env.clock.tick);
  end
  last_rd = env.clock.cycle;
  env.clock.wait_cycles(env.setup.read_latency + 40);

  // every channel held in self-refresh
  env.apb.write(REG_POWER_CTRL, 32'h4);
  set_cycle = env.clock.cycle;
  wait_power(8'hF0, 8'hF0, 4000, "self_refresh_hold entry on SR_REQ");
  built = !held.done && env.phy.chan[1].power == stk_tb_phy_chan::PW_SELF &&
      env.phy.chan[2].cmd_rd_tenant[2] + env.phy.chan[3].cmd_rd_tenant[2] - read_before >= 4;
  if (!built)
    stk_tb_log::error($sformatf(
                      "self_refresh_hold: case not built (tenant 1 read %s, ch%0d %s, %0d of 4 lines of tenant 2 read)",
                      held.done ? "done" : "open",
                      1,
                      env.phy.chan[1].power == stk_tb_phy_chan::PW_SELF ?
                          "in self-refresh" : "active",
                      env.phy.chan[2].cmd_rd_tenant[2] + env.phy.chan[3].cmd_rd_tenant[2] -
                          read_before
                      ));
  env.clock.wait_cycles(2 * env.setup.timing[T_REFI] / SLOTS);
  done_in_hold = 0;
  foreach (waiting[i]) if (waiting[i].done) done_in_hold++;
  if (!all_channels_in(stk_tb_phy_chan::PW_SELF))
    stk_tb_log::error("self_refresh_hold: a channel left self-refresh while SR_REQ was set");

  env.apb.write(REG_POWER_CTRL, 32'h0);
  clear_cycle = env.clock.cycle;
  wait_power(8'h00, 8'hFF, 2000, "self_refresh_hold exit after SR_REQ cleared");

  // the exit, then a full queue of row misses in one bank, then the read path
  bound = cycles_of(env.setup.timing[T_XS]) + 64 * (cycles_of(env.setup.timing[T_RC]) + 1) +
      2 * cycles_of(env.setup.timing[T_RFC_AB]) + 256;
  held_done = -1;
  for (int i = 0; i < int'(bound) + 1000 && !held.done; i++) @(env.clock.tick);
  if (held.done) held_done = env.clock.cycle;
  wait_done(held, bound + 1000);
  foreach (waiting[i]) wait_done(waiting[i], bound + 1000);
  foreach (flood_txns[i]) wait_done(flood_txns[i], bound + 1000);
  expect_rresp(held, RESP_OKAY, "self_refresh_hold read of tenant 1");
  foreach (waiting[i]) begin
    expect_rresp(waiting[i], RESP_OKAY, "self_refresh_hold read of tenant 2");
    if (waiting[i].done && waiting[i].t_first_r - clear_cycle > longint'(bound))
      stk_tb_log::error($sformatf(
                        "self_refresh_hold: read of tenant 2 ended %0d cycles after SR_REQ was cleared, bound %0d",
                        waiting[i].t_first_r - clear_cycle,
                        bound
                        ));
  end
  foreach (waiting[i]) begin
    if (!waiting[i].done) continue;
    stk_tb_log::info($sformatf(
                     "self_refresh_hold: read %0d of tenant 2 on R %0d cycles after its AR, %0d after its line was read, %0d after SR_REQ was cleared (bound %0d)",
                     i,
                     waiting[i].t_first_r - waiting[i].t_addr,
                     waiting[i].t_first_r - last_rd,
                     waiting[i].t_first_r - clear_cycle,
                     bound
                     ));
  end
  stk_tb_log::info($sformatf(
                   "self_refresh_hold: SR_REQ held %0d cycles, %0d of 4 reads of tenant 2 done in that time, tenant 1's read done %0d cycles after the clear",
                   clear_cycle - set_cycle,
                   done_in_hold,
                   held_done < 0 ? -1 : held_done - clear_cycle
                   ));
  every.push_back(held);
  foreach (waiting[i]) every.push_back(waiting[i]);
  check_id_order(every, "self_refresh_hold");
  check_id_order(flood_txns, "self_refresh_hold flood");
  env.quiesce();
endtask

// ---- Pull-in limit of zero --------------------------------------------------------
// PULLIN_MAX 0 in the given mode. The PHY model fails the run as soon as the
// refreshes issued, in REFAB or in REFPB of any bank, pass the credits of
// section 8.3 of the interface specification (verification plan, section
// 3). The channels are idle for three T_REFI, then take bursts of random
// traffic with idle gaps for about six, so idle pull-in, spare-cycle REFPBs
// and postponed refreshes all meet the limit. Then the block is reset and
// brought up with PULLIN_MAX 2, and every channel, idle for three T_REFI,
// must run at least one refresh ahead and never more than two.

task pullin_zero(bit per_bank);
  string       name;
  int unsigned interval;
  name = per_bank ? "pullin_zero_per_bank" : "pullin_zero_all_bank";
  interval = env.setup.timing[T_REFI] / SLOTS;
  env.setup.refresh_per_bank = per_bank;
  env.setup.pullin_max = 0;
  env.bring_up();
  env.clock.wait_cycles(3 * interval);

  foreach (env.traffic[p]) begin
    env.traffic[p].region_lines = 1024;
    env.traffic[p].max_len = 3;
    env.traffic[p].partial_percent = 10;
  end
  set_backpressure(90, 10);
  for (int burst = 0; burst < 16; burst++) begin
    foreach (env.axi[p]) env.start_traffic(p, 2 + rng.below(10));
    env.drain({name, " burst"});
    env.clock.wait_cycles(rng.below(interval / 2));
  end
  env.clock.wait_cycles(interval);
  report_pullin(name);
  foreach (env.phy.chan[c]) begin
    if (env.phy.chan[c].refreshes_issued() == 0)
      stk_tb_log::error($sformatf("%s: ch%0d issued no refresh", name, c));
    if (env.phy.chan[c].ahead_peak > 0)
      stk_tb_log::error(
          $sformatf(
          "%s: ch%0d ran %0d refreshes ahead with PULLIN_MAX 0", name, c, env.phy.chan[c].ahead_peak
          ));
  end
  env.quiesce();

  env.reset(10);
  env.setup.pullin_max = 2;
  env.bring_up();
  env.clock.wait_cycles(3 * interval);
  report_pullin({name, " with PULLIN_MAX 2"});
  foreach (env.phy.chan[c]) begin
    if (env.phy.chan[c].ahead_peak < 1)
      stk_tb_log::error(
          $sformatf(
          "%s: ch%0d pulled no refresh in over three idle T_REFI with PULLIN_MAX 2", name, c));
  end
  env.quiesce();
endtask

function void report_pullin(string what);
  foreach (env.phy.chan[c])
  stk_tb_log::info($sformatf(
                   "%s ch%0d: %0d %s against %0d credits, at most %0d ahead, PULLIN_MAX %0d",
                   what,
                   c,
                   env.phy.chan[c].refreshes_issued(),
                   env.setup.refresh_per_bank ? "REFPB" : "REFAB",
                   env.phy.chan[c].pullin_credits,
                   env.phy.chan[c].ahead_peak,
                   env.setup.pullin_max
                   ));
endfunction

// ---- Second timing commit while one is pending ---------------------------------------
// Per-bank refresh under random traffic on every port, so each channel's
// drain meets its own open rows and owed refreshes. Three sets are used,
// each shorter than the other two in some spacing, so that the PHY model
// can tell which one a channel is in: the reference set, one with T_RC 100,
// T_RAS 70 and T_RCD_RD 14, and one with T_RCD_RD 30, T_FAW 40, T_RRD_L 16 and
// T_RP 16. Each of six rounds commits the next set and, 0 to 150 cycles
// later, the one after it, writing only the fields that differ in between.
// Section 8.4 of the interface specification gives the outcome. The PHY
// model holds all three sets and lets each channel step to a newer set once
// (it may skip the middle one), never back. TIMING_PENDING must read set
// after the second COMMIT and clear within 2,000 polls, and from then on
// every command must meet the last set. Every read must return its data.

task commit_while_pending();
  stk_tb_timing_t sets    [3];
  int unsigned    gaps    [6];
  int unsigned    current;
  sets[0] = TIMING_REFERENCE;
  sets[1] = TIMING_REFERENCE;
  sets[1][T_RC] = 100;
  sets[1][T_RAS] = 70;
  sets[1][T_RCD_RD] = 14;
  sets[2] = TIMING_REFERENCE;
  sets[2][T_RCD_RD] = 30;
  sets[2][T_FAW] = 40;
  sets[2][T_RRD_L] = 16;
  sets[2][T_RP] = 16;
  gaps = '{0, 0, 8, 24, 60, 150};
  env.setup.refresh_per_bank = 1;
  foreach (sets[k])
    if (!rule_met(sets[k], 1))
      stk_tb_log::error($sformatf(
                        "commit_while_pending: set %0d breaks the per-bank refresh rule", k));
  env.bring_up();
  foreach (env.traffic[p]) begin
    env.traffic[p].region_lines = 2048;
    env.traffic[p].max_len = 3;
    env.traffic[p].partial_percent = 20;
  end
  set_backpressure(90, 10);
  foreach (env.axi[p]) env.start_traffic(p, 100000);
  env.clock.wait_cycles(1500);

  current = 0;
  foreach (gaps[r]) begin
    int unsigned first;
    int unsigned second;
    first  = (current + 1) % 3;
    second = (current + 2) % 3;
    commit_pair(sets[first], sets[second], gaps[r], $sformatf(
                "round %0d (set %0d, then %0d)", r, first, second));
    current = second;
    env.clock.wait_cycles(1000 + rng.below(500));
  end
  foreach (env.axi[p]) env.traffic_left[p] = 0;
  env.drain("commit_while_pending");
  env.quiesce();
endtask

task commit_pair(stk_tb_timing_t first, stk_tb_timing_t second, int unsigned gap, string what);
  stk_tb_apb_op        op;
  stk_tb_apb_op        writes       [$];
  bit           [31:0] value;
  longint              first_cycle;
  longint              second_cycle;
  longint              seen;
  bit                  pending;
  int unsigned         polls;

  write_shadow(first);
  foreach (env.phy.chan[c]) env.phy.chan[c].open_commit(first);
  op = new();
  op.write = 1;
  op.addr = REG_COMMIT;
  op.wdata = 32'h1;
  env.apb.access(op);
  first_cycle = op.cycle;
  if (op.slverr) stk_tb_log::error({"commit_while_pending ", what, ": first COMMIT refused"});
  env.clock.wait_cycles(gap);

  // the fields that differ, back to back
  foreach (second[i]) begin
    if (second[i] == first[i]) continue;
    op = new();
    op.write = 1;
    op.addr = REG_TIMING + 4 * i;
    op.wdata = second[i];
    writes.push_back(op);
    env.apb.queue.push_back(op);
  end
  while (!writes[$].done) @(env.clock.tick);
  foreach (env.phy.chan[c]) env.phy.chan[c].open_commit(second);
  op = new();
  op.write = 1;
  op.addr = REG_COMMIT;
  op.wdata = 32'h1;
  env.apb.access(op);
  second_cycle = op.cycle;
  if (op.slverr) stk_tb_log::error({"commit_while_pending ", what, ": second COMMIT refused"});

  env.apb.read_at(REG_STATUS, value, seen);
  if (!value[ST_TIMING_PENDING])
    stk_tb_log::error($sformatf(
                      "commit_while_pending %s: TIMING_PENDING clear at cycle %0d, %0d after the second COMMIT",
                      what,
                      seen,
                      seen - second_cycle
                      ));
  pending = value[ST_TIMING_PENDING];
  for (polls = 0; polls < 2000 && pending; polls++) begin
    env.apb.read_at(REG_STATUS, value, seen);
    pending = value[ST_TIMING_PENDING];
  end
  if (pending)
    stk_tb_log::error({"commit_while_pending ", what, ": TIMING_PENDING still set after 2000 polls"
                      });
  foreach (env.phy.chan[c]) begin
    stk_tb_log::info($sformatf(
                     "commit_while_pending %s ch%0d: first command only the first set allows at %0s, only the second at %0s",
                     what,
                     c,
                     cycle_text(
                         env.phy.chan[c].set_seen_cycle[1], first_cycle
                     ),
                     cycle_text(
                         env.phy.chan[c].set_seen_cycle[2], first_cycle
                     )
                     ));
    env.phy.chan[c].close_commit(seen);
  end
  stk_tb_log::info($sformatf(
                   "commit_while_pending %s: second COMMIT %0d cycles after the first, TIMING_PENDING seen clear %0d cycles after it",
                   what,
                   second_cycle - first_cycle,
                   seen - second_cycle
                   ));
endtask

function string cycle_text(longint cycle, longint origin);
  if (cycle < 0) return "none";
  return $sformatf("W + %0d", cycle - origin);
endfunction
