// ============================================================================
// stk_nat_tb_env.svh
// Native testbench environment, reset and bring-up
// ============================================================================

class stk_nat_tb_env;
  localparam int unsigned NUM_PORTS = 8;
  localparam int unsigned RESET_RELEASE_CYCLES = 2;

  stk_tb_clock        clock;
  stk_tb_rng          rng;
  stk_tb_setup        setup;
  stk_tb_map          map;
  stk_nat_tb_sb       sb;
  stk_nat_tb_counters counters;
  stk_tb_phy_stack    phy;
  stk_tb_apb          apb;
  stk_nat_tb_master   nat                [NUM_PORTS];
  stk_nat_tb_traffic  traffic            [NUM_PORTS];
  int unsigned        traffic_left       [NUM_PORTS];
  int unsigned        traffic_depth;

  // ---- Port configuration ----------------------------------------------------
  bit                 port_from_field    [NUM_PORTS];
  int unsigned        port_tenant        [NUM_PORTS];

  // ---- Reset and opening -------------------------------------------------------
  bit                 reset_asserted;
  longint             release_cycle;
  longint             status_clear_cycle;
  longint             init_done_cycle;
  longint             first_credit_cycle;
  bit                 ports_known_open;
  bit                 check_opening;

  longint             watchdog_limit;
  longint             max_cycles;
  logic               irq;
  bit                 counter_check;
  bit                 apb_in_reset;
  bit                 requests_in_reset;

  function new(longint unsigned seed);
    clock = new();
    rng   = new(seed);
    setup = new();
    map   = new(setup);
    sb    = new(map);
    phy   = new(setup, rng);
    apb   = new(clock);
    counters = new(apb);
    sb.counters = counters;
    foreach (nat[p]) begin
      nat[p]             = new(p, rng.seed_for(p), sb);
      traffic[p]         = new();
      traffic_left[p]    = 0;
      port_from_field[p] = (p % 2 == 0);
      port_tenant[p]     = p;
    end
    traffic_depth      = 8;
    reset_asserted     = 1;
    release_cycle      = 0;
    status_clear_cycle = -1;
    init_done_cycle    = -1;
    first_credit_cycle = -1;
    ports_known_open   = 0;
    check_opening      = 1;
    watchdog_limit     = 20000;
    max_cycles         = 400000;
    irq                = 0;
    counter_check      = !$test$plusargs("no_counter_check");
    apb_in_reset       = 0;
    requests_in_reset  = 0;
  endfunction

  // The block ignores the native request fields until it leaves reset, two
  // cycles after rst_ni rises.
  function bit live(longint cycle);
    return !reset_asserted && cycle >= release_cycle + RESET_RELEASE_CYCLES;
  endfunction

  // ---- Cycle engine --------------------------------------------------------------

  function void drive(longint cycle, output logic rst_n, output stk_nat_req_t nat_req[8],
                      input stk_nat_rsp_t rsp_now[8], output stk_apb_req_t apb_req,
                      output stk_phy_rdata_t rdata[4], output logic init_done,
                      output logic init_error);
    stk_tb_log::cycle = cycle;
    clock.cycle = cycle;
    rst_n = !reset_asserted;
    foreach (nat[p]) begin
      while (traffic_left[p] > 0 && nat[p].queued() < traffic_depth) begin
        nat[p].push(traffic[p].make(p, port_from_field[p], port_tenant[p], map, nat[p].rng));
        traffic_left[p]--;
      end
      nat[p].drive(cycle, live(cycle), rsp_now[p], nat_req[p]);
      if (reset_asserted) begin
        logic pulse;
        pulse = nat_req[p].rsp_credit;
        nat_req[p] = '0;
        nat_req[p].rsp_credit = pulse;
      end
      // Requests the block must ignore until it leaves reset
      if (requests_in_reset && !live(cycle)) begin
        nat_req[p].valid = 1;
        nat_req[p].write = rng.chance(50);
        nat_req[p].addr  = stk_line_addr_t'(setup.tenant[p % NUM_TENANTS].base_line + rng.below(64));
        nat_req[p].tag   = 8'(rng.next32());
      end
    end
    if (reset_asserted) begin
      apb.release_cycle = cycle + 1;
      if (apb_in_reset) apb.drive(apb_req);
      else apb_req = '0;
    end else begin
      apb.drive(apb_req);
    end
    phy.drive(cycle, rdata, init_done, init_error);
  endfunction

  function void sample (longint cycle, stk_nat_rsp_t nat_rsp[8], stk_apb_rsp_t apb_rsp,
                        logic irq_value, stk_phy_cmd_t cmd[4], stk_phy_wdata_t wdata[4],
                        logic init_req);
    int unsigned read_responses;
    irq = irq_value;
    read_responses = 0;
    foreach (nat[p]) begin
      bit any;
      any = nat_rsp[p].rd_credit || nat_rsp[p].wr_credit || nat_rsp[p].valid;
      if (!live(cycle)) begin
        if (any)
          stk_tb_log::error(
              $sformatf("port %0d: credit or response valid in reset or the two cycles after it", p
              ));
      end else begin
        if ((nat_rsp[p].rd_credit || nat_rsp[p].wr_credit) && first_credit_cycle < 0)
          first_credit_cycle = cycle;
        nat[p].sample(cycle, nat_rsp[p]);
        if (nat_rsp[p].valid && !nat_rsp[p].write) read_responses++;
      end
    end
    counters.note_cycle(read_responses);
    apb.check_bus(cycle, reset_asserted, apb_rsp);
    if (!reset_asserted || apb_in_reset) apb.sample(cycle, apb_rsp);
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
    longint      last;
    int unsigned pending;
    if (cycle > max_cycles) begin
      stk_tb_log::error($sformatf("test ran past its limit of %0d cycles", max_cycles));
      report_pending();
      $fatal(1, "FAIL: cycle limit");
    end
    last    = 0;
    pending = 0;
    foreach (nat[p]) begin
      pending += nat[p].outstanding();
      if (nat[p].last_progress > last) last = nat[p].last_progress;
    end
    if (pending != 0 && !reset_asserted && cycle - last > watchdog_limit) begin
      stk_tb_log::error($sformatf(
                        "hang: no native request or response for %0d cycles with %0d requests open",
                        watchdog_limit,
                        pending
                        ));
      report_pending();
      $fatal(1, "FAIL: watchdog");
    end
  endfunction

  function void report_pending();
    foreach (nat[p])
    if (nat[p].outstanding() != 0) $display("ERROR   port %0d:%s", p, nat[p].pending_text());
    foreach (phy.chan[c])
    $display(
        "INFO    ch%0d: %0d reads and %0d writes in the PHY pipes",
        c,
        phy.chan[c].read_queue.size(),
        phy.chan[c].write_queue.size()
    );
  endfunction

  function void touch_progress();
    foreach (nat[p]) nat[p].last_progress = clock.cycle;
  endfunction

  // ---- Reset ---------------------------------------------------------------------

  task reset(int unsigned cycles, int unsigned settle = 8);
    reset_asserted = 1;
    ports_known_open = 0;
    first_credit_cycle = -1;
    status_clear_cycle = -1;
    init_done_cycle = -1;
    foreach (nat[p]) begin
      nat[p].host_reset();
      traffic_left[p] = 0;
    end
    apb.host_reset();
    phy.host_reset();
    sb.host_reset();
    counters.host_reset();
    clock.wait_cycles(cycles);
    reset_asserted = 0;
    release_cycle  = clock.cycle + 1;
    // response credits scripted relative to the first cycle with rst_ni high
    foreach (nat[p]) begin
      foreach (nat[p].release_pulses[i])
      nat[p].script_pulse[release_cycle+nat[p].release_pulses[i]] = 1;
      nat[p].release_pulses.delete();
    end
    touch_progress();
    clock.wait_cycles(settle);
  endtask

  // ---- Bring-up ------------------------------------------------------------------

  function void note_status(longint cycle, bit [31:0] status);
    if (!status[ST_INIT_DONE] || status[ST_MAP_CONFLICT]) begin
      if (first_credit_cycle >= 0 && first_credit_cycle <= cycle)
        stk_tb_log::error($sformatf(
                          "native credit at cycle %0d while STATUS (0x%08h) at cycle %0d shows the port closed",
                          first_credit_cycle,
                          status,
                          cycle
                          ));
      status_clear_cycle = cycle;
    end
  endfunction

  task program_registers();
    bit [31:0] value;
    longint    cycle;
    apb.expect_read(REG_ID, ID_VALUE, '1, "ID");
    apb.expect_read(REG_CONFIG, 32'h0000_0848, 32'h0000_0FFF, "CONFIG");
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
      int unsigned     base;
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
    for (int p = 0; p < int'(NUM_PORTS); p++)
      apb.write(REG_PORT_CFG + 4 * p, {23'd0, port_from_field[p], 5'd0, 3'(port_tenant[p])});
  endtask

  // Starts init and polls STATUS back to back, so the cycle in which the
  // ports open is known to within one poll.
  task start_init();
    bit [31:0] value;
    longint    cycle;
    apb.write(REG_CTRL, 32'h1);
    for (int i = 0; i < 20000; i++) begin
      apb.read_at(REG_STATUS, value, cycle);
      note_status(cycle, value);
      if (value[ST_INIT_FAIL]) begin
        stk_tb_log::error("STATUS.INIT_FAIL during bring-up");
        return;
      end
      if (value[ST_INIT_DONE] && !value[ST_MAP_CONFLICT]) begin
        init_done_cycle  = cycle;
        ports_known_open = 1;
        foreach (phy.chan[c]) phy.chan[c].start_refresh(status_clear_cycle, cycle);
        touch_progress();
        stk_tb_log::info($sformatf(
                         "init done, seen at cycle %0d, clear at %0d", cycle, status_clear_cycle));
        return;
      end
    end
    stk_tb_log::error("bring-up: STATUS.INIT_DONE never set");
    $fatal(1, "FAIL: bring-up");
  endtask

  // The ports open in the cycle after INIT_DONE is first set, which lies
  // after the setup phase of the last poll that saw it clear and no later
  // than the setup phase of the first that saw it set. The first 128 read and 64 write credits come in consecutive
  // cycles.
  function void check_open(string what);
    foreach (nat[p]) begin
      if (nat[p].first_rd < status_clear_cycle + 2 || nat[p].first_rd > init_done_cycle + 1)
        stk_tb_log::error($sformatf(
                          "%s: port %0d first rd_credit at cycle %0d, expected %0d to %0d",
                          what,
                          p,
                          nat[p].first_rd,
                          status_clear_cycle + 2,
                          init_done_cycle + 1
                          ));
      if (nat[p].first_wr < status_clear_cycle + 2 || nat[p].first_wr > init_done_cycle + 1)
        stk_tb_log::error($sformatf(
                          "%s: port %0d first wr_credit at cycle %0d, expected %0d to %0d",
                          what,
                          p,
                          nat[p].first_wr,
                          status_clear_cycle + 2,
                          init_done_cycle + 1
                          ));
      if (nat[p].first_rd_pulses != stk_nat_tb_master::RD_LIMIT)
        stk_tb_log::error($sformatf(
                          "%s: port %0d gave %0d rd_credit pulses in its first %0d cycles",
                          what,
                          p,
                          nat[p].first_rd_pulses,
                          stk_nat_tb_master::RD_LIMIT
                          ));
      if (nat[p].first_wr_pulses != stk_nat_tb_master::WR_LIMIT)
        stk_tb_log::error($sformatf(
                          "%s: port %0d gave %0d wr_credit pulses in its first %0d cycles",
                          what,
                          p,
                          nat[p].first_wr_pulses,
                          stk_nat_tb_master::WR_LIMIT
                          ));
    end
  endfunction

  task bring_up();
    program_registers();
    start_init();
    wait_status_clear(ST_TIMING_PENDING, 200, "timing commit written before init");
    clock.wait_cycles(stk_nat_tb_master::RD_LIMIT + 4);
    if (check_opening) check_open("bring-up");
  endtask

  task wait_status_clear(int unsigned bit_index, int unsigned limit, string what);
    bit [31:0] value;
    for (int i = 0; i < int'(limit); i++) begin
      apb.read(REG_STATUS, value);
      if (!value[bit_index]) return;
    end
    stk_tb_log::error($sformatf(
                      "%s: STATUS bit %0d still set after %0d polls", what, bit_index, limit));
  endtask

  // ---- Traffic helpers -----------------------------------------------------------

  function void start_traffic(int unsigned port, int unsigned count);
    traffic_left[port] = count;
  endfunction

  function int unsigned outstanding();
    int unsigned count;
    count = 0;
    foreach (nat[p]) count += nat[p].outstanding() + traffic_left[p];
    return count;
  endfunction

  task drain(string what);
    while (outstanding() != 0) @(clock.tick);
    stk_tb_log::debug({what, " drained"});
  endtask

  // Waits for every response and for STATUS.IDLE, then checks that every
  // request credit has come back and marks a quiet point.
  task quiesce();
    bit [31:0] value;
    drain("quiesce");
    for (int i = 0; i < 2000; i++) begin
      apb.read(REG_STATUS, value);
      if (value[ST_IDLE]) break;
      if (i == 1999) stk_tb_log::error("STATUS.IDLE never set with no request outstanding");
    end
    clock.wait_cycles(64);
    check_credits("quiet point");
    sb.quiet_point();
  endtask

  function void check_credits(string what);
    if (!ports_known_open) return;
    foreach (nat[p]) begin
      if (nat[p].rd_unused != int'(stk_nat_tb_master::RD_LIMIT) ||
          nat[p].wr_unused != int'(stk_nat_tb_master::WR_LIMIT))
        stk_tb_log::error($sformatf(
                          "%s: port %0d holds %0d read and %0d write credits, expected %0d and %0d",
                          what,
                          p,
                          nat[p].rd_unused,
                          nat[p].wr_unused,
                          stk_nat_tb_master::RD_LIMIT,
                          stk_nat_tb_master::WR_LIMIT
                          ));
    end
  endfunction

  // ---- End of test -----------------------------------------------------------------
  // Every line with a settled value must sit in its cell, mapped by the
  // reference map and decoded by the reference code.

  function void backdoor_check();
    int unsigned checked;
    int unsigned failed;
    checked = 0;
    failed  = 0;
    foreach (sb.lines[index]) begin
      stk_nat_tb_lstate state;
      stk_word_t        word;
      state = sb.lines[index];
      if (state.writes.size() != 0 || state.base_poison || state.base_unknown) continue;
      if (state.base_known == '0) continue;
      word = phy.chan[state.channel].stored(state.key);
      checked++;
      if (!stk_tb_rs::is_codeword(word)) begin
        failed++;
        if (failed <= 5)
          stk_tb_log::error($sformatf(
                            "backdoor: line 0x%0h (ch%0d key 0x%0h) is not a codeword",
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

  // ---- Tenant counters and histograms ------------------------------------------------

  task check_counters(string what);
    drain("counter check");
    counters.check_end(what);
  endtask

  function void report_bus(string what);
    foreach (phy.chan[c]) begin
      longint span;
      span = clock.cycle - phy.chan[c].window_start;
      if (span <= 0) continue;
      $display("INFO    %s ch%0d: data bus busy %5.1f%% over %0d cycles (RD %0d, WR %0d, ACT %0d)",
               what, c, 100.0 * phy.chan[c].busy_cycles / span, span, phy.chan[c].count_rd,
               phy.chan[c].count_wr, phy.chan[c].count_act);
    end
  endfunction

  function void start_window();
    foreach (phy.chan[c]) phy.chan[c].start_window(clock.cycle);
  endfunction
endclass
