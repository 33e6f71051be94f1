// ============================================================================
// stk_tb_tests_order.svh
// Directed tests of the ordering-model counterexamples
// ============================================================================

// Included in the body of stk_tb_tests. The cycle an internal event lands in
// cannot be forced from the ports, so each test sweeps the request timing
// across the window in which the counterexample happens and checks the
// outcome of every iteration.

// ---- Helpers -------------------------------------------------------------------

bit flood_on;

// Keeps a port busy with row misses of one tenant, on one channel or on all
// channels when channel is negative, until flood_on falls.
task flood(int unsigned port, int unsigned tenant, int channel, int unsigned write_percent,
           int unsigned depth = 8);
  fork
    begin
      int unsigned rows;
      rows = env.setup.rows_of(tenant);
      if (rows > 16) rows = 16;
      while (flood_on) begin
        if (env.axi[port].queued() < depth) begin
          longint unsigned line;
          if (channel < 0)
            line = env.setup.tenant[tenant].base_line + rng.below(env.setup.tenant[tenant].lines());
          else
            line = line_at(
                tenant, channel, rng.below(4), rng.below(4), rng.below(rows), rng.below(16)
            );
          env.axi[port].push(make(port, rng.chance(write_percent), tenant, line));
        end
        @(env.clock.tick);
      end
    end
  join_none
endtask

task flood_stop(string what);
  flood_on = 0;
  env.drain(what);
endtask

// Reads of one port and one ID must complete in AR order
function void check_id_order(stk_tb_axi_txn txns[$], string what);
  foreach (txns[i]) begin
    foreach (txns[j]) begin
      if (i == j || txns[i].write || txns[j].write) continue;
      if (txns[i].port != txns[j].port || txns[i].id != txns[j].id) continue;
      if (txns[i].t_addr < 0 || txns[j].t_addr < 0) continue;
      if (txns[i].t_addr < txns[j].t_addr && txns[j].t_first_r >= 0 &&
          (txns[i].t_first_r < 0 || txns[j].t_first_r < txns[i].t_first_r)) begin
        stk_tb_log::error($sformatf(
                          "%s: %s accepted at %0d returned at %0d, before %s (%0d, %0d)",
                          what,
                          txns[j].text(),
                          txns[j].t_addr,
                          txns[j].t_first_r,
                          txns[i].text(),
                          txns[i].t_addr,
                          txns[i].t_first_r
                          ));
      end
    end
  end
endfunction

// One byte of a line, so the write is a read-modify-write
function stk_tb_axi_txn make_byte_write(int unsigned port, int unsigned tenant,
                                        longint unsigned line);
  stk_tb_axi_txn txn;
  int unsigned   lane;
  txn = make(port, 1, tenant, line);
  lane = rng.below(STRB_W);
  txn.wstrb[0] = '0;
  txn.wstrb[0][lane] = 1'b1;
  txn.lines[0].mask = txn.wstrb[0];
  return txn;
endfunction

// ---- M1: response slots in acceptance order ---------------------------------------
// Channel 0 is flooded by three ports. Port 0 sends two reads of ID 5 to
// channel 0 with long bursts of the same and other IDs to channels 1 to 3 in
// between and after, which take every response slot.

