// ============================================================================
// tb_regs.sv
// stk_regs unit testbench top
// ============================================================================

module tb_regs;

  import stk_pkg::*;
  import tb_regs_pkg::*;

  localparam time CLOCK_PERIOD = 2778ps;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  stk_regs_if regs_if (.clk_i(clk));

  stk_regs #(
      .CFG(STK_CFG_AXI)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (regs_if.rst_ni),
      .apb_req_i       (regs_if.apb_req),
      .apb_rsp_o       (regs_if.apb_rsp),
      .irq_o           (regs_if.irq),
      .timing_shadow_o (regs_if.timing_shadow),
      .timing_commit_o (regs_if.timing_commit),
      .timing_pending_i(regs_if.timing_pending),
      .chan_ctrl_o     (regs_if.chan_ctrl),
      .init_start_o    (regs_if.init_start),
      .init_table_o    (regs_if.init_table),
      .init_len_o      (regs_if.init_len),
      .train_timeout_o (regs_if.train_timeout),
      .init_busy_i     (regs_if.init_busy),
      .init_done_i     (regs_if.init_done),
      .init_fail_i     (regs_if.init_fail),
      .map_cfg_o       (regs_if.map_cfg),
      .tenant_cfg_o    (regs_if.tenant_cfg),
      .port_cfg_o      (regs_if.port_cfg),
      .map_conflict_o  (regs_if.map_conflict),
      .idle_i          (regs_if.idle),
      .qos_cfg_o       (regs_if.qos_cfg),
      .erasure_mask_o  (regs_if.erasure_mask),
      .erasure_load_o  (regs_if.erasure_load),
      .erasure_busy_i  (regs_if.erasure_busy),
      .erasure_full_i  (regs_if.erasure_full),
      .ecc_evt_i       (regs_if.ecc_evt),
      .phy_missing_i   (regs_if.phy_missing),
      .phy_spurious_i  (regs_if.phy_spurious)
  );

  // ---- Counter saturation ----------------------------------------------------
  // Reaching 2^32 - 1 by events takes too long, so the counters of channel 2
  // are preset by force and then left to count.

  task automatic test_saturation(regs_test test);
    force u_dut.g_ecc[2].u_ecc.count_q = {4{32'hFFFF_FFFD}};
    @(posedge clk);
    release u_dut.g_ecc[2].u_ecc.count_q;
    repeat (3) begin
      @(negedge clk);
      regs_if.ecc_evt[2].valid <= 1'b1;
      regs_if.ecc_evt[2].status.ecc_class <= ECC_POISON;
      regs_if.phy_missing[2] <= 1'b1;
      regs_if.phy_spurious[2] <= 1'b1;
    end
    @(negedge clk);
    regs_if.ecc_evt[2] <= '0;
    regs_if.phy_missing[2] <= 1'b0;
    regs_if.phy_spurious[2] <= 1'b0;
    test.read_expect(16'h8A8, 32'hFFFF_FFFF, "CNT_POISON[2] saturated");
    test.read_expect(16'h8AC, 32'hFFFF_FFFF, "CNT_PHY_ERROR[2] saturated");
    test.read_expect(16'h8A0, 32'hFFFF_FFFD, "CNT_CORRECTED[2] untouched");
    test.write_ok(16'h8A8, 32'h0);
    test.read_expect(16'h8A8, 32'h0, "CNT_POISON[2] cleared");
    for (int k = 0; k < 4; k++) test.write_ok(16'h8A0 + 16'(4 * k), 32'h0);
    test.write_ok(16'h014, 32'hFFFF_FFFF);
    test.write_ok(16'h01C, 32'hFFFF_FFFF);
  endtask

  // ---- Sequence ---------------------------------------------------------------

  initial begin
    regs_test test;
    string    table_path;
    if (!$value$plusargs("table=%s", table_path)) begin
      table_path = "dv/tests/cases/regs_map.txt";
    end
    test = new(regs_if);
    test.run(table_path);
    if (test.errors == 0) begin
      test_saturation(test);
      test.read_all("after saturation test", 0);
    end
    if (test.errors == 0 && test.checks > 0) begin
      $display("PASS: test-regs (%0d checks)", test.checks);
      $finish;
    end else begin
      $display("FAIL: test-regs (%0d of %0d checks failed)", test.errors, test.checks);
      $fatal(1);
    end
  end

  initial begin
    #(CLOCK_PERIOD * 400000);
    $display("FAIL: test-regs timed out");
    $fatal(1);
  end

endmodule
