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

// ---- P3 and P4: explicit precharges meeting row hits and auto-precharges ---------
// Every port keeps reads of one row of one bank per channel queued, so the row
// stays open with queued hits, and sends a miss to a second row of that bank
// now and then. Refresh (per-bank, POSTPONE_MAX 1), idle-close and conflict
// precharges are then registered while hits are the oldest column candidates
// (P3), and while the last hit issues with auto-precharge (P4, shorter bursts
// and gaps). P3 adds writes, half of them partial, whose RMW reads never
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

task p3_pre_rowhit();
  precharge_sweep("p3", 2, 30, 15, 4, 5);
endtask

task p4_pre_after_rda();
  precharge_sweep("p4", 1, 0, 3, 2, 30);
endtask
