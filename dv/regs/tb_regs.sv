// ============================================================================
// tb_regs.sv
// stk_regs unit testbench top
// ============================================================================

module tb_regs;

  import stk_pkg::*;
  import tb_regs_pkg::*;

  localparam time CLOCK_PERIOD = 2778ps;
`ifdef TB_NAT
  localparam stk_cfg_t CFG = STK_CFG_NAT;
`else
  localparam stk_cfg_t CFG = STK_CFG_AXI;
`endif

  logic clk;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  stk_regs_if regs_if (.clk_i(clk));

  stk_regs #(
      .CFG(CFG)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (regs_if.rst_ni),
      .apb_req_i         (regs_if.apb_req),
      .apb_rsp_o         (regs_if.apb_rsp),
      .irq_o             (regs_if.irq),
      .timing_shadow_o   (regs_if.timing_shadow),
      .timing_commit_o   (regs_if.timing_commit),
      .timing_pending_i  (regs_if.timing_pending),
      .chan_ctrl_o       (regs_if.chan_ctrl),
      .init_start_o      (regs_if.init_start),
      .init_table_o      (regs_if.init_table),
      .init_len_o        (regs_if.init_len),
      .train_timeout_o   (regs_if.train_timeout),
      .init_busy_i       (regs_if.init_busy),
      .init_done_i       (regs_if.init_done),
      .init_fail_i       (regs_if.init_fail),
      .map_cfg_o         (regs_if.map_cfg),
      .tenant_cfg_o      (regs_if.tenant_cfg),
      .port_cfg_o        (regs_if.port_cfg),
      .map_conflict_o    (regs_if.map_conflict),
      .idle_i            (regs_if.idle),
      .qos_cfg_o         (regs_if.qos_cfg),
      .erasure_mask_o    (regs_if.erasure_mask),
      .erasure_load_o    (regs_if.erasure_load),
      .erasure_busy_i    (regs_if.erasure_busy),
      .erasure_full_i    (regs_if.erasure_full),
      .ecc_evt_i         (regs_if.ecc_evt),
      .phy_missing_i     (regs_if.phy_missing),
      .phy_spurious_i    (regs_if.phy_spurious),
      .power_cfg_o       (regs_if.power_cfg),
      .power_state_i     (regs_if.power_state),
      .ref_overrun_i     (regs_if.ref_overrun),
      .scrub_cfg_o       (regs_if.scrub_cfg),
      .scrub_pass_i      (regs_if.scrub_pass),
      .elog_head_i       (regs_if.elog_head),
      .elog_count_i      (regs_if.elog_count),
      .elog_drops_i      (regs_if.elog_drops),
      .elog_overflow_i   (regs_if.elog_overflow),
      .elog_pop_o        (regs_if.elog_pop),
      .elog_drops_clear_o(regs_if.elog_drops_clear),
      .record_complete_i (regs_if.record_complete),
      .record_overflow_i (regs_if.record_overflow),
      .bw_evt_i          (regs_if.bw_evt),
      .lat_sample_i      (regs_if.lat_sample)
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

  // ---- Tenant counter saturation ---------------------------------------------
  // One histogram bin and one line counter are preset near their limits by
  // force, and the reference model is given the same values.

  task automatic test_count_saturation(regs_test test);
    @(negedge clk);
    force u_dut.u_cnt.g_tenant[3].u_tenant.hist_live_q[9] = 32'hFFFF_FFFD;
    force u_dut.u_cnt.g_tenant[6].u_tenant.rd_live_q = 48'hFFFF_FFFF_FFFD;
    force u_dut.u_cnt.g_tenant[6].u_tenant.wr_live_q = 48'h0000_FFFF_FFFF;
    test.counters.hist_live[3][9] = 64'hFFFF_FFFD;
    test.counters.rd_live[6] = 64'hFFFF_FFFF_FFFD;
    test.counters.wr_live[6] = 64'h0000_FFFF_FFFF;
    @(posedge clk);
    release u_dut.u_cnt.g_tenant[3].u_tenant.hist_live_q[9];
    release u_dut.u_cnt.g_tenant[6].u_tenant.rd_live_q;
    release u_dut.u_cnt.g_tenant[6].u_tenant.wr_live_q;
    repeat (3) begin
      @(negedge clk);
      for (int p = 0; p < CFG.num_ports; p++) begin
        regs_if.lat_sample[p] <= '{valid: 1'b1, tenant: 3'd3, cycles: 16'd90};
      end
      for (int c = 0; c < CFG.num_channels; c++) begin
        regs_if.bw_evt[c] <= '{valid: 1'b1, write: c[0], tenant: 3'd6};
      end
    end
    @(negedge clk);
    for (int p = 0; p < CFG.num_ports; p++) regs_if.lat_sample[p] <= '0;
    for (int c = 0; c < CFG.num_channels; c++) regs_if.bw_evt[c] <= '0;
    repeat (2) @(negedge clk);
    test.write_ok(16'hA80, 32'h1);
    test.read_expect(16'hB00 + 16'h0C0 + 16'h024, 32'hFFFF_FFFF, "HIST[3][9] saturated");
    test.read_expect(16'hA60, 32'hFFFF_FFFF, "RD_LINES_LO[6] saturated");
    test.read_expect(16'hA64, 32'h0000_FFFF, "RD_LINES_HI[6] saturated");
    test.read_expect(16'hA68, 32'h0000_0005, "WR_LINES_LO[6] carried");
    test.read_expect(16'hA6C, 32'h0000_0001, "WR_LINES_HI[6] carried");
    test.check_counters("after saturation");
    test.write_ok(16'hA80, 32'h3);
    test.write_ok(16'hA80, 32'h3);
    test.check_counters("after saturation clean-up");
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
      test_count_saturation(test);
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
