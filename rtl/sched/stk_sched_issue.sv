// ============================================================================
// stk_sched_issue.sv
// Issue effects, credits and read return
// ============================================================================

module stk_sched_issue
  import stk_pkg::*;
  import stk_sched_pkg::*;
#(
    parameter  int unsigned DEPTH       = 64,
    parameter  int unsigned RMW_DEPTH   = 16,
    parameter  int unsigned RSP_CREDITS = 32,
    parameter  type         tag_t       = stk_pkg::stk_rd_tag_t,
    localparam int unsigned IDX_W       = stk_clog2(DEPTH),
    localparam int unsigned RMW_IDX_W   = stk_clog2(RMW_DEPTH)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                   [           5:0] rl_i,
    // per-entry views
    input  logic                   [     DEPTH-1:0] entry_is_read,
    input  logic                   [     DEPTH-1:0] entry_is_rmw,
    input  logic                   [     DEPTH-1:0] phase_read,
    input  logic                   [     DEPTH-1:0] phase_write,
    input  logic                   [ RMW_IDX_W-1:0] rmw_free_index,
    // picked entry
    input  logic                   [     DEPTH-1:0] col_grant,
    input  logic                                    col_fire,
    input  logic                                    col_is_rd,
    input  logic                                    col_is_rmw,
    input  logic                                    col_scrub,
    input  logic                   [     IDX_W-1:0] col_index,
    input  bank_id_t                                col_bank,
    input  logic                   [     COL_W-1:0] col_column,
    input  logic                   [    PORT_W-1:0] col_port,
    input  logic                   [RSP_SLOT_W-1:0] col_rsp_slot,
    input  logic                   [RMW_SLOT_W-1:0] col_rmw_slot,
    input  logic                   [     ROW_W-1:0] col_row,
    // issue effects
    output logic                   [     DEPTH-1:0] release_vec,
    output logic                   [     DEPTH-1:0] read_done_vec,
    output logic                   [     DEPTH-1:0] rmw_read_vec,
    output logic                                    rd_plain_fire,
    output logic                                    rmw_read_fire,
    // credits
    input  logic                                    rsp_credit_return_i,
    input  stk_pkg::stk_rmw_evt_t                   rmw_free_i,
    output logic                                    credit_avail,
    output logic                   [ RMW_DEPTH-1:0] rmw_busy_q,
    // write issue and RMW
    output stk_pkg::stk_wr_issue_t                  wr_issue_o,
    input  stk_pkg::stk_rmw_done_t                  rmw_done_i,
    // read return
    output logic                                    rd_return_valid_o,
    output tag_t                                    rd_return_tag_o,
    output logic                                    rdret_empty
);

  localparam int unsigned CREDIT_W = $clog2(RSP_CREDITS + 1);
  localparam int unsigned MAX_RL = 33;

  typedef logic [DEPTH-1:0] entry_vec_t;

  // ==========================================================================
  // Issue effects
  // ==========================================================================

  entry_vec_t skip_vec;

  // A skipped scrub retires at its merge result, which frees the entry and
  // releases its dependents in the same way as a final command.
  always_comb begin
    skip_vec = '0;
    skip_vec[rmw_done_i.entry[IDX_W-1:0]] = rmw_done_i.valid && rmw_done_i.skip;
  end

  assign release_vec   = (col_grant & (entry_is_read | phase_write)) | skip_vec;
  assign read_done_vec = (col_grant & entry_is_read) | skip_vec;
  assign rmw_read_vec  = col_grant & entry_is_rmw & phase_read;
  assign rd_plain_fire = |(col_grant & entry_is_read);
  assign rmw_read_fire = |rmw_read_vec;

  always_comb begin
    wr_issue_o          = '0;
    wr_issue_o.valid    = col_fire && !col_is_rd;
    wr_issue_o.entry    = ENTRY_W'(col_index);
    wr_issue_o.rmw      = col_is_rmw;
    wr_issue_o.rmw_slot = col_rmw_slot;
  end

  // ==========================================================================
  // Credits
  // ==========================================================================

  logic [CREDIT_W-1:0] credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q   <= CREDIT_W'(RSP_CREDITS);
      rmw_busy_q <= '0;
    end else begin
      credit_q <= credit_q - CREDIT_W'(rd_plain_fire) + CREDIT_W'(rsp_credit_return_i);
      if (rmw_free_i.valid) begin
        rmw_busy_q[rmw_free_i.slot[RMW_IDX_W-1:0]] <= 1'b0;
      end
      if (rmw_read_fire) begin
        rmw_busy_q[rmw_free_index] <= 1'b1;
      end
    end
  end

  assign credit_avail = (credit_q != '0);

  // ==========================================================================
  // Read return
  // ==========================================================================

  tag_t push_tag;

  always_comb begin
    push_tag = '0;
    push_tag.rmw = col_is_rmw;
    push_tag.port = col_port;
    push_tag.slot = col_rsp_slot;
    push_tag.entry = ENTRY_W'(col_index);
    push_tag.rmw_slot = col_is_rmw ? RMW_SLOT_W'(rmw_free_index) : '0;
    push_tag.scrub = col_scrub;
    push_tag.loc = '{
        bank_group: col_bank[BANK_ID_W-1:BA_W],
        bank: col_bank[BA_W-1:0],
        row: col_row,
        column: col_column
    };
  end

  stk_sched_rdret #(
      .tag_t (tag_t),
      .MAX_RL(MAX_RL)
  ) u_rdret (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (col_fire && col_is_rd),
      .push_tag_i(push_tag),
      .rl_i      (rl_i),
      .valid_o   (rd_return_valid_o),
      .tag_o     (rd_return_tag_o),
      .empty_o   (rdret_empty)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // ---- Events ----------------------------------------------------------------
  a_rmw_free_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rmw_free_i.valid |-> rmw_busy_q[rmw_free_i.slot[RMW_IDX_W-1:0]]);

  // ---- Credits ---------------------------------------------------------------
  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credit_q) <= RSP_CREDITS);
  a_credit_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_credit_return_i |-> (32'(credit_q) < RSP_CREDITS) || rd_plain_fire);
`endif

endmodule
