// ============================================================================
// stk_sched_syn.sv
// Synthesis harness: scheduler closed over the timing checker
// ============================================================================

module stk_sched_syn
  import stk_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 64
) (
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

  localparam stk_cfg_t CFG = '{
      num_ports         : STK_CFG_AXI.num_ports,
      num_channels      : STK_CFG_AXI.num_channels,
      num_bank_groups   : STK_CFG_AXI.num_bank_groups,
      banks_per_group   : STK_CFG_AXI.banks_per_group,
      row_bits          : STK_CFG_AXI.row_bits,
      col_bits          : STK_CFG_AXI.col_bits,
      queue_depth       : QUEUE_DEPTH,
      rd_outstanding    : STK_CFG_AXI.rd_outstanding,
      wr_outstanding    : STK_CFG_AXI.wr_outstanding,
      num_tenants       : STK_CFG_AXI.num_tenants,
      id_width          : STK_CFG_AXI.id_width,
      user_width        : STK_CFG_AXI.user_width,
      addr_width        : STK_CFG_AXI.addr_width,
      nat_tag_width     : STK_CFG_AXI.nat_tag_width,
      chan_rsp_depth    : STK_CFG_AXI.chan_rsp_depth,
      rmw_depth         : STK_CFG_AXI.rmw_depth,
      init_table_depth  : STK_CFG_AXI.init_table_depth,
      rfm_en            : STK_CFG_AXI.rfm_en,
      rfm_track_entries : STK_CFG_AXI.rfm_track_entries
  };

  stk_timing_t                         timing;
  logic                                hold;
  stk_bank_state_t                     bank_state    [  NUM_BANKS];
  stk_bank_ready_t                     ready_now     [  NUM_BANKS];
  stk_bank_ready_t                     ready_next    [  NUM_BANKS];
  stk_chan_ready_t                     chan_now;
  stk_chan_ready_t                     chan_next;
  logic            [ENTRY_COUNT_W-1:0] tenant_count  [NUM_TENANTS];
  logic                                unused_timing;

  assign unused_timing = ^timing;

  // ---- Timing checker --------------------------------------------------------

  stk_bank #(
      .CFG(CFG)
  ) u_bank (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .timing_shadow_i (timing_shadow_i),
      .commit_req_i    (commit_req_i),
      .commit_allow_i  (1'b1),
      .commit_pending_o(commit_pending_o),
      .hold_o          (hold),
      .timing_o        (timing),
      .row_cmd_i       (row_cmd_o),
      .col_cmd_i       (col_cmd_o),
      .bank_state_o    (bank_state),
      .ready_now_o     (ready_now),
      .ready_next_o    (ready_next),
      .chan_now_o      (chan_now),
      .chan_next_o     (chan_next)
  );

  // ---- Scheduler -------------------------------------------------------------

  stk_sched #(
      .CFG  (CFG),
      .req_t(stk_chan_req_t),
      .tag_t(stk_rd_tag_t)
  ) u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable_i),
      .hold_i             (hold),
      .enq_valid_i        (enq_valid_i),
      .enq_req_i          (enq_req_i),
      .enq_ready_o        (enq_ready_o),
      .enq_entry_o        (enq_entry_o),
      .bank_state_i       (bank_state),
      .ready_now_i        (ready_now),
      .ready_next_i       (ready_next),
      .chan_now_i         (chan_now),
      .chan_next_i        (chan_next),
      .ref_req_i          (ref_req_i),
      .close_i            ('0),
      .row_cmd_o          (row_cmd_o),
      .col_cmd_o          (col_cmd_o),
      .idle_close_i       (idle_close_i),
      .rl_i               (rl_i),
      .sched_cfg_i        (sched_cfg_i),
      .t_faw_i            (timing.t_faw),
      .rsp_credit_return_i(rsp_credit_return_i),
      .rmw_free_i         (rmw_free_i),
      .wbuf_free_i        (wbuf_free_i),
      .wr_issue_o         (wr_issue_o),
      .rmw_done_i         (rmw_done_i),
      .rd_return_valid_o  (rd_return_valid_o),
      .rd_return_tag_o    (rd_return_tag_o),
      .idle_o             (idle_o),
      .busy_o             (busy_o),
      .bank_pending_o     (bank_pending_o),
      .tenant_count_o     (tenant_count),
      .free_count_o       (free_count_o)
  );

  always_comb begin
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      tenant_count_o[t] = tenant_count[t];
    end
  end

endmodule
