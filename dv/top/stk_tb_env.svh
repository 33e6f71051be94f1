// ============================================================================
// stk_tb_env.svh
// Testbench environment, cycle engine and bring-up
// ============================================================================

class stk_tb_env;
  stk_tb_clock      clock;
  stk_tb_rng        rng;
  stk_tb_setup      setup;
  stk_tb_map        map;
  stk_tb_stats      stats;
  stk_tb_sb         sb;
  stk_tb_phy_stack  phy;
  stk_tb_axi_master axi               [4];
  stk_tb_apb        apb;
  stk_tb_traffic    traffic           [4];
  int unsigned      traffic_left      [4];
  int unsigned      traffic_depth;

  bit               reset_asserted;
  bit               ports_known_open;
  longint           first_ready_cycle;
  longint           watchdog_limit;
  longint           max_cycles;
  logic             irq;
  longint           init_done_cycle;
  longint           status_clear_cycle;
  bit               counter_check;
  bit               apb_in_reset;
  bit               irq_in_reset_checked;

  function new(longint unsigned seed);
    clock = new();
    rng   = new(seed);
    setup = new();
    map   = new(setup);
    stats = new();
    sb    = new(map, stats);
    phy   = new(setup, rng);
    apb   = new(clock);
    foreach (axi[p]) begin
      axi[p] = new(p, rng.seed_for(p), sb);
      traffic[p] = new();
      traffic_left[p] = 0;
    end
    traffic_depth = 6;
    reset_asserted = 1;
    first_ready_cycle = -1;
    status_clear_cycle = -1;
    watchdog_limit = 20000;
    max_cycles = 400000;
    counter_check = !$test$plusargs("no_counter_check");
    apb_in_reset = 0;
    irq_in_reset_checked = 0;
    clear_prev_counts();
  endfunction

  function void clear_prev_counts();
    foreach (prev_rd_lines[t]) begin
      prev_rd_lines[t] = 0;
      prev_wr_lines[t] = 0;
      foreach (prev_hist[t][b]) prev_hist[t][b] = 0;
    end
  endfunction

  // ---- Cycle engine --------------------------------------------------------------
  // drive() runs at the falling edge and sample() a quarter cycle later, so
  // sample() sees exactly what the rising edge will take.

  function void drive(longint cycle, output logic rst_n, output stk_axi_req_t axi_req[4],
                      output stk_apb_req_t apb_req, output stk_phy_rdata_t rdata[4],
                      output logic init_done, output logic init_error);
    stk_tb_log::cycle = cycle;
    clock.cycle = cycle;
    rst_n = !reset_asserted;
    foreach (axi[p]) begin
      while (traffic_left[p] > 0 && axi[p].queued() < traffic_depth) begin
        axi[p].push(traffic[p].make(p, map, axi[p].rng));
        traffic_left[p]--;
      end
      if (reset_asserted) axi_req[p] = '0;
      else axi[p].drive(cycle, axi_req[p]);
    end
    // With apb_in_reset set, an access may start while rst_ni is low and
    // must be held with PREADY low until the block leaves reset.
    if (reset_asserted) begin
      apb.release_cycle = cycle + 1;
      if (apb_in_reset) apb.drive(apb_req);
      else apb_req = '0;
    end else begin
      apb.drive(apb_req);
    end
    phy.drive(cycle, rdata, init_done, init_error);
  endfunction

  function void sample (longint cycle, stk_axi_rsp_t axi_rsp[4], stk_apb_rsp_t apb_rsp,
                        logic irq_value, stk_phy_cmd_t cmd[4], stk_phy_wdata_t wdata[4],
                        logic init_req);
    irq = irq_value;
    foreach (axi[p]) begin
      bit any_ready;
      any_ready = axi_rsp[p].aw_ready || axi_rsp[p].w_ready || axi_rsp[p].ar_ready;
      if (reset_asserted) begin
        if (any_ready) stk_tb_log::error($sformatf("port %0d: ready high during reset", p));
        if (axi_rsp[p].b_valid || axi_rsp[p].r_valid) begin
          stk_tb_log::error($sformatf("port %0d: response valid during reset", p));
        end
      end else begin
        if (any_ready && !ports_known_open && first_ready_cycle < 0) first_ready_cycle = cycle;
        axi[p].sample(cycle, axi_rsp[p]);
      end
    end
    apb.check_bus(cycle, reset_asserted, apb_rsp);
    if (!reset_asserted || apb_in_reset) apb.sample(cycle, apb_rsp);
    if (reset_asserted && irq_in_reset_checked && irq_value !== 1'b0)
      stk_tb_log::error("irq_o not low during reset");
    phy.sample(cycle, reset_asserted, cmd, wdata, init_req);
    foreach (phy.chan[c]) begin
      while (phy.chan[c].dropped.size() != 0) sb.phy_dropped(phy.chan[c].dropped.pop_front());
    end
    sb.end_cycle(cycle);
    watchdog(cycle);
    ->clock.tick;
  endfunction

  // ---- Watchdog ------------------------------------------------------------------

  function void watchdog(longint cycle);
    longint last;
    int unsigned pending;
    if (cycle > max_cycles) begin
      stk_tb_log::error($sformatf("test ran past its limit of %0d cycles", max_cycles));
      report_pending();
      $fatal(1, "FAIL: cycle limit");
    end
    last = 0;
    pending = 0;
    foreach (axi[p]) begin
      pending += axi[p].outstanding();
      if (axi[p].last_progress > last) last = axi[p].last_progress;
    end
    if (pending != 0 && !reset_asserted && cycle - last > watchdog_limit) begin
      stk_tb_log::error($sformatf(
                        "hang: no AXI transfer for %0d cycles with %0d transactions outstanding",
                        watchdog_limit,
                        pending
                        ));
      report_pending();
      $fatal(1, "FAIL: watchdog");
    end
  endfunction

  function void report_pending();
    foreach (axi[p]) begin
      if (axi[p].outstanding() != 0) $display("ERROR   port %0d:%s", p, axi[p].pending_text());
    end
    foreach (phy.chan[c]) begin
      $display("INFO    ch%0d: %0d reads and %0d writes in the PHY pipes", c,
               phy.chan[c].read_queue.size(), phy.chan[c].write_queue.size());
    end
  endfunction

  function void touch_progress();
    foreach (axi[p]) axi[p].last_progress = clock.cycle;
  endfunction

  // ---- Status observation --------------------------------------------------------

  function void note_status(longint cycle, bit [31:0] status);
    if (!status[ST_INIT_DONE] && first_ready_cycle >= 0 && first_ready_cycle <= cycle) begin
      stk_tb_log::error($sformatf(
                        "AXI ready at cycle %0d before STATUS.INIT_DONE (still clear at %0d)",
                        first_ready_cycle,
                        cycle
                        ));
      first_ready_cycle = -1;
    end
  endfunction

  // ---- Reset ---------------------------------------------------------------------

  // settle is the wait after the release. The first-cycle checks use 0.
  task reset(int unsigned cycles, int unsigned settle = 8);
    reset_asserted = 1;
    ports_known_open = 0;
    first_ready_cycle = -1;
    foreach (axi[p]) begin
      axi[p].host_reset();
      traffic_left[p] = 0;
    end
    apb.host_reset();
    phy.host_reset();
    sb.host_reset();
    clear_prev_counts();
    clock.wait_cycles(cycles);
    reset_asserted = 0;
    touch_progress();
    clock.wait_cycles(settle);
  endtask

  // ---- Bring-up ------------------------------------------------------------------

  task program_registers();
    bit [31:0] value;
    longint    cycle;
    apb.expect_read(REG_ID, ID_VALUE, '1, "ID");
    apb.expect_read(REG_CONFIG, 32'h0000_0844, 32'h0000_0FFF, "CONFIG");

    for (int i = 0; i < NUM_TIMING; i++) apb.write(REG_TIMING + 4 * i, setup.timing[i]);
    apb.write(REG_COMMIT, 32'h1);
    apb.write(REG_LATENCY, setup.latency_reg());
    apb.write(REG_REFRESH, setup.refresh_reg());
    apb.write(REG_IDLE_CLOSE, setup.idle_close);

    program_map();

    for (int t = 0; t < NUM_TENANTS; t++) apb.write(REG_QUANTUM + 4 * t, setup.quantum[t]);
    apb.write(REG_COMMIT, 32'h2);

    apb.write(REG_INIT_LEN, setup.init_len);
    apb.write(REG_INIT_TIMEOUT, setup.train_timeout);
    for (int i = 0; i < int'(setup.init_len); i++)
      apb.write(REG_INIT_ENTRY + 4 * i, setup.init_entry[i]);
    apb.write(REG_IRQ_ENABLE, 32'h73);
    apb.read_at(REG_STATUS, value, cycle);
    note_status(cycle, value);
  endtask

  task program_map();
    apb.write(REG_MAP_COLUMN, {
              16'd0,
              4'(setup.col_sel[3]),
              4'(setup.col_sel[2]),
              4'(setup.col_sel[1]),
              4'(setup.col_sel[0])
              });
    apb.write(REG_MAP_CHANNEL, {24'd0, 4'(setup.channel_sel[1]), 4'(setup.channel_sel[0])});
    apb.write(REG_MAP_BG, {24'd0, 4'(setup.bank_group_sel[1]), 4'(setup.bank_group_sel[0])});
    apb.write(REG_MAP_BANK, {24'd0, 4'(setup.bank_sel[1]), 4'(setup.bank_sel[0])});
    apb.write(REG_MAP_CTRL, setup.xor_en);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      int unsigned base;
      longint unsigned byte_address;
      base = 'h20 * t;
      byte_address = setup.tenant[t].base_byte();
      apb.write(base + REG_WIN_CTRL, 0);
      apb.write(base + REG_WIN_SIZE, 0);
      apb.write(base + REG_WIN_BASE_LO, byte_address[31:0]);
      apb.write(base + REG_WIN_BASE_HI, byte_address[39:32]);
      apb.write(base + REG_WIN_SIZE, setup.tenant[t].log2);
      apb.write(base + REG_CONFINE, setup.confine_reg(t));
      apb.write(base + REG_ROW_BASE, setup.tenant[t].row_base);
      apb.write(base + REG_WIN_CTRL, setup.tenant[t].enable);
    end
    for (int p = 0; p < 4; p++) begin
      apb.write(REG_PORT_CFG + 4 * p, {
                23'd0, setup.port_from_user[p], 5'd0, 3'(setup.port_tenant[p])});
    end
  endtask

  // status_clear_cycle is the cycle of the value that showed the bit clear
  task wait_status_clear(int unsigned bit_index, int unsigned limit, string what);
    bit [31:0] value;
    longint    cycle;
    for (int i = 0; i < int'(limit); i++) begin
      apb.read_at(REG_STATUS, value, cycle);
      if (!value[bit_index]) begin
        status_clear_cycle = cycle;
        return;
      end
    end
    status_clear_cycle = clock.cycle;
    stk_tb_log::error($sformatf(
                      "%s: STATUS bit %0d still set after %0d polls", what, bit_index, limit));
  endtask

  // Starts init and polls STATUS back to back, so INIT_DONE is seen within
  // two cycles of being set.
  task start_init(bit expect_fail = 0);
    bit [31:0] value;
    longint    cycle;
    longint    previous;
    apb.write(REG_CTRL, 32'h1);
    previous = clock.cycle;
    for (int i = 0; i < 20000; i++) begin
      apb.read_at(REG_STATUS, value, cycle);
      note_status(cycle, value);
      if (value[ST_INIT_FAIL]) begin
        if (!expect_fail) stk_tb_log::error("STATUS.INIT_FAIL during bring-up");
        return;
      end
      if (value[ST_INIT_DONE]) begin
        if (expect_fail) stk_tb_log::error("STATUS.INIT_DONE although training was to fail");
        if (value[ST_MAP_CONFLICT]) stk_tb_log::error("STATUS.MAP_CONFLICT set after bring-up");
        init_done_cycle  = cycle;
        ports_known_open = 1;
        foreach (phy.chan[c]) phy.chan[c].start_refresh(previous, cycle);
        touch_progress();
        stk_tb_log::info($sformatf("init done, seen at cycle %0d", cycle));
        return;
      end
      previous = cycle;
    end
    stk_tb_log::error("bring-up: STATUS.INIT_DONE never set");
    $fatal(1, "FAIL: bring-up");
  endtask

  // The timing commit written before init is checked once the channels run.
  task bring_up();
    program_registers();
    start_init();
    wait_status_clear(ST_TIMING_PENDING, 200, "timing commit written before init");
  endtask

  // ---- Traffic helpers ---------------------------------------------------------

  function void start_traffic(int unsigned port, int unsigned count);
    traffic_left[port] = count;
  endfunction

  function int unsigned outstanding();
    int unsigned count;
    count = 0;
    foreach (axi[p]) count += axi[p].outstanding() + traffic_left[p];
    return count;
  endfunction

  task drain(string what);
    while (outstanding() != 0) @(clock.tick);
    stk_tb_log::debug({what, " drained"});
  endtask

  // Waits for every response and for STATUS.IDLE, then marks a quiet point.
  task quiesce();
    bit [31:0] value;
    drain("quiesce");
    for (int i = 0; i < 2000; i++) begin
      apb.read(REG_STATUS, value);
      if (value[ST_IDLE]) break;
      if (i == 1999) stk_tb_log::error("STATUS.IDLE never set with no request outstanding");
    end
    clock.wait_cycles(64);
    sb.quiet_point();
  endtask

  // ---- End of test -----------------------------------------------------------------
  // Every line with a settled value must sit in its cell, mapped by the
  // reference map and decoded by the reference code.

  function void backdoor_check();
    int unsigned checked;
    int unsigned failed;
    checked = 0;
    failed  = 0;
    foreach (sb.lines[index]) begin
      stk_tb_lstate state;
      stk_word_t    word;
      state = sb.lines[index];
      if (state.writes.size() != 0 || state.base_poison || state.base_unknown) continue;
      if (state.base_known == '0) continue;
      word = phy.chan[state.channel].stored(state.key);
      checked++;
      if (!stk_tb_rs::is_codeword(word)) begin
        failed++;
        if (failed <= 5)
          stk_tb_log::error($sformatf(
                            "backdoor: line 0x%0h (ch%0d key 0x%0h) is not a codeword in the stack",
                            state.line,
                            state.channel,
                            state.key
                            ));
        continue;
      end
      for (int lane = 0; lane < STRB_W; lane++) begin
        if (state.base_known[lane] && word[lane*8+:8] != state.base_data[lane*8+:8]) begin
          failed++;
          if (failed <= 5)
            stk_tb_log::error($sformatf(
                              "backdoor: line 0x%0h byte %0d is 0x%02h in ch%0d key 0x%0h, model has 0x%02h",
                              state.line,
                              lane,
                              word[lane*8+:8],
                              state.channel,
                              state.key,
                              state.base_data[lane*8+:8]
                              ));
          break;
        end
      end
    end
    stk_tb_log::info($sformatf("backdoor: %0d settled lines compared with the stack", checked));
  endfunction

  // ---- Tenant counters and histograms --------------------------------------------
  // Line counts must equal the scoreboard's exactly. The histograms are
  // compared under a constant offset of -1, 0 or +1 cycle, because the
  // specification does not name the edge at which a beat counts, and with
  // and without reads that lay wholly outside their window. The matching
  // variant is printed.

  // Counts taken before a CLEAR, added to the final snapshot
  longint prev_rd_lines[NUM_TENANTS];
  longint prev_wr_lines[NUM_TENANTS];
  longint prev_hist    [NUM_TENANTS] [HIST_BINS];

  task read_counters(bit clear, output longint rd_lines[NUM_TENANTS],
                     output longint wr_lines[NUM_TENANTS],
                     output longint hist[NUM_TENANTS][HIST_BINS]);
    bit [31:0] value;
    bit [31:0] high;
    apb.write(REG_CNT_CTRL, clear ? 32'h3 : 32'h1);
    for (int t = 0; t < NUM_TENANTS; t++) begin
      apb.read(REG_RD_LINES + 'h10 * t, value);
      apb.read(REG_RD_LINES + 'h10 * t + 4, high);
      rd_lines[t] = {high[15:0], value};
      apb.read(REG_RD_LINES + 'h10 * t + 8, value);
      apb.read(REG_RD_LINES + 'h10 * t + 12, high);
      wr_lines[t] = {high[15:0], value};
      for (int b = 0; b < HIST_BINS; b++) begin
        apb.read(REG_HIST + 'h40 * t + 4 * b, value);
        hist[t][b] = value;
      end
    end
  endtask

  task check_counters(string what);
    bit          [31:0] value;
    longint             rd_lines[  NUM_TENANTS];
    longint             wr_lines[  NUM_TENANTS];
    int unsigned        edges   [HIST_BINS - 1];
    longint             hist    [  NUM_TENANTS] [HIST_BINS];
    bit                 matched;
    string              variant;

    drain("counter check");
    read_counters(0, rd_lines, wr_lines, hist);
    foreach (hist[t, b]) hist[t][b] += prev_hist[t][b];
    foreach (rd_lines[t]) begin
      if (rd_lines[t] + prev_rd_lines[t] != sb.tenant_rd_lines[t])
        stk_tb_log::error($sformatf(
                          "%s: RD_LINES[%0d] is %0d, scoreboard admitted %0d",
                          what,
                          t,
                          rd_lines[t] + prev_rd_lines[t],
                          sb.tenant_rd_lines[t]
                          ));
      if (wr_lines[t] + prev_wr_lines[t] != sb.tenant_wr_lines[t])
        stk_tb_log::error($sformatf(
                          "%s: WR_LINES[%0d] is %0d, scoreboard admitted %0d",
                          what,
                          t,
                          wr_lines[t] + prev_wr_lines[t],
                          sb.tenant_wr_lines[t]
                          ));
    end
    foreach (edges[i]) begin
      apb.read(REG_HIST_EDGE + 4 * i, value);
      edges[i] = value[15:0];
    end

    matched = 0;
    variant = "";
    for (int with_outside = 1; with_outside >= 0 && !matched; with_outside--) begin
      for (int offset = 0; offset <= 2 && !matched; offset++) begin
        longint expected[NUM_TENANTS][HIST_BINS];
        int     shift;
        shift = (offset == 2) ? -1 : offset;
        foreach (expected[t, b]) expected[t][b] = 0;
        foreach (sb.lat_samples[i]) begin
          longint cycles;
          int unsigned bin;
          if (!with_outside && !sb.lat_samples[i].admitted) continue;
          cycles = sb.lat_samples[i].cycles + shift;
          if (cycles > 65535) cycles = 65535;
          bin = HIST_BINS - 1;
          for (int e = HIST_BINS - 2; e >= 0; e--) if (cycles <= longint'(edges[e])) bin = e;
          expected[sb.lat_samples[i].tenant][bin]++;
        end
        matched = 1;
        foreach (expected[t, b]) if (expected[t][b] != hist[t][b]) matched = 0;
        if (matched)
          variant = $sformatf(
              "offset %0d, %s reads wholly outside their window",
              shift,
              with_outside ? "with" : "without"
          );
        else if (with_outside == 1 && offset == 0) begin
          for (int t = 0; t < NUM_TENANTS; t++) begin
            for (int b = 0; b < HIST_BINS; b++) begin
              if (expected[t][b] != hist[t][b])
                stk_tb_log::info($sformatf(
                                 "%s: HIST[%0d][%0d] is %0d, scoreboard %0d",
                                 what,
                                 t,
                                 b,
                                 hist[t][b],
                                 expected[t][b]
                                 ));
            end
          end
        end
      end
    end
    if (!matched)
      stk_tb_log::error($sformatf(
                        "%s: latency histograms differ from the scoreboard's %0d samples",
                        what,
                        sb.lat_samples.size()
                        ));
    else
      stk_tb_log::info($sformatf(
                       "%s: counters and histograms of %0d reads match (%s)",
                       what,
                       sb.lat_samples.size(),
                       variant
                       ));
  endtask

  function void report_bus(string what);
    foreach (phy.chan[c]) begin
      longint span;
      span = clock.cycle - phy.chan[c].window_start;
      if (span <= 0) continue;
      $display(
          "INFO    %s ch%0d: data bus busy %5.1f%% over %0d cycles (RD %0d, WR %0d, ACT %0d, REFAB %0d, REFPB %0d, peak owed %0d)",
          what, c, 100.0 * phy.chan[c].busy_cycles / span, span, phy.chan[c].count_rd,
          phy.chan[c].count_wr, phy.chan[c].count_act, phy.chan[c].count_refab,
          phy.chan[c].count_refpb, phy.chan[c].owed_peak);
    end
  endfunction

  function real bus_utilization(int unsigned channel);
    longint span;
    span = clock.cycle - phy.chan[channel].window_start;
    if (span <= 0) return 0.0;
    return real'(phy.chan[channel].busy_cycles) / span;
  endfunction

  function void start_window();
    foreach (phy.chan[c]) phy.chan[c].start_window(clock.cycle);
    stats.clear();
  endfunction
endclass
