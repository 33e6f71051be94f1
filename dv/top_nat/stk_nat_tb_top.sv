// ============================================================================
// stk_nat_tb_top.sv
// stk_nat top-level testbench
// ============================================================================

`timescale 1ps / 1ps

module stk_nat_tb_top;

  import stk_pkg::*;
  import stk_nat_tb_pkg::*;

  localparam int unsigned NUM_PORTS = STK_CFG_NAT.num_ports;
  localparam int unsigned NUM_CHANNELS = STK_CFG_NAT.num_channels;
  localparam time PERIOD = 2778;

  // ---- Signals ---------------------------------------------------------------

  logic           clk;
  logic           rst_n;
  stk_nat_req_t   nat_req        [   NUM_PORTS];
  stk_nat_rsp_t   nat_rsp        [   NUM_PORTS];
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

  stk_nat #(
      .CFG(STK_CFG_NAT)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .nat_req_i       (nat_req),
      .nat_rsp_o       (nat_rsp),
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

  // ---- Clock -----------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // ---- Test ------------------------------------------------------------------

  stk_nat_tb_env   env;
  stk_nat_tb_tests tests;
  longint          cycle;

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
    cycle = 0;
    foreach (nat_req[p]) nat_req[p] = '0;
    foreach (phy_rdata[c]) phy_rdata[c] = '0;

    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    stk_tb_log::verbose = $test$plusargs("verbose");
    stk_tb_log::max_errors = 20;
    if ($value$plusargs("max_errors=%d", limit)) stk_tb_log::max_errors = int'(limit);
    // Static members start random under +verilator+rand+reset, so each
    // is given its starting value here.
    stk_tb_rs::ready = 0;
    stk_tb_log::errors = 0;
    stk_tb_log::capture = 0;
    stk_tb_log::cycle = 0;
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
    env.release_cycle  = env.clock.cycle + 1;
    if (!$value$plusargs("settle_cycles=%d", limit)) limit = 8;
    env.clock.wait_cycles(int'(limit));
    tests.run(name);
    finish(name);
  end

  // ---- Cycle engine ----------------------------------------------------------

  task automatic engine();
    forever begin
      @(negedge clk);
      cycle++;
      env.drive(cycle, rst_n, nat_req, nat_rsp, apb_req, phy_rdata, phy_init_done, phy_init_error);
      #(PERIOD / 4);
      env.sample(cycle, nat_rsp, apb_rsp, irq, phy_cmd, phy_wdata, phy_init_req);
    end
  endtask

  // ---- End of test -----------------------------------------------------------

  task automatic finish(string name);
    int unsigned open_requests;
    open_requests = 0;
    foreach (env.nat[p]) open_requests += env.nat[p].outstanding();
    if (open_requests != 0) begin
      stk_tb_log::error($sformatf("%0d requests without a response at the end", open_requests));
      env.report_pending();
    end
    if (!env.counter_check) $display("NOTE    tenant counter check not run (+no_counter_check)");
    else if (open_requests != 0)
      stk_tb_log::error("tenant counter check not run, requests are still open");
    else env.check_counters(name);
    env.backdoor_check();
    foreach (env.phy.chan[c]) begin
      if (!env.phy.chan[c].idle())
        stk_tb_log::error($sformatf("ch%0d: PHY pipes not empty at the end", c));
    end
    env.report_bus("run");
    env.sb.report_latency();
    foreach (env.nat[p])
      $display(
          "INFO    port %0d: %0d reads and %0d writes sent, %0d responses",
          p,
          env.nat[p].count_rd,
          env.nat[p].count_wr,
          env.nat[p].count_rsp
      );
    $display(
        "INFO    %0d read lines, %0d write lines, %0d bytes compared, %0d NAT_POISON (%0d after PHY faults), %0d NAT_DECERR",
        env.sb.count_read_lines, env.sb.count_write_lines, env.sb.count_checked_bytes,
        env.sb.count_poison, env.sb.count_fault, env.sb.count_decerr);
    if (env.sb.count_read_lines + env.sb.count_decerr == 0)
      stk_tb_log::error("no request was checked");
    if (stk_tb_log::errors != 0) begin
      $display("FAIL: test %s, %0d errors", name, stk_tb_log::errors);
      $fatal(1, "FAIL");
    end
    $display("PASS: test %s, %0d cycles", name, cycle);
    $finish;
  endtask

endmodule
