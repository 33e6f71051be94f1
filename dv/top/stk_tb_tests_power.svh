// ============================================================================
// stk_tb_tests_power.svh
// Power-down and self-refresh entry and exit
// ============================================================================

// Included in the body of stk_tb_tests. The PHY model checks the state and
// spacing rules of PDE, PDX, SRE and SRX and the refresh interval throughout.

// ---- Helpers -------------------------------------------------------------------

// Polls POWER_STATUS until the masked bits equal the expected value
task wait_power(bit [7:0] expected, bit [7:0] mask, int unsigned polls, string what);
  bit [31:0] value;
  for (int i = 0; i < int'(polls); i++) begin
    env.apb.read(REG_POWER_STATUS, value);
    if ((value[7:0] & mask) == expected) return;
  end
  stk_tb_log::error(
      $sformatf(
      "%s: POWER_STATUS 0x%02h, expected 0x%02h under mask 0x%02h", what, value[7:0], expected, mask
      ));
endtask

function bit all_channels_in(stk_tb_phy_chan::power_e state);
  foreach (env.phy.chan[c]) if (env.phy.chan[c].power != state) return 0;
  return 1;
endfunction

task wait_channel_in(int unsigned channel, stk_tb_phy_chan::power_e state, int unsigned limit,
                     string what);
  for (int i = 0; i < int'(limit); i++) begin
    if (env.phy.chan[channel].power == state) return;
    @(env.clock.tick);
  end
  stk_tb_log::error($sformatf(
                    "%s: ch%0d not in %s within %0d cycles", what, channel, state.name(), limit));
endtask

function stk_tb_axi_txn power_txn(int unsigned port, int unsigned channel);
  return make(
      port,
      rng.chance(
          30
      ),
      0,
      line_at(
          0, channel, rng.below(4), rng.below(4), rng.below(16), rng.below(13)
      ),
      rng.below(
          4)
  );
endfunction

function void report_power(string what);
  foreach (env.phy.chan[c]) begin
    stk_tb_log::info($sformatf(
                     "%s ch%0d: PDE %0d, PDX %0d, SRE %0d, SRX %0d, REFAB %0d, REFPB %0d",
                     what,
                     c,
                     env.phy.chan[c].count_pde,
                     env.phy.chan[c].count_pdx,
                     env.phy.chan[c].count_sre,
                     env.phy.chan[c].count_srx,
                     env.phy.chan[c].count_refab,
                     env.phy.chan[c].count_refpb
                     ));
  end
endfunction

// ---- Power-down --------------------------------------------------------------------

task pwr_down();
  int unsigned pd_idle;
  env.setup.postpone_max = 2;
  env.bring_up();
  pd_idle = 32;
  env.start_window();
  env.apb.write(REG_PD_IDLE, pd_idle);
  env.apb.write(REG_POWER_CTRL, 32'h1);

  // idle: every channel enters, and leaves only to refresh
  wait_power(8'h0F, 8'hFF, 2000, "power-down when idle");
  env.clock.wait_cycles(4 * env.setup.timing[T_REFI] / SLOTS);
  foreach (env.phy.chan[c]) begin
    if (env.phy.chan[c].count_pde == 0) env.phy.chan[c].fail("no PDE while idle with PD_EN");
    if (env.phy.chan[c].count_refab + env.phy.chan[c].count_refpb == 0)
      env.phy.chan[c].fail("no refresh over four T_REFI in power-down");
  end
  report_power("pwr_down idle");

  // requests arriving around the idle limit, so some meet the entry
  foreach (env.axi[p]) begin
    env.axi[p].aw_gap_percent = 0;
    env.axi[p].ar_gap_percent = 0;
  end
  for (int i = 0; i < int'(txns) / 4; i++) begin
    run_txn(power_txn(i % 4, (i / 4) % 4));
    env.clock.wait_cycles(i % (pd_idle + 24));
  end

  // requests arriving right after PDE, and a second one during the exit
  for (int i = 0; i < int'(txns) / 8; i++) begin
    stk_tb_axi_txn first;
    stk_tb_axi_txn second;
    int unsigned   channel;
    channel = i % 4;
    wait_channel_in(channel, stk_tb_phy_chan::PW_DOWN, 4 * pd_idle + 400, "pwr_down exit sweep");
    env.clock.wait_cycles(rng.below(4));
    first = power_txn(0, channel);
    env.axi[0].push(first);
    env.clock.wait_cycles(1 + rng.below(env.setup.timing[T_XP] / SLOTS + 3));
    second = power_txn(1, channel);
    env.axi[1].push(second);
    wait_done(first);
    wait_done(second);
  end

  // bursty random traffic with idle gaps
  foreach (env.traffic[p]) begin
    env.traffic[p].region_lines = 512;
    env.traffic[p].partial_percent = 20;
  end
  for (int burst = 0; burst < 12; burst++) begin
    foreach (env.axi[p]) env.start_traffic(p, 1 + rng.below(6));
    env.drain("pwr_down burst");
    env.clock.wait_cycles(rng.below(3 * pd_idle));
  end
  report_power("pwr_down");
  env.apb.write(REG_POWER_CTRL, 32'h0);
  env.quiesce();
endtask

// ---- Self-refresh ------------------------------------------------------------------

task pwr_self();
  int unsigned sr_idle;
  int unsigned xs_cycles;
  env.setup.postpone_max = 2;
  env.bring_up();
  fill(0, 0, 256);
  env.quiesce();
  sr_idle   = 600;
  xs_cycles = env.setup.timing[T_XS] / SLOTS + 4;
  env.start_window();
  env.apb.write(REG_PD_IDLE, 16);
  env.apb.write(REG_SR_IDLE, sr_idle);
  env.apb.write(REG_POWER_CTRL, 32'h3);

  // idle: every channel ends in self-refresh and stays there
  wait_power(8'hF0, 8'hF0, 4000, "self-refresh when idle");
  if (!all_channels_in(stk_tb_phy_chan::PW_SELF))
    stk_tb_log::error("pwr_self: POWER_STATUS shows self-refresh but the PHY model does not");
  env.clock.wait_cycles(10 * env.setup.timing[T_REFI] / SLOTS);
  if (!all_channels_in(stk_tb_phy_chan::PW_SELF))
    stk_tb_log::error("pwr_self: a channel left self-refresh with no request");
  report_power("pwr_self idle");

  // requests arriving around the self-refresh idle limit
  foreach (env.axi[p]) begin
    env.axi[p].aw_gap_percent = 0;
    env.axi[p].ar_gap_percent = 0;
  end
  for (int i = 0; i < 12; i++) begin
    run_txn(power_txn(i % 4, i % 4));
    env.clock.wait_cycles(sr_idle - 12 + 4 * i);
  end

  // a request right after SRE, and another during the exit
  for (int i = 0; i < 8; i++) begin
    stk_tb_axi_txn first;
    stk_tb_axi_txn second;
    int unsigned   channel;
    channel = i % 4;
    wait_channel_in(channel, stk_tb_phy_chan::PW_SELF, 4 * sr_idle + 2000, "pwr_self exit sweep");
    env.clock.wait_cycles(rng.below(4));
    first = power_txn(0, channel);
    env.axi[0].push(first);
    env.clock.wait_cycles(1 + rng.below(xs_cycles));
    second = power_txn(1, channel);
    env.axi[1].push(second);
    wait_done(first);
    wait_done(second);
  end

  // data kept across self-refresh
  for (int i = 0; i < 256; i += 16) begin
    stk_tb_axi_txn txn;
    txn = make(2, 0, 0, env.setup.tenant[0].base_line + i, 15);
    run_txn(txn);
    expect_rresp(txn, RESP_OKAY, "read after self-refresh");
  end

  // software request, held while set
  env.apb.write(REG_POWER_CTRL, 32'h4);
  wait_power(8'hF0, 8'hF0, 4000, "self-refresh on SR_REQ");
  env.clock.wait_cycles(3 * env.setup.timing[T_REFI] / SLOTS);
  if (!all_channels_in(stk_tb_phy_chan::PW_SELF))
    stk_tb_log::error("pwr_self: a channel left self-refresh while SR_REQ was set");
  env.apb.write(REG_POWER_CTRL, 32'h0);
  wait_power(8'h00, 8'hFF, 2000, "exit after SR_REQ cleared");
  run_traffic(txns / 4);
  report_power("pwr_self");
  env.quiesce();
endtask
