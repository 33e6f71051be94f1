// ============================================================================
// tb_qos.sv
// Admission testbench top, four channels and shared buckets
// ============================================================================

module tb_qos;

  import stk_pkg::*;
  import tb_qos_pkg::*;

  localparam time CLOCK_PERIOD = 2778ps;

  function automatic stk_cfg_t test_cfg();
    stk_cfg_t cfg = STK_CFG_AXI;
    cfg.num_ports    = NUM_PORTS;
    cfg.num_channels = NUM_CHANNELS;
    return cfg;
  endfunction

  localparam stk_cfg_t CFG = test_cfg();

  logic clk;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  stk_qos_if qos_if (.clk_i(clk));

  // ---- Channel arbiters ------------------------------------------------------

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    stk_qos #(
        .CFG  (CFG),
        .req_t(stk_chan_req_t)
    ) u_dut (
        .clk_i         (clk),
        .rst_ni        (qos_if.rst_ni),
        .qos_cfg_i     (qos_if.qos_cfg),
        .req_valid_i   (qos_if.req_valid[c]),
        .req_i         (qos_if.req[c]),
        .grant_o       (qos_if.grant[c]),
        .scrub_valid_i (qos_if.scrub_valid[c]),
        .scrub_req_i   (qos_if.scrub_req[c]),
        .scrub_grant_o (qos_if.scrub_grant[c]),
        .tenant_count_i(qos_if.tenant_count[c]),
        .free_count_i  (qos_if.free_count[c]),
        .has_tokens_i  (qos_if.has_tokens[c]),
        .charge_o      (qos_if.charge[c]),
        .enq_ready_i   (qos_if.enq_ready[c]),
        .enq_valid_o   (qos_if.enq_valid[c]),
        .enq_req_o     (qos_if.enq_req[c])
    );
  end

  // ---- Shared buckets --------------------------------------------------------

  stk_qos_tokens #(
      .CFG(CFG)
  ) u_tokens (
      .clk_i        (clk),
      .rst_ni       (qos_if.rst_ni),
      .token_rate_i (qos_if.qos_cfg.token_rate),
      .token_depth_i(qos_if.qos_cfg.token_depth),
      .charge_i     (qos_if.charge),
      .has_tokens_o (qos_if.has_tokens)
  );

  // ---- Test ------------------------------------------------------------------

  initial begin
    qos_test test;
    test = new(qos_if);
    test.run();
    if (test.errors == 0 && test.checks > 0) begin
      $display("PASS: test-qos %0d ports (%0d checks)", NUM_PORTS, test.checks);
      $finish;
    end else begin
      $display("FAIL: test-qos %0d ports (%0d of %0d checks failed)", NUM_PORTS, test.errors,
               test.checks);
      $fatal(1);
    end
  end

  initial begin
    #(CLOCK_PERIOD * 2000000);
    $display("FAIL: test-qos timed out");
    $fatal(1);
  end

endmodule
