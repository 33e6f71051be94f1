// ============================================================================
// stk_chan.sv
// One pseudo-channel: queue, timing, refresh, write and read paths
// ============================================================================

module stk_chan #(
    parameter  stk_pkg::stk_cfg_t CFG        = stk_pkg::STK_CFG_AXI,
    parameter  type               req_t      = stk_pkg::stk_chan_req_t,
    parameter  type               wdata_t    = stk_pkg::stk_wdata_t,
    parameter  type               rsp_t      = stk_pkg::stk_line_rsp_t,
    parameter  type               tag_t      = stk_pkg::stk_rd_tag_t,
    localparam int unsigned       NUM_PORTS  = CFG.num_ports,
    localparam int unsigned       PORT_IDX_W = stk_pkg::stk_clog2(NUM_PORTS)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     enable_i,
    input  logic                                     init_busy_i,
    input  stk_pkg::stk_row_cmd_t                    init_cmd_i,
    input  stk_pkg::stk_timing_t                     timing_shadow_i,
    input  logic                                     timing_commit_i,
    output logic                                     timing_pending_o,
    input  stk_pkg::stk_chan_ctrl_t                  chan_ctrl_i,
    input  logic                                     enq_valid_i,
    input  req_t                                     enq_req_i,
    output logic                                     enq_ready_o,
    input  wdata_t                                   wdata_i,
    input  stk_pkg::stk_lane_mask_t                  erasure_mask_i,
    input  logic                                     erasure_load_i,
    output logic                                     erasure_busy_o,
    output logic                                     erasure_full_o,
    output stk_pkg::stk_ecc_evt_t                    ecc_evt_o,
    output logic                                     phy_missing_o,
    output logic                                     phy_spurious_o,
    output logic                    [ NUM_PORTS-1:0] rsp_avail_o,
    input  logic                                     rsp_take_i,
    input  logic                    [PORT_IDX_W-1:0] rsp_take_port_i,
    output logic                                     rsp_valid_o,
    output rsp_t                                     rsp_o,
    output stk_pkg::stk_phy_cmd_t                    phy_cmd_o,
    output stk_pkg::stk_phy_wdata_t                  phy_wdata_o,
    input  stk_pkg::stk_phy_rdata_t                  phy_rdata_i,
    output logic                                     idle_o
);

  import stk_pkg::*;

  // ---- Timing checker --------------------------------------------------------

  stk_row_cmd_t    row_cmd;
  stk_row_cmd_t    sched_row_cmd;
  stk_col_cmd_t    col_cmd;
  logic            hold;
  stk_timing_t     timing;
  stk_bank_state_t bank_state    [NUM_BANKS];
  stk_bank_ready_t ready_now     [NUM_BANKS];
  stk_bank_ready_t ready_next    [NUM_BANKS];
  stk_chan_ready_t chan_now;
  stk_chan_ready_t chan_next;

  // Init owns the row lane until it completes
  assign row_cmd = init_busy_i ? init_cmd_i : sched_row_cmd;

  stk_bank #(
      .CFG(CFG)
  ) u_bank (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .timing_shadow_i (timing_shadow_i),
      .commit_req_i    (timing_commit_i),
      .commit_pending_o(timing_pending_o),
      .hold_o          (hold),
      .timing_o        (timing),
      .row_cmd_i       (row_cmd),
      .col_cmd_i       (col_cmd),
      .bank_state_o    (bank_state),
      .ready_now_o     (ready_now),
      .ready_next_o    (ready_next),
      .chan_now_o      (chan_now),
      .chan_next_o     (chan_next)
  );

  // ---- Refresh ---------------------------------------------------------------

  stk_ref_req_t       ref_req;
  logic         [4:0] ref_owed;
  logic               sched_busy;
  logic               sched_idle;

  stk_ref #(
      .CFG(CFG)
  ) u_ref (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .enable_i (enable_i),
      .timing_i (timing),
      .ctrl_i   (chan_ctrl_i),
      .busy_i   (sched_busy),
      .row_cmd_i(row_cmd),
      .ref_req_o(ref_req),
      .owed_o   (ref_owed)
  );

  // ---- Scheduler -------------------------------------------------------------

  logic           [ENTRY_W-1:0] enq_entry;
  logic                         rsp_credit_return;
  stk_rmw_evt_t                 rmw_free;
  stk_entry_evt_t               wbuf_free;
  stk_wr_issue_t                wr_issue;
  stk_entry_evt_t               rmw_done;
  logic                         rd_return_valid;
  tag_t                         rd_return_tag;

  stk_sched #(
      .CFG  (CFG),
      .req_t(req_t),
      .tag_t(tag_t)
  ) u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable_i),
      .hold_i             (hold),
      .enq_valid_i        (enq_valid_i),
      .enq_req_i          (enq_req_i),
      .enq_ready_o        (enq_ready_o),
      .enq_entry_o        (enq_entry),
      .bank_state_i       (bank_state),
      .ready_now_i        (ready_now),
      .ready_next_i       (ready_next),
      .chan_now_i         (chan_now),
      .chan_next_i        (chan_next),
      .ref_req_i          (ref_req),
      .row_cmd_o          (sched_row_cmd),
      .col_cmd_o          (col_cmd),
      .idle_close_i       (chan_ctrl_i.idle_close),
      .rl_i               (chan_ctrl_i.rl),
      .rsp_credit_return_i(rsp_credit_return),
      .rmw_free_i         (rmw_free),
      .wbuf_free_i        (wbuf_free),
      .wr_issue_o         (wr_issue),
      .rmw_done_i         (rmw_done),
      .rd_return_valid_o  (rd_return_valid),
      .rd_return_tag_o    (rd_return_tag),
      .idle_o             (sched_idle),
      .busy_o             (sched_busy)
  );

  assign phy_cmd_o.row = row_cmd;
  assign phy_cmd_o.col = col_cmd;

  // ---- Write path ------------------------------------------------------------

  stk_entry_evt_t               alloc;
  stk_rmw_fill_t                fill;
  logic           [ENTRY_W-1:0] fill_entry;
  logic                         rmw_idle;

  assign alloc.valid = enq_valid_i && enq_ready_o && enq_req_i.write;
  assign alloc.entry = enq_entry;

  stk_rmw #(
      .CFG    (CFG),
      .wdata_t(wdata_t)
  ) u_rmw (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wl_i        (chan_ctrl_i.wl),
      .alloc_i     (alloc),
      .wdata_i     (wdata_i),
      .fill_i      (fill),
      .fill_entry_i(fill_entry),
      .rmw_done_o  (rmw_done),
      .wr_issue_i  (wr_issue),
      .wbuf_free_o (wbuf_free),
      .rmw_free_o  (rmw_free),
      .phy_wdata_o (phy_wdata_o),
      .idle_o      (rmw_idle)
  );

  // ---- Read path -------------------------------------------------------------

  logic                  rsp_push_valid;
  logic [PORT_IDX_W-1:0] rsp_push_port;
  rsp_t                  rsp_push;
  logic                  rd_idle;
  logic                  rsp_empty;

  stk_chan_rd #(
      .CFG  (CFG),
      .tag_t(tag_t),
      .rsp_t(rsp_t)
  ) u_rd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rd_return_valid_i(rd_return_valid),
      .rd_return_tag_i  (rd_return_tag),
      .phy_rdata_i      (phy_rdata_i),
      .erasure_mask_i   (erasure_mask_i),
      .erasure_load_i   (erasure_load_i),
      .erasure_busy_o   (erasure_busy_o),
      .erasure_full_o   (erasure_full_o),
      .phy_missing_o    (phy_missing_o),
      .phy_spurious_o   (phy_spurious_o),
      .ecc_evt_o        (ecc_evt_o),
      .rsp_push_valid_o (rsp_push_valid),
      .rsp_push_port_o  (rsp_push_port),
      .rsp_push_o       (rsp_push),
      .fill_o           (fill),
      .fill_entry_o     (fill_entry),
      .idle_o           (rd_idle)
  );

  stk_chan_rsp #(
      .CFG  (CFG),
      .rsp_t(rsp_t)
  ) u_rsp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_valid_i   (rsp_push_valid),
      .push_port_i    (rsp_push_port),
      .push_rsp_i     (rsp_push),
      .avail_o        (rsp_avail_o),
      .take_i         (rsp_take_i),
      .take_port_i    (rsp_take_port_i),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_o          (rsp_o),
      .credit_return_o(rsp_credit_return),
      .empty_o        (rsp_empty)
  );

  assign idle_o = sched_idle && rmw_idle && rd_idle && rsp_empty;

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_row_cmd_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy_i |-> !sched_row_cmd.valid);
  a_no_col_cmd_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy_i |-> !col_cmd.valid);
  a_no_enqueue_while_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !enable_i |-> !(enq_valid_i && enq_ready_o));
  a_refresh_owed_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $signed(
      ref_owed
  ) <= $signed(
      {1'b0, chan_ctrl_i.ref_postpone_max}
  ) + 5'sd1);
  a_rmw_done_entry_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rmw_done.valid |-> (32'(rmw_done.entry) < CFG.queue_depth));
`endif

endmodule
