// ============================================================================
// tb_sched.sv
// Scheduler unit testbench top
// ============================================================================

module tb_sched;
  import stk_pkg::*;
  import stk_sched_tb_pkg::*;

  localparam stk_cfg_t CFG = STK_CFG_AXI;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = !clk;

  stk_sched_tb_if vif (.clk_i(clk));

  stk_sched #(
      .CFG  (CFG),
      .req_t(stk_chan_req_t),
      .tag_t(stk_rd_tag_t)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (vif.rst_ni),
      .enable_i           (vif.enable_i),
      .hold_i             (vif.hold_i),
      .enq_valid_i        (vif.enq_valid_i),
      .enq_req_i          (vif.enq_req_i),
      .enq_ready_o        (vif.enq_ready_o),
      .enq_entry_o        (vif.enq_entry_o),
      .bank_state_i       (vif.bank_state_i),
      .ready_now_i        (vif.ready_now_i),
      .ready_next_i       (vif.ready_next_i),
      .chan_now_i         (vif.chan_now_i),
      .chan_next_i        (vif.chan_next_i),
      .ref_req_i          (vif.ref_req_i),
      .close_i            (vif.close_i),
      .row_cmd_o          (vif.row_cmd_o),
      .col_cmd_o          (vif.col_cmd_o),
      .idle_close_i       (vif.idle_close_i),
      .rl_i               (vif.rl_i),
      .sched_cfg_i        (vif.sched_cfg_i),
      .t_faw_i            (vif.t_faw_i),
      .rsp_credit_return_i(vif.rsp_credit_return_i),
      .rmw_free_i         (vif.rmw_free_i),
      .wbuf_free_i        (vif.wbuf_free_i),
      .wr_issue_o         (vif.wr_issue_o),
      .rmw_done_i         (vif.rmw_done_i),
      .rd_return_valid_o  (vif.rd_return_valid_o),
      .rd_return_tag_o    (vif.rd_return_tag_o),
      .idle_o             (vif.idle_o),
      .busy_o             (vif.busy_o),
      .bank_pending_o     (vif.bank_pending_o),
      .tenant_count_o     (vif.tenant_count_o),
      .free_count_o       (vif.free_count_o)
  );

  assign vif.probe_col_entry  = ENTRY_W'(u_dut.col_index);
  assign vif.probe_write_mode = u_dut.u_policies.u_policy.write_mode_q;

  initial vif.tb_bound_on = 1'b0;

  a_bounded_wait :
  assert property (@(posedge clk) disable iff (!vif.rst_ni) vif.tb_bound_on |-> (vif.tb_wait <= vif.tb_bound));

  // ---- Row commands dropped for bank state ------------------------------------

  int unsigned row_state_drops;

  initial row_state_drops = 0;

  always @(posedge clk) begin
    if (vif.rst_ni && u_dut.issue_enable && u_dut.u_select.u_row.cmd_q.valid &&
        (((u_dut.u_select.u_row.cmd_q.op == ROW_PRE) && !u_dut.u_select.u_row.cmd_open) ||
         ((u_dut.u_select.u_row.cmd_q.op inside {ROW_ACT, ROW_REFPB}) && u_dut.u_select.u_row.cmd_open))) begin
      row_state_drops++;
    end
  end

  final $display("row commands dropped because their bank changed state: %0d", row_state_drops);

  initial begin
    sched_env env;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    env = new(vif, seed, CFG.queue_depth, CFG.chan_rsp_depth, CFG.rmw_depth);
    env.run();
    $finish;
  end

endmodule
