// ============================================================================
// stk_sched_pick.sv
// Select by priority level, then age
// ============================================================================

module stk_sched_pick #(
    parameter int unsigned DEPTH   = 64,
    parameter int unsigned LEVEL_W = 2
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [  DEPTH-1:0] request_i,
    input  logic [LEVEL_W-1:0] level_i  [DEPTH],
    input  logic [  DEPTH-1:0] first_i  [DEPTH],
    output logic [  DEPTH-1:0] grant_o
);

  typedef logic [DEPTH-1:0] entry_vec_t;

  // ---- Rank matrix -------------------------------------------------------------
  // outranks[j][i] is set when entry j goes before entry i: a higher level, or
  // the same level and allocated first. Levels and ages are registered, so the
  // matrix settles while the request vector is still being formed, and the
  // select below has the depth of a plain oldest-first select.

  entry_vec_t outranks[DEPTH];

  for (genvar j = 0; j < DEPTH; j++) begin : g_rank
    entry_vec_t rank_row;

    always_comb begin
      for (int i = 0; i < DEPTH; i++) begin
        logic older;
        if (int'(j) < i) begin
          older = first_i[j][i];
        end else if (int'(j) > i) begin
          older = !first_i[i][j];
        end else begin
          older = 1'b0;
        end
        rank_row[i] = (int'(j) != i) &&
            ((level_i[j] > level_i[i]) || ((level_i[j] == level_i[i]) && older));
      end
    end

    assign outranks[j] = rank_row;
  end

  // ---- Select ------------------------------------------------------------------

  entry_vec_t beaten;

  always_comb begin
    beaten = '0;
    for (int unsigned j = 0; j < DEPTH; j++) begin
      if (request_i[j]) begin
        beaten = beaten | outranks[j];
      end
    end
  end

  assign grant_o = request_i & ~beaten;

  // ---- Assertions --------------------------------------------------------------
`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  a_grant_when_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (request_i != '0) |-> (grant_o != '0));
`endif

endmodule
