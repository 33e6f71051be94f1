// ============================================================================
// tb_qos.sv
// stk_qos unit testbench top
// ============================================================================

module tb_qos;

  import stk_pkg::*;
  import tb_qos_pkg::*;

  localparam time CLOCK_PERIOD = 2778ps;

  function automatic stk_cfg_t nine_requesters();
    stk_cfg_t cfg = STK_CFG_NAT;
    cfg.num_ports = NUM_REQ;
    return cfg;
  endfunction

  localparam stk_cfg_t CFG = nine_requesters();

  logic clk;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  stk_qos_if qos_if (.clk_i(clk));

  stk_qos #(
      .CFG  (CFG),
      .req_t(stk_chan_req_t)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (qos_if.rst_ni),
      .qos_cfg_i  (qos_if.qos_cfg),
      .req_valid_i(qos_if.req_valid),
      .req_i      (qos_if.req),
      .grant_o    (qos_if.grant),
      .enq_ready_i(qos_if.enq_ready),
      .enq_valid_o(qos_if.enq_valid),
      .enq_req_o  (qos_if.enq_req)
  );

  initial begin
    qos_test test;
    test = new(qos_if);
    test.run();
    if (test.errors == 0 && test.checks > 0) begin
      $display("PASS: test-qos (%0d checks)", test.checks);
      $finish;
    end else begin
      $display("FAIL: test-qos (%0d of %0d checks failed)", test.errors, test.checks);
      $fatal(1);
    end
  end

  initial begin
    #(CLOCK_PERIOD * 200000);
    $display("FAIL: test-qos timed out");
    $fatal(1);
  end

endmodule
