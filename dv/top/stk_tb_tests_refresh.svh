// ============================================================================
// stk_tb_tests_refresh.svh
// Refresh overrun and reset tests
// ============================================================================

// Included in the body of stk_tb_tests.

// ---- Helpers -------------------------------------------------------------------

// Keeps a port sending 16-line reads of one row until flood_on falls
task row_flood(int unsigned port, longint unsigned line, int unsigned depth = 4);
  fork
    begin
      while (flood_on) begin
        if (env.axi[port].queued() < depth)
          env.axi[port].push(make(port, 0, 0, line, 15, 0, 8'(port)));
        @(env.clock.tick);
      end
    end
  join_none
endtask

// ---- Refresh overrun -------------------------------------------------------------
// A timing set must give an urgent refresh one whole interval, and the
// restart after a commit two credit periods (interface specification,
// section 8.3). With C = T_RAS + T_RD2PRE + T_WR2PRE + T_RP and S the largest
// of T_RFC_AB, T_RFC_PB, T_RREFD, T_XS, T_XP and T_MOD, all-bank mode needs
// T_REFI >= max(C, T_CKE + T_XP) + T_RFC_AB + 16 and 2 T_REFI >= S + C + 16,
// and per-bank mode T_REFI >= 16 (max(C + T_RREFD, T_RFC_PB, T_CKE + T_XP) + 16)
// and T_REFI >= 8 (S + C + 16). A COMMIT.TIMING that breaks the rule in the
// current mode, and a REFRESH write whose mode the committed set breaks, are
// refused. The committed set is not readable, so the REFRESH check is what
// reads it back, before init.
//
// T_REFI 256 with all-bank refresh and POSTPONE_MAX 1 is refused. The set at
// the rule's edge (T_REFI 623) is accepted and must hold the owed count at
// POSTPONE_MAX + 1 under a row flood. The set with T_XS 4,095 that stalled the
// restart past several intervals is now refused at that T_REFI, and the
// longest T_XS the rule accepts there (1,127) is committed under the flood
// instead, where REFRESH_OVERRUN must stay clear. No set that the rule
// accepts is known to raise REFRESH_OVERRUN, so the interrupt itself is
// checked by the stk_regs unit test.

function int unsigned refresh_rule(stk_tb_timing_t timing, bit per_bank);
  int unsigned close;
  int unsigned exit_down;
  int unsigned restart;
  int unsigned interval;
  close = timing[T_RAS] + timing[T_RD2PRE] + timing[T_WR2PRE] + timing[T_RP];
  exit_down = timing[T_CKE] + timing[T_XP];
  restart = timing[T_RFC_AB];
  foreach (timing[i])
  if (i inside {T_RFC_PB, T_RREFD, T_XS, T_XP, T_MOD} && timing[i] > restart) restart = timing[i];
  if (per_bank) begin
    interval = close + timing[T_RREFD];
    if (timing[T_RFC_PB] + 8 > interval) interval = timing[T_RFC_PB] + 8;
    if (exit_down > interval) interval = exit_down;
    interval = 16 * (interval + 16);
    return (8 * (restart + close + 16) > interval) ? 8 * (restart + close + 16) : interval;
  end
  interval = ((close > exit_down) ? close : exit_down) + timing[T_RFC_AB] + 16;
  return ((restart + close + 17) / 2 > interval) ? (restart + close + 17) / 2 : interval;
endfunction

task refused_commit(stk_tb_timing_t timing, string what);
  bit [31:0] value;
  foreach (timing[i]) env.apb.write(REG_TIMING + 4 * i, timing[i]);
  env.apb.write(REG_COMMIT, 32'h1, 1);
  env.apb.read(REG_STATUS, value);
  if (value[ST_TIMING_PENDING]) stk_tb_log::error({what, ": TIMING_PENDING set after a refused commit"});
  env.apb.expect_read(REG_TIMING + 4 * T_REFI, timing[T_REFI], 32'hFFFF,
                      {what, ": T_REFI shadow after the refused commit"});
endtask

task refresh_overrun();
  bit             [31:0] value;
  bit             [31:0] refresh_value;
  stk_tb_timing_t        timing;
  stk_tb_timing_t        stalled;
  longint                start;
  longint                seen;
  int unsigned           all_bank_rule;
  int unsigned           per_bank_rule;
  longint                refab_before [4];

  all_bank_rule = refresh_rule(TIMING_REFERENCE, 0);
  per_bank_rule = refresh_rule(TIMING_REFERENCE, 1);
  stk_tb_log::info($sformatf("refresh_overrun: rule of the reference set %0d all-bank, %0d per-bank",
                             all_bank_rule, per_bank_rule));
  if (all_bank_rule != 623 || per_bank_rule != 5104)
    stk_tb_log::error("refresh_overrun: rule of the reference set differs from the specification");

  // Before init, after reset: the committed set is the reference set and
  // REFRESH holds all-bank mode
  timing = TIMING_REFERENCE;
  timing[T_REFI] = 256;
  refused_commit(timing, "T_REFI 256, all-bank");
  refresh_value = {20'd0, 4'd8, 4'd1, 3'd0, 1'b1};
  env.apb.write(REG_REFRESH, refresh_value);
  env.apb.expect_read(REG_REFRESH, refresh_value, 32'hFFF,
                      "per-bank REFRESH over the reference set after the refused commit");
  timing[T_REFI] = per_bank_rule - 1;
  refused_commit(timing, "T_REFI one below the per-bank rule");
  refresh_value = {20'd0, 4'd8, 4'd1, 3'd0, 1'b0};
  env.apb.write(REG_REFRESH, refresh_value);
  env.apb.expect_read(REG_REFRESH, refresh_value, 32'hFFF, "all-bank REFRESH");
  timing[T_REFI] = all_bank_rule - 1;
  refused_commit(timing, "T_REFI one below the all-bank rule");

  // Bring-up at the all-bank edge of the rule. A per-bank REFRESH write over
  // that set must be refused once the set is committed. A commit written
  // before init may still be pending, and the committed set is then the
  // reference set, so the check is made only when TIMING_PENDING is clear.
  env.setup.timing[T_REFI] = all_bank_rule;
  env.setup.postpone_max = 1;
  env.setup.refresh_per_bank = 0;
  env.program_registers();
  env.apb.read(REG_STATUS, value);
  if (value[ST_TIMING_PENDING]) begin
    stk_tb_log::info(
        "refresh_overrun: commit before init still pending, per-bank REFRESH refusal not checked");
  end else begin
    env.apb.write(REG_REFRESH, {20'd0, 4'd8, 4'd1, 3'd0, 1'b1}, 1);
    env.apb.expect_read(REG_REFRESH, env.setup.refresh_reg(), 32'hFFF,
                        "REFRESH after a per-bank write over a set that only meets all-bank");
  end
  env.start_init();
  env.wait_status_clear(ST_TIMING_PENDING, 200, "timing commit written before init");
  env.apb.write(REG_IRQ_ENABLE, 1 << IRQ_REFRESH_OVERRUN);

  // Row flood at the edge of the rule: the owed count stays within
  // POSTPONE_MAX + 1, checked by the PHY model in every cycle
  flood_on = 1;
  row_flood(0, line_at(0, 0, 1, 1, 0, 0));
  row_flood(1, line_at(0, 0, 1, 1, 0, 0));
  foreach (env.traffic[p]) begin
    env.traffic[p].tenants = '{2};
    env.traffic[p].region_lines = 2048;
    env.traffic[p].max_len = 3;
  end
  env.start_traffic(2, 100000);
  env.start_traffic(3, 100000);
  env.clock.wait_cycles(4000);

  // A set that breaks the rule under traffic is refused. Its shorter refresh
  // and row times would break the checker's committed set if applied.
  timing = env.setup.timing;
  timing[T_REFI]   = 256;
  timing[T_RFC_AB] = 200;
  timing[T_RP]     = 10;
  timing[T_RCD_RD] = 10;
  timing[T_RAS]    = 30;
  timing[T_RC]     = 40;
  if (refresh_rule(timing, 0) <= 256)
    stk_tb_log::error("refresh_overrun: the refused set meets the rule, test setup is wrong");
  refused_commit(timing, "T_REFI 256 under traffic");
  foreach (env.phy.chan[c]) refab_before[c] = env.phy.chan[c].count_refab;
  env.clock.wait_cycles(3000);
  foreach (env.phy.chan[c]) begin
    longint most;
    most = 3000 * SLOTS / all_bank_rule + env.setup.pullin_max + 2;
    if (env.phy.chan[c].count_refab - refab_before[c] > most)
      stk_tb_log::error($sformatf(
          "refresh_overrun: ch%0d issued %0d REFAB in 3000 cycles after the refused commit, at most %0d at T_REFI %0d",
          c, env.phy.chan[c].count_refab - refab_before[c], most, all_bank_rule));
  end
  env.apb.expect_read(REG_IRQ_STATUS, 0, 1 << IRQ_REFRESH_OVERRUN,
                      "IRQ_STATUS.REFRESH_OVERRUN at the edge of the rule");
  foreach (env.phy.chan[c]) begin
    stk_tb_log::info($sformatf("refresh_overrun ch%0d: owed up to %0d at the edge of the rule", c,
                               env.phy.chan[c].owed_peak));
  end

  // The set whose T_XS of 4,095 DRAM clocks stalled the restart past several
  // intervals is refused at the all-bank edge. The restart condition needs
  // T_REFI 2,107 for it.
  stalled = env.setup.timing;
  stalled[T_XS] = 4095;
  if (refresh_rule(stalled, 0) != 2107)
    stk_tb_log::error("refresh_overrun: the stalling set does not need 2107, test setup is wrong");
  refused_commit(stalled, "T_XS 4095 at the all-bank edge");

  // The longest T_XS that the rule accepts at this T_REFI, committed while
  // the flood keeps refresh at the limit. The drain issues the owed
  // refreshes first, so the restart must keep the owed count within
  // POSTPONE_MAX + 1, which the PHY model checks in every cycle.
  stalled = env.setup.timing;
  stalled[T_XS] = 1127;
  if (refresh_rule(stalled, 0) != all_bank_rule)
    stk_tb_log::error("refresh_overrun: T_XS 1127 changes the rule, test setup is wrong");
  stalled[T_XS] = 1128;
  if (refresh_rule(stalled, 0) <= stalled[T_REFI])
    stk_tb_log::error("refresh_overrun: T_XS 1128 meets the rule, test setup is wrong");
  refused_commit(stalled, "T_XS 1128 at the all-bank edge");
  stalled[T_XS] = 1127;
  foreach (env.phy.chan[c]) env.phy.chan[c].owed_peak = 0;
  start = env.clock.cycle;
  for (int round = 0; round < 4; round++) begin
    commit_timing(stalled, $sformatf("T_XS 1127 at the all-bank edge, commit %0d", round));
    env.clock.wait_cycles($urandom_range(700, 100));
  end
  env.clock.wait_cycles(2000);
  foreach (env.phy.chan[c]) begin
    stk_tb_log::info($sformatf("refresh_overrun ch%0d: owed up to %0d across the commits", c,
                               env.phy.chan[c].owed_peak));
  end
  env.apb.expect_read(REG_IRQ_STATUS, 0, 1 << IRQ_REFRESH_OVERRUN,
                      "IRQ_STATUS.REFRESH_OVERRUN after commits of the longest accepted T_XS");
  if (env.irq !== 1'b0) stk_tb_log::error("refresh_overrun: irq_o set after the commits");
  seen = env.clock.cycle - start;
  stk_tb_log::info($sformatf("refresh_overrun: four commits of T_XS 1127 over %0d cycles", seen));

  env.start_traffic(2, 0);
  env.start_traffic(3, 0);
  flood_stop("refresh_overrun flood and traffic");

  // Reset clears the interrupt, and traffic at the reference interval runs
  env.reset(20);
  env.setup.timing[T_REFI] = TIMING_REFERENCE[T_REFI];
  foreach (env.phy.chan[c]) env.phy.chan[c].overrun_expected = 0;
  env.bring_up();
  env.apb.expect_read(REG_IRQ_STATUS, 0, 1 << IRQ_REFRESH_OVERRUN,
                      "IRQ_STATUS.REFRESH_OVERRUN after reset");
  fill(0, 0, 64);
  env.quiesce();
endtask

// ---- Reset in the middle of an APB transfer ------------------------------------
// With AXI traffic running and an APB stream of QoS shadow writes and status
// reads, reset falls between the setup and the access phase of a write. An
// APB write of IRQ_ENABLE is presented in the first cycle after rst_ni
// rises, with an AR and an AW. The write must complete without PSLVERR in
// the first cycle out of reset and take effect, every shadow written before
// the reset must read its reset value, and irq_o must stay low.

task reset_apb_mid();
  stk_tb_apb_op  first_write;
  stk_tb_axi_txn early_write;
  stk_tb_axi_txn early_read;
  bit            apb_busy;
  longint        release_cycle;
  env.bring_up();
  fill(0, 0, 256);
  env.quiesce();

  foreach (env.traffic[p]) begin
    env.traffic[p].tenants = '{1, 2, 3};
    env.traffic[p].region_lines = 512;
  end
  foreach (env.axi[p]) env.start_traffic(p, 100000);
  apb_busy = 1;
  fork
    begin
      bit [31:0] value;
      int unsigned n;
      n = 0;
      while (apb_busy) begin
        env.apb.write(REG_QUANTUM + 4 * (n % NUM_TENANTS), 2 + n % 200);
        if (apb_busy) env.apb.read(REG_STATUS, value);
        n++;
      end
    end
  join_none
  env.clock.wait_cycles(600 + rng.below(400));
  for (int p = 0; p < 2; p++) begin
    env.axi[p].aw_gap_percent = 0;
    env.axi[p].ar_gap_percent = 0;
    env.axi[p].w_gap_percent  = 0;
  end

  // The setup phase of a write was driven in this cycle, so its access
  // phase falls into the reset.
  while (!(env.apb.phase == 1 && env.apb.current != null && env.apb.current.write))
    @(env.clock.tick);
  apb_busy = 0;
  stk_tb_log::info(
      $sformatf(
      "asserting reset after the setup phase of an APB write of 0x%03h", env.apb.current.addr));
  fork
    env.reset(5 + rng.below(10), 0);
    begin
      env.clock.wait_cycles(1);
      first_write = new();
      first_write.write = 1;
      first_write.addr = REG_IRQ_ENABLE;
      first_write.wdata = 32'h1FF;
      env.apb.queue.push_back(first_write);
      early_write = make(0, 1, 0, env.setup.tenant[0].base_line + 1000);
      early_read  = make(1, 0, 0, env.setup.tenant[0].base_line + 3);
      env.axi[0].push(early_write);
      env.axi[1].push(early_read);
    end
  join
  release_cycle = env.apb.release_cycle;
  while (!first_write.done) @(env.clock.tick);
  stk_tb_log::info($sformatf(
                   "APB write presented at the release completed %0d cycles after rst_ni rose",
                   first_write.cycle - release_cycle
                   ));
  if (first_write.cycle != release_cycle + 2)
    stk_tb_log::error($sformatf(
                      "reset_apb_mid: the write of the first cycle after reset completed %0d cycles after rst_ni rose, expected 2",
                      first_write.cycle - release_cycle
                      ));
  if (first_write.slverr)
    stk_tb_log::error("reset_apb_mid: PSLVERR on the write of the first cycle after reset");
  if (env.irq !== 1'b0) stk_tb_log::error("reset_apb_mid: irq_o high after reset");
  env.apb.expect_read(REG_IRQ_ENABLE, 32'h1FF, 32'h1FF,
                      "IRQ_ENABLE written in the first cycle after reset");
  for (int t = 0; t < NUM_TENANTS; t++)
    env.apb.expect_read(REG_QUANTUM + 4 * t, 1, 32'hFF, "QUANTUM shadow after reset");
  env.apb.expect_read(REG_STATUS, 0, INIT_BITS | (1 << ST_TIMING_PENDING), "STATUS after reset");
  env.apb.expect_read(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after reset");

  env.bring_up();
  wait_done(early_write);
  wait_done(early_read);
  expect_rresp(early_read, RESP_OKAY, "read presented from the first cycle after reset");
  for (int i = 0; i < 256; i += 16) begin
    stk_tb_axi_txn txn;
    txn = make(2, 0, 0, env.setup.tenant[0].base_line + i, 15);
    run_txn(txn);
    expect_rresp(txn, RESP_OKAY, "read of data written before the reset");
  end
  run_traffic(txns / 4);
  env.quiesce();
endtask

// ---- Accesses in the first cycles after reset ------------------------------------
// Each reset falls with traffic in flight on every port. An APB access starts
// between three cycles before rst_ni rises and two cycles after it. One that
// starts before the block leaves reset, two cycles after the rise, must be
// held and complete exactly then, and a later one must see no wait state. An
// AR and an AW with its data are presented from the first cycle after the
// rise and must be taken no later than the STATUS read that first shows
// INIT_DONE. A one-cycle reset with every R and B stalled and irq_o high
// follows. irq_o must be low in reset, and the registers at their reset
// values after it.

task access_at_release(int start, bit write, bit [31:0] value, int unsigned cycles,
                       longint unsigned write_line, output stk_tb_apb_op op,
                       output stk_tb_axi_txn early_write, output stk_tb_axi_txn early_read);
  env.apb_in_reset = (start < 0);
  fork
    env.reset(cycles, 0);
    begin
      env.clock.wait_cycles(cycles + start);
      op = new();
      op.write = write;
      op.addr = write ? REG_IRQ_ENABLE : REG_ID;
      op.wdata = value;
      env.apb.queue.push_back(op);
    end
    begin
      env.clock.wait_cycles(cycles);
      early_write = make(0, 1, 0, write_line);
      early_read  = make(1, 0, 0, env.setup.tenant[0].base_line + 3);
      env.axi[0].push(early_write);
      env.axi[1].push(early_read);
    end
  join
  while (!op.done) @(env.clock.tick);
  env.apb_in_reset = 0;
endtask

task reset_first_cycle();
  stk_tb_apb_op  op;
  stk_tb_axi_txn early_write;
  stk_tb_axi_txn early_read;
  longint        release_cycle;
  longint        expected;
  bit            stalled;
  string         what;

  env.bring_up();
  fill(0, 0, 64);
  env.quiesce();
  foreach (env.traffic[p]) begin
    env.traffic[p].tenants = '{1, 2, 3};
    env.traffic[p].region_lines = 512;
  end

  // APB start swept across the release
  for (int i = 0; i < 12; i++) begin
    int        start;
    bit        write;
    bit [31:0] value;
    start = i / 2 - 3;
    write = i % 2;
    value = 32'h100 | 32'(i);
    what  = $sformatf("APB %s starting %0d cycles after rst_ni rose", write ? "write" : "read",
                      start);
    set_backpressure(80, 10);
    foreach (env.axi[p]) env.start_traffic(p, 100000);
    env.clock.wait_cycles(200 + rng.below(400));
    for (int p = 0; p < 2; p++) begin
      env.axi[p].aw_gap_percent = 0;
      env.axi[p].ar_gap_percent = 0;
      env.axi[p].w_gap_percent  = 0;
    end
    access_at_release(start, write, value, 3 + rng.below(8),
                      env.setup.tenant[0].base_line + 1000 + i, op, early_write, early_read);
    release_cycle = env.apb.release_cycle;
    expected = release_cycle + start + 1;
    if (expected < release_cycle + 2) expected = release_cycle + 2;
    stk_tb_log::info($sformatf("%s: completed %0d cycles after the rise, expected %0d", what,
                               op.cycle - release_cycle, expected - release_cycle));
    if (op.cycle != expected) stk_tb_log::error($sformatf(
        "%s: completed at cycle %0d, %0d after the rise, expected %0d", what, op.cycle,
        op.cycle - release_cycle, expected - release_cycle));
    if (op.slverr) stk_tb_log::error({what, ": PSLVERR"});
    if (!write && op.rdata != ID_VALUE)
      stk_tb_log::error($sformatf("%s: ID read 0x%08h", what, op.rdata));
    if (write)
      env.apb.expect_read(REG_IRQ_ENABLE, value, 32'h1FF, {what, ", IRQ_ENABLE"});
    env.apb.expect_read(REG_IRQ_STATUS, 0, '1, {what, ", IRQ_STATUS"});
    env.apb.expect_read(REG_STATUS, 0, INIT_BITS | (1 << ST_TIMING_PENDING), {what, ", STATUS"});

    env.bring_up();
    wait_done(early_write);
    wait_done(early_read);
    expect_rresp(early_read, RESP_OKAY, "read presented from the first cycle after reset");
    if (early_read.t_addr > env.init_done_cycle || early_write.t_addr > env.init_done_cycle)
      stk_tb_log::error($sformatf(
          "%s: AR taken at cycle %0d and AW at %0d, STATUS showed INIT_DONE at %0d", what,
          early_read.t_addr, early_write.t_addr, env.init_done_cycle));
  end
  env.drain("sweep");
  env.quiesce();

  // one-cycle reset with every response stalled and irq_o high
  env.apb.write(REG_IRQ_ENABLE, 1 << IRQ_PHY_ERROR);
  foreach (env.axi[p]) env.start_traffic(p, 100000);
  env.clock.wait_cycles(300);
  set_backpressure(0, 10);
  stalled = 0;
  for (int i = 0; i < 2000 && !stalled; i++) begin
    bit r_held;
    bit b_held;
    r_held = 0;
    b_held = 0;
    foreach (env.axi[p]) begin
      r_held |= env.axi[p].r_stalled;
      b_held |= env.axi[p].b_stalled;
    end
    stalled = r_held && b_held;
    @(env.clock.tick);
  end
  if (!stalled) stk_tb_log::error("reset_first_cycle: no R and B held before the short reset");
  env.phy.chan[2].spurious_next = 1;
  for (int i = 0; i < 200 && env.irq !== 1'b1; i++) @(env.clock.tick);
  if (env.irq !== 1'b1) stk_tb_log::error("reset_first_cycle: irq_o low after a spurious read-valid");
  env.irq_in_reset_checked = 1;
  stk_tb_log::info("one-cycle reset with R and B stalled and irq_o high");
  env.reset(1, 0);
  env.irq_in_reset_checked = 0;
  set_backpressure(100, 0);
  env.clock.wait_cycles(2);
  if (env.irq !== 1'b0) stk_tb_log::error("reset_first_cycle: irq_o high after the short reset");
  env.apb.expect_read(REG_IRQ_STATUS, 0, '1, "IRQ_STATUS after the short reset");
  env.apb.expect_read(REG_IRQ_ENABLE, 0, '1, "IRQ_ENABLE after the short reset");
  env.apb.expect_read(REG_PHY_ERROR, 0, '1, "PHY_ERROR after the short reset");
  env.apb.expect_read(REG_STATUS, 0, INIT_BITS | (1 << ST_TIMING_PENDING),
                      "STATUS after the short reset");
  env.bring_up();
  for (int i = 0; i < 64; i += 16) begin
    stk_tb_axi_txn txn;
    txn = make(2, 0, 0, env.setup.tenant[0].base_line + i, 15);
    run_txn(txn);
    expect_rresp(txn, RESP_OKAY, "read of data written before the short reset");
  end
  run_traffic(txns / 4);
  env.quiesce();
endtask
