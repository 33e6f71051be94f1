// ============================================================================
// stk_sched_syn_small.sv
// Synthesis harness at a reduced queue depth
// ============================================================================

module stk_sched_syn_small
  import stk_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  enable_i,
    // timing set
    input  stk_timing_t                                           timing_shadow_i,
    input  logic                                                  commit_req_i,
    output logic                                                  commit_pending_o,
    // enqueue
    input  logic                                                  enq_valid_i,
    input  stk_chan_req_t                                         enq_req_i,
    output logic                                                  enq_ready_o,
    output logic           [      ENTRY_W-1:0]                    enq_entry_o,
    // refresh and policy
    input  stk_ref_req_t                                          ref_req_i,
    input  logic           [              7:0]                    idle_close_i,
    input  logic           [              5:0]                    rl_i,
    input  stk_sched_cfg_t                                        sched_cfg_i,
    // credits and RMW
    input  logic                                                  rsp_credit_return_i,
    input  stk_rmw_evt_t                                          rmw_free_i,
    input  stk_entry_evt_t                                        wbuf_free_i,
    input  stk_rmw_done_t                                         rmw_done_i,
    output stk_wr_issue_t                                         wr_issue_o,
    // commands and read return
    output stk_row_cmd_t                                          row_cmd_o,
    output stk_col_cmd_t                                          col_cmd_o,
    output logic                                                  rd_return_valid_o,
    output stk_rd_tag_t                                           rd_return_tag_o,
    output logic                                                  idle_o,
    output logic                                                  busy_o,
    output logic           [    NUM_BANKS-1:0]                    bank_pending_o,
    output logic           [  NUM_TENANTS-1:0][ENTRY_COUNT_W-1:0] tenant_count_o,
    output logic           [ENTRY_COUNT_W-1:0]                    free_count_o
);

  stk_sched_syn #(
      .QUEUE_DEPTH(16)
  ) u_harness (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable_i),
      .timing_shadow_i    (timing_shadow_i),
      .commit_req_i       (commit_req_i),
      .commit_pending_o   (commit_pending_o),
      .enq_valid_i        (enq_valid_i),
      .enq_req_i          (enq_req_i),
      .enq_ready_o        (enq_ready_o),
      .enq_entry_o        (enq_entry_o),
      .ref_req_i          (ref_req_i),
      .idle_close_i       (idle_close_i),
      .rl_i               (rl_i),
      .sched_cfg_i        (sched_cfg_i),
      .rsp_credit_return_i(rsp_credit_return_i),
      .rmw_free_i         (rmw_free_i),
      .wbuf_free_i        (wbuf_free_i),
      .rmw_done_i         (rmw_done_i),
      .wr_issue_o         (wr_issue_o),
      .row_cmd_o          (row_cmd_o),
      .col_cmd_o          (col_cmd_o),
      .rd_return_valid_o  (rd_return_valid_o),
      .rd_return_tag_o    (rd_return_tag_o),
      .idle_o             (idle_o),
      .busy_o             (busy_o),
      .bank_pending_o     (bank_pending_o),
      .tenant_count_o     (tenant_count_o),
      .free_count_o       (free_count_o)
  );

endmodule
