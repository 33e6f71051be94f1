// ============================================================================
// stk_rr_arb.sv
// Round-robin arbiter with a rotating priority pointer
// ============================================================================

module stk_rr_arb #(
    parameter int unsigned N = 4,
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

  // The pointer marks the highest-priority requester. After a grant that is
  // taken (advance_i), the requester after the winner gets top priority.
  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_req = req_i & mask_q;

  // Lowest set bit of each vector
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant  = req_i & (~req_i + 1'b1);

  assign grant_o       = (|masked_req) ? masked_grant : plain_grant;
  assign grant_valid_o = |req_i;

  always_comb begin
    grant_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant_o[i]) begin
        grant_idx_o = IDX_W'(i);
      end
    end
  end

  // ---- Priority pointer ------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && grant_valid_o) begin
      // Every requester above the winner keeps priority next time
      mask_q <= ~((grant_o << 1) - 1'b1);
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
