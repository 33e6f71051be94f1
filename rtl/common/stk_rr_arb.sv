// ============================================================================
// stk_rr_arb.sv
// Round-robin arbiter with a rotating priority mask
// ============================================================================

module stk_rr_arb #(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = (N <= 1) ? 1 : $clog2(N)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [    N-1:0] req_i,
    input  logic             advance_i,
    output logic [    N-1:0] grant_o,
    output logic [IDX_W-1:0] grant_idx_o,
    output logic             grant_valid_o
);

  // Requesters above the last taken winner have priority. Both searches are
  // prefix trees, so the grant is log depth in N.
  logic [    N-1:0] above_q;
  logic [    N-1:0] masked_onehot;
  logic [    N-1:0] plain_onehot;
  logic [IDX_W-1:0] masked_index;
  logic [IDX_W-1:0] plain_index;
  logic             masked_any;
  logic             plain_any;

  stk_find_first #(
      .N(N)
  ) u_masked (
      .vector_i(req_i & above_q),
      .onehot_o(masked_onehot),
      .index_o (masked_index),
      .any_o   (masked_any)
  );

  stk_find_first #(
      .N(N)
  ) u_plain (
      .vector_i(req_i),
      .onehot_o(plain_onehot),
      .index_o (plain_index),
      .any_o   (plain_any)
  );

  assign grant_o       = masked_any ? masked_onehot : plain_onehot;
  assign grant_idx_o   = masked_any ? masked_index : plain_index;
  assign grant_valid_o = plain_any;

  // ---- Priority mask ---------------------------------------------------------

  logic [N-1:0] winner_and_above;

  always_comb begin
    winner_and_above = grant_o;
    for (int unsigned shift = 1; shift < N; shift = shift * 2) begin
      winner_and_above = winner_and_above | (winner_and_above << shift);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1;
    end else if (advance_i && grant_valid_o) begin
      above_q <= winner_and_above << 1;
    end
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_onehot_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
  a_grant_when_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|req_i) |-> (|grant_o));
`endif

endmodule
