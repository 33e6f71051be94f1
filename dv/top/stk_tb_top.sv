// ============================================================================
// stk_tb_top.sv
// stk_axi top-level testbench
// ============================================================================

`timescale 1ps / 1ps

module stk_tb_top;

  import stk_pkg::*;
  import stk_tb_pkg::*;

  localparam int unsigned NUM_PORTS = STK_CFG_AXI.num_ports;
  localparam int unsigned NUM_CHANNELS = STK_CFG_AXI.num_channels;
  localparam time PERIOD = 2778;

  // ---- Signals ---------------------------------------------------------------

  logic           clk;
  logic           rst_n;
  stk_axi_req_t   axi_req        [   NUM_PORTS];
  stk_axi_rsp_t   axi_rsp        [   NUM_PORTS];
  stk_apb_req_t   apb_req;
  stk_apb_rsp_t   apb_rsp;
  logic           irq;
  stk_phy_cmd_t   phy_cmd        [NUM_CHANNELS];
  stk_phy_wdata_t phy_wdata      [NUM_CHANNELS];
  stk_phy_rdata_t phy_rdata      [NUM_CHANNELS];
  logic           phy_init_req;
  logic           phy_init_done;
  logic           phy_init_error;

  // ---- Design under test -----------------------------------------------------

  stk_axi #(
      .CFG(STK_CFG_AXI)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .axi_req_i       (axi_req),
      .axi_rsp_o       (axi_rsp),
      .apb_req_i       (apb_req),
      .apb_rsp_o       (apb_rsp),
      .irq_o           (irq),
      .phy_cmd_o       (phy_cmd),
      .phy_wdata_o     (phy_wdata),
      .phy_rdata_i     (phy_rdata),
      .phy_init_req_o  (phy_init_req),
      .phy_init_done_i (phy_init_done),
      .phy_init_error_i(phy_init_error)
  );

  // ---- Row-lane probe ---------------------------------------------------------
  // The scheduler's issued row command and its held ACT, for the breakdown
  // that random_util reports

  stk_row_cmd_t       probe_row_cmd  [NUM_CHANNELS];
  logic               probe_held_act [NUM_CHANNELS];
  logic [BANK_ID_W-1:0] probe_held_bank[NUM_CHANNELS];
  stk_tb_noact_e      probe_noact    [NUM_CHANNELS];
  int unsigned        probe_pending  [NUM_CHANNELS];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_probe
    localparam int unsigned DEPTH = STK_CFG_AXI.queue_depth;

    stk_tb_noact_e noact;
    stk_tb_noact_e noact_q;
    int unsigned   pending;
    int unsigned   pending_q;

    assign probe_row_cmd[c]   = dut.u_core.g_chan[c].u_chan.u_sched.row_cmd_o;
    assign probe_held_act[c]  = dut.u_core.g_chan[c].u_chan.u_sched.u_select.u_row.act_chosen_o;
    assign probe_held_bank[c] = dut.u_core.g_chan[c].u_chan.u_sched.u_select.u_row.act_bank_o;

    // Reason of the row choice made in this cycle, used in the next one
    // A masked miss whose bank takes the registered command in the choice
    // cycle waits on that bank's own timing. Otherwise the mask alone held it.
    function automatic stk_tb_noact_e lane_reason(logic fired, logic spare);
      if (fired) return NOACT_ACT_TIMING;
      return spare ? NOACT_SPARE_BANK : NOACT_LANE_BANK;
    endfunction

    logic [NUM_BANKS-1:0] lane_fired;
    logic [NUM_BANKS-1:0] lane_spare;

    always_comb begin
      logic [NUM_BANKS-1:0] keep_batch;
      logic                 any_miss;
      logic                 any_staged;
      logic                 any_request;
      noact = NOACT_NO_REQUEST;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        lane_fired[b] = dut.u_core.g_chan[c].u_chan.u_sched.u_select.u_row.row_cmd_o.valid &&
            ({dut.u_core.g_chan[c].u_chan.u_sched.u_select.u_row.row_cmd_o.bank_group,
              dut.u_core.g_chan[c].u_chan.u_sched.u_select.u_row.row_cmd_o.bank} == BANK_ID_W'(b));
        lane_spare[b] = dut.u_core.g_chan[c].u_chan.u_sched.u_select.u_row.spare_bank_mask[b];
      end
      keep_batch = '0;
      any_miss = 1'b0;
      any_staged = 1'b0;
      pending = 0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (dut.u_core.g_chan[c].u_chan.u_sched.u_select.pend_q[i] &&
            dut.u_core.g_chan[c].u_chan.u_sched.u_select.settled_q[i] &&
            dut.u_core.g_chan[c].u_chan.u_sched.u_select.hit_q[i] &&
            dut.u_core.g_chan[c].u_chan.u_sched.u_select.dep_clear[i] &&
            !dut.u_core.g_chan[c].u_chan.u_sched.u_select.resv_col_block[i] &&
            (dut.u_core.g_chan[c].u_chan.u_sched.u_select.aged[i] ||
             (dut.u_core.g_chan[c].u_chan.u_sched.u_select.lc_q[i] &&
              dut.u_core.g_chan[c].u_chan.u_sched.u_select.entry_is_read[i]) ||
             (dut.u_core.g_chan[c].u_chan.u_sched.u_select.write_mode ?
                  dut.u_core.g_chan[c].u_chan.u_sched.u_select.phase_write[i] :
                  dut.u_core.g_chan[c].u_chan.u_sched.u_select.phase_read[i])))
          keep_batch[dut.u_core.g_chan[c].u_chan.u_sched.u_select.bank_q[i]] = 1'b1;
      end
      for (int unsigned i = 0; i < DEPTH; i++) begin
        stk_tb_noact_e        reason;
        logic [BANK_ID_W-1:0] bank;
        bank = dut.u_core.g_chan[c].u_chan.u_sched.u_select.bank_q[i];
        if (dut.u_core.g_chan[c].u_chan.u_sched.u_select.pend_q[i]) pending++;
        if (dut.u_core.g_chan[c].u_chan.u_sched.u_select.pend_q[i] &&
            !dut.u_core.g_chan[c].u_chan.u_sched.u_select.settled_q[i])
          any_staged = 1'b1;
        if (!dut.u_core.g_chan[c].u_chan.u_sched.u_select.pend_q[i] ||
            !dut.u_core.g_chan[c].u_chan.u_sched.u_select.settled_q[i] ||
            dut.u_core.g_chan[c].u_chan.u_sched.u_select.hit_q[i] ||
            dut.u_core.g_chan[c].u_chan.u_sched.u_select.phase_wait[i])
          continue;
        any_miss = 1'b1;
        if (!dut.u_core.g_chan[c].u_chan.u_sched.u_select.dep_clear[i]) begin
          reason = NOACT_DEPENDENCY;
        end else if (dut.u_core.g_chan[c].u_chan.u_sched.u_select.resv_row_block[i] ||
                     (dut.u_core.g_chan[c].u_chan.u_sched.u_select.entry_is_rmw[i] &&
                      dut.u_core.g_chan[c].u_chan.u_sched.u_select.phase_read[i] &&
                      !dut.u_core.g_chan[c].u_chan.u_sched.u_select.rmw_slot_avail)) begin
          reason = NOACT_POLICY;
        end else if (dut.u_core.g_chan[c].u_chan.u_sched.u_select.u_row.urgent_banks[bank]) begin
          reason = NOACT_REFRESH;
        end else if (dut.u_core.g_chan[c].u_chan.u_sched.u_select.entry_bank_open[i]) begin
          if (dut.u_core.g_chan[c].u_chan.u_sched.u_select.bank_keep[bank]) begin
            reason = keep_batch[bank] ? NOACT_KEPT : NOACT_DIRECTION;
          end else if (!dut.u_core.g_chan[c].u_chan.u_sched.u_select.entry_pre_next[i]) begin
            reason = NOACT_PRE_TIMING;
          end else begin
            reason = lane_reason(lane_fired[bank], lane_spare[bank]);
          end
        end else if (!dut.u_core.g_chan[c].u_chan.u_sched.u_select.entry_act_next[i]) begin
          reason = NOACT_ACT_TIMING;
        end else if (dut.u_core.g_chan[c].u_chan.u_sched.u_select.u_row.lane_bank_mask[bank]) begin
          reason = lane_reason(lane_fired[bank], lane_spare[bank]);
        end else begin
          reason = NOACT_POLICY;
        end
        if (reason < noact) noact = reason;
      end
      any_request = 1'b0;
      foreach (dut.u_core.g_chan[c].u_qos.req_valid_i[p])
        any_request = any_request || (dut.u_core.g_chan[c].u_qos.req_valid_i[p] != '0);
      if (!any_miss) begin
        noact = any_staged ? NOACT_STAGED : (any_request ? NOACT_ADMISSION : NOACT_NO_REQUEST);
      end
    end

    always_ff @(posedge clk) begin
      noact_q   <= noact;
      pending_q <= pending;
    end

    // A registered command other than an ACT that does not issue is its own
    // reason, seen in the cycle itself
    assign probe_noact[c] = (dut.u_core.g_chan[c].u_chan.u_sched.u_select.u_row.cmd_q.valid &&
                             !dut.u_core.g_chan[c].u_chan.u_sched.u_select.u_row.act_chosen_o) ?
        NOACT_ROW_CMD : noact_q;
    assign probe_pending[c] = pending_q;
  end

  // ---- Clock -----------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // ---- Test --------------------------------------------------------------------

  stk_tb_env   env;
  stk_tb_tests tests;
  longint      cycle;

  initial begin
    string           name;
    longint unsigned seed;
    longint          limit;

    // Power-on reset falls before the first clock edge, so every
    // asynchronously reset flop is cleared whatever its initial value.
    rst_n = 1'b1;
    apb_req = '0;
    phy_init_done = 1'b0;
    phy_init_error = 1'b0;
    foreach (axi_req[p]) axi_req[p] = '0;
    foreach (phy_rdata[c]) phy_rdata[c] = '0;

    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    stk_tb_log::verbose = $test$plusargs("verbose");
    if ($value$plusargs("max_errors=%d", limit)) stk_tb_log::max_errors = int'(limit);
    // Static members start random under +verilator+rand+reset, so each
    // is given its starting value here.
    stk_tb_rs::ready = 0;
    stk_tb_log::errors = 0;
    stk_tb_log::capture = 0;
    stk_tb_axi_txn::next_serial = 0;
    stk_tb_rs::build();
    env = new(seed);
    if ($value$plusargs("max_cycles=%d", limit)) env.max_cycles = limit;
    tests = new(env, seed);
    $display("INFO    test %s, seed %0d", name, seed);

    #1;
    rst_n = 1'b0;
    fork
      engine();
    join_none

    if (!$value$plusargs("reset_cycles=%d", limit)) limit = 10;
    env.clock.wait_cycles(int'(limit));
    env.reset_asserted = 0;
    if (!$value$plusargs("settle_cycles=%d", limit)) limit = 8;
    env.clock.wait_cycles(int'(limit));
    tests.run(name);
    if (env.counter_check) env.check_counters(name);
    else $display("NOTE    tenant counter check not run (+no_counter_check)");
    finish(name);
  end

  // ---- Cycle engine --------------------------------------------------------------

  task automatic engine();
    forever begin
      @(negedge clk);
      cycle++;
      env.drive(cycle, rst_n, axi_req, apb_req, phy_rdata, phy_init_done, phy_init_error);
      #(PERIOD / 4);
      env.sample(cycle, axi_rsp, apb_rsp, irq, phy_cmd, phy_wdata, phy_init_req);
      foreach (probe_row_cmd[c]) begin
        env.phy.chan[c].row_lane(cycle, probe_row_cmd[c], probe_held_act[c],
                                 probe_held_bank[c][BANK_ID_W-1:BA_W], probe_noact[c],
                                 probe_pending[c]);
      end
    end
  endtask

  // ---- End of test ---------------------------------------------------------------

  task automatic finish(string name);
    env.backdoor_check();
    foreach (env.phy.chan[c]) begin
      if (!env.phy.chan[c].idle())
        stk_tb_log::error($sformatf("ch%0d: PHY pipes not empty at the end", c));
    end
    env.report_bus("run");
    env.stats.report();
    $display(
        "INFO    %0d read lines, %0d write lines, %0d bytes compared, %0d SLVERR and %0d DECERR beats",
        env.sb.count_read_lines, env.sb.count_write_lines, env.sb.count_checked_bytes,
        env.sb.count_error_beats, env.sb.count_decerr_beats);
    if (stk_tb_log::errors != 0) begin
      $display("FAIL: test %s, %0d errors", name, stk_tb_log::errors);
      $fatal(1, "FAIL");
    end
    $display("PASS: test %s, %0d cycles", name, cycle);
    $finish;
  endtask

endmodule
