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
// Only a timing value of zero is refused, so T_REFI may be programmed below
// T_RFC_AB. A REFAB then cannot follow the last one sooner than T_RFC_AB, a
// credit is earned every T_REFI, and the owed count must pass POSTPONE_MAX + 1
// whatever the channel does. The PHY model records the owed count without
// failing on it, and still checks every command against the timing. The run
// expects REFRESH_OVERRUN set and irq_o high, no second rising edge while the
// owed count stays above the limit, and a working block after reset.

task refresh_overrun();
  bit     [31:0] value;
  longint        start;
  longint        seen;
  longint        lowest;
  int unsigned   passed;
  env.setup.timing[T_REFI] = 256;
  env.setup.postpone_max = 1;
  env.setup.refresh_per_bank = 0;
  foreach (env.phy.chan[c]) env.phy.chan[c].overrun_expected = 1;
  env.bring_up();
  env.apb.write(REG_IRQ_ENABLE, 1 << IRQ_REFRESH_OVERRUN);
  env.apb.expect_read(REG_IRQ_STATUS, 0, 1 << IRQ_REFRESH_OVERRUN,
                      "IRQ_STATUS.REFRESH_OVERRUN before the owed count can pass the limit");

  flood_on = 1;
  row_flood(0, line_at(0, 0, 1, 1, 0, 0));
  row_flood(1, line_at(0, 0, 1, 1, 0, 0));

  start = env.clock.cycle;
  seen  = -1;
  while (env.clock.cycle - start < 4000) begin
    env.apb.read_at(REG_IRQ_STATUS, value, seen);
    if (value[IRQ_REFRESH_OVERRUN]) break;
    seen = -1;
  end
  // The interrupt is shared, so one channel past the limit is enough
  passed = 0;
  foreach (env.phy.chan[c]) begin
    stk_tb_log::info($sformatf(
                     "refresh_overrun ch%0d: PHY model owed up to %0d with POSTPONE_MAX %0d",
                     c,
                     env.phy.chan[c].owed_peak,
                     env.setup.postpone_max
                     ));
    if (env.phy.chan[c].owed_peak > env.setup.postpone_max + 1) passed++;
  end
  if (passed == 0)
    stk_tb_log::error("refresh_overrun: no owed count passed the limit, no overrun to report");
  if (seen < 0) begin
    stk_tb_log::error("refresh_overrun: IRQ_STATUS.REFRESH_OVERRUN not set within 4000 cycles");
  end else begin
    stk_tb_log::info($sformatf(
                     "refresh_overrun: REFRESH_OVERRUN seen at cycle %0d, %0d cycles after init",
                     seen,
                     seen - env.init_done_cycle
                     ));
    env.clock.wait_cycles(2);
    if (env.irq !== 1'b1) stk_tb_log::error("refresh_overrun: irq_o low with REFRESH_OVERRUN set");

    // The owed count only grows here, so a cleared bit stays clear
    env.apb.write(REG_IRQ_STATUS, 1 << IRQ_REFRESH_OVERRUN);
    foreach (env.phy.chan[c]) env.phy.chan[c].owed_floor = longint'(1) << 40;
    env.clock.wait_cycles(1500);
    lowest = longint'(1) << 40;
    foreach (env.phy.chan[c])
    if (env.phy.chan[c].owed_floor < lowest) lowest = env.phy.chan[c].owed_floor;
    env.apb.read(REG_IRQ_STATUS, value);
    if (lowest > env.setup.postpone_max + 1 && value[IRQ_REFRESH_OVERRUN])
      stk_tb_log::error($sformatf(
                        "refresh_overrun: REFRESH_OVERRUN set again while every owed count stayed at %0d or more",
                        lowest
                        ));
    else if (lowest <= env.setup.postpone_max + 1)
      stk_tb_log::info($sformatf(
                       "refresh_overrun: owed fell to %0d after the clear, the single-edge check is not made",
                       lowest
                       ));
  end

  // Refresh past its bound keeps the banks of the flooded channel busy, so
  // the flood cannot drain (interface specification, section 8.3). Reset
  // recovers the block, and traffic at the reference interval must then run.
  flood_on = 0;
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