task m1_slot_order();
  stk_tb_axi_txn port0[$];
  int unsigned   most;
  env.setup.postpone_max = 1;
  env.bring_up();
  flood_on = 1;
  for (int p = 1; p < 4; p++) flood(p, p, 0, 50, 16);
  env.clock.wait_cycles(300);

  for (int round = 0; round < 10; round++) begin
    port0.push_back(
        make(0, 0, 0, line_at(0, 0, rng.below(4), rng.below(4), rng.below(16), 0), 3, 0, 8'h05));
    env.axi[0].push(port0[$]);
    for (int i = 0; i < 12; i++) begin
      port0.push_back(make(
                      0,
                      0,
                      0,
                      line_at(
                          0, 1 + i % 3, rng.below(4), rng.below(4), rng.below(16), 0
                      ),
                      15,
                      0,
                      (i % 2) ? 8'h05 : 8'h06
                      ));
      env.axi[0].push(port0[$]);
    end
  end
  most = 0;
  while (env.axi[0].outstanding() != 0) begin
    int unsigned lines;
    lines = 0;
    foreach (env.axi[0].ar_queue[i]) lines += env.axi[0].ar_queue[i].len + 1;
    foreach (env.axi[0].r_queue[i])
    lines += env.axi[0].r_queue[i].len + 1 - env.axi[0].r_queue[i].beats_seen;
    if (lines > most) most = lines;
    @(env.clock.tick);
  end
  flood_stop("m1 flood");
  stk_tb_log::info($sformatf("m1: up to %0d read lines of port 0 waiting or outstanding", most));
  if (most <= 128) stk_tb_log::error("m1: port 0 never had more lines than response slots");
  check_id_order(port0, "m1");
  stk_tb_log::info($sformatf("m1: %0d reads of port 0 completed in AR order per ID", port0.size()));
  env.quiesce();
endtask

// ---- M4: B only after every line of a write is admitted -------------------------
// Channel 0 is kept full by two ports. Port 0 writes two lines of one row of
// channel 0, and port 1 reads the second line as soon as B is taken.

task m4_b_after_admission();
  env.setup.postpone_max = 1;
  env.bring_up();
  env.axi[1].ar_gap_percent = 0;
  flood_on = 1;
  flood(2, 2, 0, 50, 16);
  flood(3, 3, 0, 50, 16);
  env.clock.wait_cycles(300);
  for (int i = 0; i < int'(txns) / 10; i++) begin
    stk_tb_axi_txn   write_txn;
    stk_tb_axi_txn   read_txn;
    longint unsigned line;
    line = line_at(0, 0, rng.below(4), rng.below(4), rng.below(16), 2 * rng.below(8));
    write_txn = make(0, 1, 0, line, 1);
    env.axi[0].push(write_txn);
    wait_done(write_txn, 40000);
    read_txn = make(1, 0, 0, line + 1);
    env.axi[1].push(read_txn);
    wait_done(read_txn, 40000);
    expect_rresp(read_txn, RESP_OKAY, "m4 read of the second line after B");
  end
  flood_stop("m4 flood");
  env.quiesce();
endtask

// ---- M5: a byte write, then a read from another port after B --------------------

task m5_rmw_then_read();
  env.bring_up();
  flood_on = 1;
  flood(2, 2, -1, 40, 8);
  flood(3, 3, -1, 40, 8);
  env.axi[1].ar_gap_percent = 0;
  for (int i = 0; i < int'(txns) / 5; i++) begin
    stk_tb_axi_txn   write_txn;
    stk_tb_axi_txn   read_txn;
    longint unsigned line;
    line = line_at(0, rng.below(4), rng.below(4), rng.below(4), rng.below(16), rng.below(16));
    write_txn = make_byte_write(0, 0, line);
    env.axi[0].push(write_txn);
    wait_done(write_txn);
    if (write_txn.bresp != RESP_OKAY) stk_tb_log::error("m5: BRESP of the byte write not OKAY");
    read_txn = make(1, 0, 0, line);
    env.axi[1].push(read_txn);
    wait_done(read_txn);
    expect_rresp(read_txn, RESP_OKAY, "m5 read after the byte write");
  end
  flood_stop("m5 flood");
  env.quiesce();
endtask

// ---- P1: a release in the cycle of the dependency compare -----------------------
// A write of L, then a read of L after a delay swept over the write's
// issue window, then a second write and read of L that take freed entries.

task p1_release_compare();
  env.setup.shared_windows(12);
  env.bring_up();
  foreach (env.axi[p]) begin
    env.axi[p].aw_gap_percent = 0;
    env.axi[p].ar_gap_percent = 0;
    env.axi[p].w_gap_percent  = 0;
  end
  for (int i = 0; i < int'(txns) / 2; i++) begin
    stk_tb_axi_txn   group[$];
    longint unsigned line;
    line = line_at(0, i % 4, rng.below(4), rng.below(4), rng.below(4), rng.below(16));
    group.push_back(make(0, 1, 0, line));
    env.axi[0].push(group[$]);
    env.clock.wait_cycles(i % 48);
    group.push_back(make(1, 0, 0, line));
    env.axi[1].push(group[$]);
    env.clock.wait_cycles(rng.below(16));
    group.push_back(make(2, 1, 0, line, 0, (i % 3 == 0) ? 100 : 0));
    env.axi[2].push(group[$]);
    group.push_back(make(3, 0, 0, line));
    env.axi[3].push(group[$]);
    foreach (group[k]) wait_done(group[k]);
    group.push_back(make(0, 0, 0, line));
    run_txn(group[$]);
    expect_rresp(group[$], RESP_OKAY, "p1 read after both writes");
  end
  env.quiesce();
endtask

// ---- P2: enqueue in the cycle of the RDA that closes a row or the ACT that opens it

task p2_rowhit_enqueue();
  env.setup.shared_windows(12);
  env.bring_up();
  foreach (env.axi[p]) env.axi[p].ar_gap_percent = 0;
  for (int i = 0; i < int'(txns) / 2; i++) begin
    stk_tb_axi_txn group    [$];
    int unsigned   channel;
    int unsigned   group_id;
    int unsigned   bank;
    int unsigned   row;
    channel  = i % 4;
    group_id = rng.below(4);
    bank     = rng.below(4);
    row      = rng.below(4);
    group.push_back(make(0, 0, 0, line_at(0, channel, group_id, bank, row, 0)));
    env.axi[0].push(group[$]);
    env.clock.wait_cycles(i % 40);
    group.push_back(make(1, 0, 0, line_at(0, channel, group_id, bank, row, 1)));
    env.axi[1].push(group[$]);
    // a miss to the same bank, then a hit that may meet its ACT
    group.push_back(make(2, 0, 0, line_at(0, channel, group_id, bank, (row + 1) % 4, 2)));
    env.axi[2].push(group[$]);
    env.clock.wait_cycles(rng.below(40));
    group.push_back(make(3, 0, 0, line_at(0, channel, group_id, bank, (row + 1) % 4, 3)));
    env.axi[3].push(group[$]);
    foreach (group[k]) begin
      wait_done(group[k]);
      expect_rresp(group[k], RESP_OKAY, "p2 read");
    end
  end
  env.quiesce();
endtask

// ---- P4: explicit precharges next to auto-precharges ------------------------------
// Every port keeps reads of one row of one bank per channel queued, so the row
// stays open with queued hits, and sends a miss to a second row of that bank
// now and then. Refresh (per-bank, POSTPONE_MAX 1), idle-close and conflict
// precharges are then registered while the last hit issues with
// auto-precharge. The PHY model flags a column command to a closed bank, a PRE
// to a precharged bank and an ACT to an open one. The run fails unless
// explicit precharges were seen, so the window was reached.

task precharge_sweep(string what, int unsigned idle_close, int unsigned write_percent,
                     int unsigned max_len, int unsigned depth, int unsigned gap_percent);
  longint explicit_pre;
  longint cycles;
  env.setup.shared_windows(12);
  env.setup.idle_close = idle_close;
  env.setup.postpone_max = 1;
  env.setup.refresh_per_bank = 1;
  env.bring_up();
  env.start_window();
  foreach (env.axi[p]) begin
    env.axi[p].aw_gap_percent = 0;
    env.axi[p].ar_gap_percent = 0;
  end
  cycles = 6 * env.setup.timing[T_REFI] / SLOTS;
  for (longint n = 0; n < cycles; n++) begin
    foreach (env.axi[p]) begin
      if (env.axi[p].queued() < depth) begin
        int unsigned channel;
        int unsigned row;
        channel = rng.below(4);
        row = rng.chance(10) ? 1 : 0;
        if (rng.chance(write_percent))
          env.axi[p].push(make(p, 1, 0, line_at(0, channel, 1, 2, row, rng.below(16)), 0, 50));
        else
          env.axi[p].push(make(
                          p,
                          0,
                          0,
                          line_at(
                              0, channel, 1, 2, row, 0
                          ),
                          rng.below(
                              max_len + 1
                          ),
                          0,
                          8'(rng.below(
                              4))
                          ));
      end
    end
    if (rng.chance(gap_percent)) env.clock.wait_cycles(1 + rng.below(12));
    else @(env.clock.tick);
  end
  env.drain(what);
  explicit_pre = 0;
  foreach (env.phy.chan[c]) begin
    explicit_pre += env.phy.chan[c].count_pre;
    stk_tb_log::info($sformatf(
                     "%s ch%0d: %0d explicit PRE, %0d ACT, %0d REFPB",
                     what,
                     c,
                     env.phy.chan[c].count_pre,
                     env.phy.chan[c].count_act,
                     env.phy.chan[c].count_refpb
                     ));
  end
  if (explicit_pre < 8)
    stk_tb_log::error(
        $sformatf("%s: only %0d explicit precharges, the window was not reached", what, explicit_pre
        ));
  env.quiesce();
endtask

task p4_pre_after_rda();
  precharge_sweep("p4", 1, 0, 3, 2, 30);
endtask

// ---- P3: explicit precharges meeting row hits -----------------------------------
// P3 needs idle-close and refresh PREs in numbers, which plain reads do not
// give: a read alone on its row carries auto-precharge. A scrub read never
// does, and a clean scrub retires without a write, so each scrub read of row 0
// leaves its bank open until the idle timeout. Every RD without
// auto-precharge seen at the PHY is answered by a row hit to its bank and row,
// sent after a delay swept across the idle-close window, so hits reach the
// queue as the idle-close PRE is registered. Per-bank refresh at POSTPONE_MAX
// 1 closes banks with queued hits, and background reads and partial writes
// keep every bank of row 0 busy. Short age caps and small write batches keep
// RMW reads flowing. Besides the eight explicit precharges, the run needs
// eight whose row the next ACT of the bank opened again, so that row hits met
// them.

typedef struct {
  longint      due;
  int unsigned channel;
  int unsigned bank;
} stk_tb_p3_hit_t;

task p3_pre_rowhit();
  stk_tb_p3_hit_t  hits         [$];
  longint          seen_rd      [4] [NUM_BANKS];
  longint          cycles;
  longint          explicit_pre;
  longint          reopened;
  longint          refresh_pre;
  int unsigned     sent;
  int unsigned     next_port;
  longint unsigned line;
  env.setup.shared_windows(12);
  env.setup.idle_close = 6;
  env.setup.postpone_max = 1;
  env.setup.refresh_per_bank = 1;
  env.bring_up();
  env.apb.write(REG_AGE_CAP_RD, 96);
  env.apb.write(REG_AGE_CAP_WR, 128);
  env.apb.write(REG_WR_BATCH, 32'h0001_0104);
  env.apb.write(REG_COMMIT, 32'h2);
  scrub_start(env.setup.tenant[0].row_base, env.setup.tenant[0].row_base, 40);
  env.start_window();
  foreach (env.axi[p]) begin
    env.axi[p].aw_gap_percent  = 0;
    env.axi[p].ar_gap_percent  = 0;
    env.axi[p].r_ready_percent = 100;
    env.axi[p].b_ready_percent = 100;
  end
  foreach (seen_rd[c, b]) seen_rd[c][b] = env.phy.chan[c].last_rd[b].cycle;
  sent = 0;
  next_port = 0;
  cycles = 6 * env.setup.timing[T_REFI] / SLOTS;
  for (longint n = 0; n < cycles; n++) begin
    // an RD without auto-precharge leaves its row open for the idle timeout
    foreach (seen_rd[c, b]) begin
      stk_tb_cmd_t rd;
      rd = env.phy.chan[c].last_rd[b];
      if (rd.valid && rd.cycle != seen_rd[c][b]) begin
        seen_rd[c][b] = rd.cycle;
        if (rd.kind == K_RD && env.phy.chan[c].open[b] && env.phy.chan[c].open_row[b] ==
            env.setup.tenant[0].row_base) begin
          stk_tb_p3_hit_t hit;
          hit.due = env.clock.cycle + longint'(rng.below(env.setup.idle_close + 10));
          hit.channel = c;
          hit.bank = b;
          hits.push_back(hit);
        end
      end
    end
    for (int i = 0; i < hits.size(); i++) begin
      if (hits[i].due <= env.clock.cycle && env.axi[next_port].queued() < 4) begin
        int unsigned bank;
        bank = hits[i].bank;
        line = line_at(0, hits[i].channel, bank / 4, bank % 4, 0, rng.below(16));
        env.axi[next_port].push(make(next_port, 0, 0, line, 0, 0, 8'(4 + rng.below(4))));
        next_port = (next_port + 1) % 4;
        hits.delete(i);
        sent++;
        i--;
      end
    end

    // background on row 0 of every bank, with row misses now and then
    if (rng.chance(25)) begin
      int unsigned port;
      int unsigned row;
      port = rng.below(4);
      row  = rng.chance(10) ? 1 : 0;
      if (env.axi[port].queued() < 4) begin
        if (rng.chance(30)) begin
          line = line_at(0, rng.below(4), rng.below(4), rng.below(4), row, rng.below(16));
          env.axi[port].push(make(port, 1, 0, line, 0, 50));
        end else begin
          line = line_at(0, rng.below(4), rng.below(4), rng.below(4), row, 0);
          env.axi[port].push(make(port, 0, 0, line, rng.below(16), 0, 8'(rng.below(4))));
        end
      end
    end
    @(env.clock.tick);
  end
  env.apb.write(REG_SCRUB_CTRL, 32'h0);
  env.drain("p3");
  explicit_pre = 0;
  reopened = 0;
  refresh_pre = 0;
  foreach (env.phy.chan[c]) begin
    explicit_pre += env.phy.chan[c].count_pre;
    reopened += env.phy.chan[c].count_pre_reopen;
    refresh_pre += env.phy.chan[c].count_pre_refresh;
    stk_tb_log::info($sformatf(
                     "p3 ch%0d: %0d explicit PRE (%0d reopened, %0d before a refresh), %0d ACT, %0d REFPB",
                     c,
                     env.phy.chan[c].count_pre,
                     env.phy.chan[c].count_pre_reopen,
                     env.phy.chan[c].count_pre_refresh,
                     env.phy.chan[c].count_act,
                     env.phy.chan[c].count_refpb
                     ));
  end
  stk_tb_log::info($sformatf("p3: %0d row hits sent after an RD without auto-precharge", sent));
  if (explicit_pre < 8)
    stk_tb_log::error(
        $sformatf("p3: only %0d explicit precharges, the window was not reached", explicit_pre));
  if (reopened < 8)
    stk_tb_log::error(
        $sformatf(
        "p3: only %0d explicit precharges met a row hit, the window was not reached", reopened));
  env.quiesce();
endtask
