// ============================================================================
// stk_sched_live_cover.sv
// Reachability of the bounded-wait harness within the BMC depth
// ============================================================================

module stk_sched_live_cover #(
    parameter int unsigned QUEUE_DEPTH = 2,
    parameter int unsigned RMW_SLOTS   = 1,
    parameter int unsigned RSP_CREDITS = 1,
    parameter int unsigned COVER_WAIT  = 25,
    parameter int unsigned COVER_CYCLE = 49
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       enq_valid_i,
    input logic                                       enq_write_i,
    input logic                                       enq_partial_i,
    input logic                                       enq_scrub_i,
    input logic                                       enq_lc_i,
    input logic                                       enq_bank_i,
    input logic                                       enq_row_i,
    input logic                                       enq_column_i,
    input logic                                       rmw_done_valid_i,
    input logic [stk_pkg::stk_clog2(QUEUE_DEPTH)-1:0] rmw_done_entry_i,
    input logic                                       rmw_done_skip_i,
    input logic                                       wbuf_free_valid_i,
    input logic [stk_pkg::stk_clog2(QUEUE_DEPTH)-1:0] wbuf_free_entry_i,
    input logic                                       track_i
);

  localparam int unsigned CYCLE_W = 8;

  stk_sched_live_fv #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .RMW_SLOTS  (RMW_SLOTS),
      .RSP_CREDITS(RSP_CREDITS)
  ) u_harness (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enq_valid_i      (enq_valid_i),
      .enq_write_i      (enq_write_i),
      .enq_partial_i    (enq_partial_i),
      .enq_scrub_i      (enq_scrub_i),
      .enq_lc_i         (enq_lc_i),
      .enq_bank_i       (enq_bank_i),
      .enq_row_i        (enq_row_i),
      .enq_column_i     (enq_column_i),
      .rmw_done_valid_i (rmw_done_valid_i),
      .rmw_done_entry_i (rmw_done_entry_i),
      .rmw_done_skip_i  (rmw_done_skip_i),
      .wbuf_free_valid_i(wbuf_free_valid_i),
      .wbuf_free_entry_i(wbuf_free_entry_i),
      .track_i          (track_i)
  );

  // ---- Cycles since reset ---------------------------------------------------------

  logic [CYCLE_W-1:0] cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else if (cycle_q != '1) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // ---- Reservation ------------------------------------------------------------------

  logic resv_blocks;
  logic resv_served;

  assign resv_blocks = u_harness.resv_active &&
      ((u_harness.dut.u_policies.u_resv.younger_q & u_harness.sh_pend_q) != '0);
  assign resv_served = u_harness.resv_active && u_harness.col_final &&
      (u_harness.col_index == u_harness.resv_index);

  // ==========================================================================
  // Cover points
  // ==========================================================================

  c_long_wait :
  cover property (@(posedge clk_i) rst_ni && (32'(u_harness.track_wait_q) >= COVER_WAIT));
  c_resv_blocks :
  cover property (@(posedge clk_i) rst_ni && resv_blocks);
  c_resv_served :
  cover property (@(posedge clk_i) rst_ni && resv_served);
  c_last_cycle :
  cover property (@(posedge clk_i) rst_ni && u_harness.col_final && (32'(cycle_q) == COVER_CYCLE));

endmodule
