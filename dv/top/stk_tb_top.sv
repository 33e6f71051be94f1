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

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_probe
    assign probe_row_cmd[c]   = dut.u_core.g_chan[c].u_chan.u_sched.row_cmd_o;
    assign probe_held_act[c]  = dut.u_core.g_chan[c].u_chan.u_sched.u_select.u_row.act_chosen_o;
    assign probe_held_bank[c] = dut.u_core.g_chan[c].u_chan.u_sched.u_select.u_row.act_bank_o;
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
                                 probe_held_bank[c][BANK_ID_W-1:BA_W]);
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
