// ============================================================================
// tb_rfm.sv
// Refresh-management unit testbench top
// ============================================================================

module tb_rfm;

  import stk_pkg::*;
  import tb_rfm_pkg::*;

  localparam time CLOCK_PERIOD = 2778ps;

  function automatic stk_cfg_t test_cfg();
    stk_cfg_t cfg = STK_CFG_AXI;
    cfg.rfm_en = 1;
    return cfg;
  endfunction

  localparam stk_cfg_t CFG = test_cfg();

  logic clk;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  tb_rfm_if rfm_if (.clk_i(clk));

  // ---- Unit under test -------------------------------------------------------

  stk_rfm #(
      .CFG(CFG)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rfm_if.rst_ni),
      .apb_req_i    (rfm_if.apb_req),
      .apb_rsp_o    (rfm_if.apb_rsp),
      .irq_o        (rfm_if.irq),
      .obs_i        (rfm_if.obs),
      .req_o        (rfm_if.req),
      .hold_o       (rfm_if.hold),
      .radius_o     (rfm_if.radius),
      .window_log2_o(rfm_if.window_log2)
  );

  // ---- Cycle watchdog ----------------------------------------------------------

  longint unsigned cycles = 0;
  longint unsigned cycle_limit;

  initial begin
    cycle_limit = $test$plusargs("long") ? 64'd12_000_000 : 64'd6_000_000;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == cycle_limit) begin
      $display("FAIL: test-rfm cycle watchdog at %0d cycles", cycles);
      $fatal(1);
    end
  end

  // ---- Test ----------------------------------------------------------------------

  initial begin
    rfm_test test;
    bit      covered;
    // The reset starts with a falling edge, so the flops clear before the
    // first clock edge
    rfm_if.rst_ni  = 1'b1;
    rfm_if.apb_req = '0;
    foreach (rfm_if.obs[c]) rfm_if.obs[c] = '0;
    #1ps;
    rfm_if.rst_ni = 1'b0;
    test = new(rfm_if);
    test.run($test$plusargs("long"));
    covered = test.report_cover();
    $display("phases:");
    foreach (test.summary[i]) $display("  %s", test.summary[i]);
    $display("failures by output:");
    foreach (test.fail_kinds[kind]) $display("  %-16s %0d", kind, test.fail_kinds[kind]);
    $display("stack: %0d ACTs checked, %0d victim and %0d row checks, %0d skipped",
             test.stack.checks, test.stack.victim_checks, test.stack.row_checks,
             test.stack.skipped);
    $display("stack: %0d failures of the RAA rule, %0d of the clear count, %0d of the row bound, %0d of the victim bound",
             test.stack.raa_errors, test.stack.clear_errors, test.stack.row_errors,
             test.stack.victim_errors);
    $display("stack: %0d ACTs past the limits from stand-ins that ignore the hold on purpose",
             test.stack.expected_violations);
    $display("stack: largest share of the victim bound %.3f, of the row bound %.3f",
             test.stack.worst_victim_ratio, test.stack.worst_row_ratio);
    if (test.counted_errors == 0 && covered && test.checks > 0 && test.stack.victim_checks > 0) begin
      $display("PASS: test-rfm (%0d cycles, %0d output checks, %0d bound checks)", test.now,
               test.checks, test.stack.victim_checks + test.stack.row_checks);
      $finish;
    end else begin
      if (!covered) $display("FAIL: test-rfm (a cover point is zero)");
      $display("FAIL: test-rfm (%0d failures outside the known-failure list)", test.counted_errors);
      $fatal(1);
    end
  end

endmodule
