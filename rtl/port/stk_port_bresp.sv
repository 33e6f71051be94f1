// ============================================================================
// stk_port_bresp.sv
// AXI write trackers and per-ID write response order
// ============================================================================

module stk_port_bresp #(
    parameter  stk_pkg::stk_cfg_t CFG    = stk_pkg::STK_CFG_AXI,
    localparam int unsigned       TRK_N  = CFG.wr_outstanding,
    localparam int unsigned       TRK_IW = (TRK_N <= 1) ? 1 : $clog2(TRK_N)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Tracker allocation at AW
    output logic                                     alloc_avail_o,
    output logic                 [       TRK_IW-1:0] alloc_index_o,
    input  logic                                     alloc_i,
    input  logic                 [stk_pkg::ID_W-1:0] alloc_id_i,
    input  stk_pkg::stk_tenant_t                     alloc_tenant_i,
    output logic                                     alloc_conflict_o,
    // Line split
    input  logic                                     split_i,
    input  logic                 [       TRK_IW-1:0] split_tracker_i,
    input  logic                                     split_last_i,
    // Line admitted into a channel
    input  logic                                     grant_i,
    input  logic                 [       TRK_IW-1:0] grant_tracker_i,
    // Line outside the window
    input  logic                                     decerr_i,
    input  logic                 [       TRK_IW-1:0] decerr_tracker_i,
    // B channel
    output logic                                     b_valid_o,
    input  logic                                     b_ready_i,
    output stk_pkg::stk_axi_b_t                      b_o,
    output logic                                     idle_o
);

  import stk_pkg::*;
  import stk_port_pkg::*;

  localparam int unsigned B_DEPTH = 2;

  // ---- Trackers --------------------------------------------------------------

  logic [ TRK_N-1:0] trk_used;
  logic [ TRK_N-1:0] trk_valid;
  logic [ TRK_N-1:0] trk_head;
  logic [  ID_W-1:0] trk_id            [TRK_N];
  logic [TRK_IW-1:0] trk_prev          [TRK_N];
  logic [ TRK_N-1:0] split_done;
  logic              trk_release;
  logic [TRK_IW-1:0] trk_release_index;

  stk_port_tracker #(
      .N   (TRK_N),
      .ID_W(ID_W)
  ) u_tracker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_avail_o   (alloc_avail_o),
      .alloc_index_o   (alloc_index_o),
      .alloc_i         (alloc_i),
      .alloc_id_i      (alloc_id_i),
      .alloc_tenant_i  (alloc_tenant_i),
      .alloc_conflict_o(alloc_conflict_o),
      .split_i         (split_i),
      .split_index_i   (split_tracker_i),
      .split_last_i    (split_last_i),
      .free_i          (trk_release),
      .free_index_i    (trk_release_index),
      .used_o          (trk_used),
      .valid_o         (trk_valid),
      .head_o          (trk_head),
      .id_o            (trk_id),
      .prev_o          (trk_prev),
      .split_done_o    (split_done)
  );

  // ---- Lines still to admit --------------------------------------------------
  // A burst is done once every split line has been admitted or refused and
  // its last line has been split.

  logic [BEATS_W-1:0] pending_q[TRK_N];
  logic [  TRK_N-1:0] decerr_q;
  logic [  TRK_N-1:0] done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < TRK_N; t++) begin
        pending_q[t] <= '0;
      end
      decerr_q <= '0;
    end else begin
      for (int unsigned t = 0; t < TRK_N; t++) begin
        logic add;
        logic sub_grant;
        logic sub_decerr;
        add        = split_i && 32'(split_tracker_i) == t;
        sub_grant  = grant_i && 32'(grant_tracker_i) == t;
        sub_decerr = decerr_i && 32'(decerr_tracker_i) == t;
        pending_q[t] <= pending_q[t] + BEATS_W'(add) - BEATS_W'(sub_grant) - BEATS_W'(sub_decerr);

        if (alloc_i && 32'(alloc_index_o) == t) begin
          decerr_q[t] <= 1'b0;
        end
        if (sub_decerr) begin
          decerr_q[t] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < TRK_N; t++) begin
      done[t] = trk_valid[t] && trk_head[t] && split_done[t] && (pending_q[t] == '0);
    end
  end

  // ---- Response --------------------------------------------------------------

  logic       [            TRK_N-1:0] pick_onehot;
  logic       [           TRK_IW-1:0] pick_index;
  logic                               pick_valid;
  logic                               b_full;
  logic                               b_empty;
  stk_axi_b_t                         b_push;
  logic       [$clog2(B_DEPTH+1)-1:0] unused_b_count;

  stk_rr_arb #(
      .N(TRK_N)
  ) u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (done),
      .advance_i    (trk_release),
      .grant_o      (pick_onehot),
      .grant_idx_o  (pick_index),
      .grant_valid_o(pick_valid)
  );

  assign trk_release       = pick_valid && !b_full;
  assign trk_release_index = pick_index;

  assign b_push.id         = trk_id[pick_index];
  assign b_push.resp       = decerr_q[pick_index] ? RESP_DECERR : RESP_OKAY;

  stk_fifo #(
      .data_t(stk_axi_b_t),
      .DEPTH (B_DEPTH)
  ) u_b (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (trk_release),
      .push_data_i(b_push),
      .full_o     (b_full),
      .pop_i      (b_valid_o && b_ready_i),
      .pop_data_o (b_o),
      .empty_o    (b_empty),
      .count_o    (unused_b_count)
  );

  assign b_valid_o = !b_empty;

  // Responses wait for the head of their ID, so no look-ahead is needed
  logic [TRK_IW-1:0] unused_prev[TRK_N];
  assign unused_prev = trk_prev;
  assign idle_o      = (trk_used == '0) && b_empty;

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_grant_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant_i |-> trk_valid[grant_tracker_i] && pending_q[grant_tracker_i] != '0);
  a_decerr_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decerr_i |-> trk_valid[decerr_tracker_i] && pending_q[decerr_tracker_i] != '0);
  a_two_done_same :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant_i && decerr_i && grant_tracker_i == decerr_tracker_i |->
                   32'(pending_q[grant_tracker_i]) >= 2);
  a_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid_o && !b_ready_i |=> b_valid_o && $stable(
      b_o
  ));
  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick_onehot));
`endif

endmodule
