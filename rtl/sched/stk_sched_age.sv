// ============================================================================
// stk_sched_age.sv
// Age matrix with oldest-first selects
// ============================================================================

module stk_sched_age #(
    parameter  int unsigned DEPTH   = 64,
    parameter  int unsigned SELECTS = 2,
    localparam int unsigned IDX_W   = stk_pkg::stk_clog2(DEPTH)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          alloc_i,
    input  logic [  IDX_W-1:0]            alloc_index_i,
    input  logic [SELECTS-1:0][DEPTH-1:0] request_i,
    output logic [SELECTS-1:0][DEPTH-1:0] grant_o,
    output logic [  DEPTH-1:0]            first_o      [DEPTH]
);

  typedef logic [DEPTH-1:0] entry_vec_t;

  // first_q[i][j] is set when entry i was allocated before entry j. Only bits
  // j > i are stored, because the pair relation is antisymmetric. The bits at
  // and below the diagonal are held at zero and drop out in synthesis.
  entry_vec_t first_q[DEPTH];
  entry_vec_t alloc_onehot;

  function automatic entry_vec_t above(input int unsigned i);
    return ~((entry_vec_t'(1) << (i + 1)) - entry_vec_t'(1));
  endfunction

  assign alloc_onehot = entry_vec_t'(1) << alloc_index_i;

  // ---- Matrix update ---------------------------------------------------------
  // A new entry is younger than every other: its row clears and its column
  // sets.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        first_q[i] <= '0;
      end
    end else if (alloc_i) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (32'(alloc_index_i) == i) begin
          first_q[i] <= '0;
        end else begin
          first_q[i] <= (first_q[i] | alloc_onehot) & above(i);
        end
      end
    end
  end

  assign first_o = first_q;

  // ---- Oldest-first selects --------------------------------------------------
  // Entry i loses to a requester j < i that came first (first_q[j][i]) and to
  // a requester j > i that it did not come before (!first_q[i][j]).

  for (genvar s = 0; s < SELECTS; s++) begin : g_select
    entry_vec_t beaten_below;
    entry_vec_t beaten_above;

    always_comb begin
      beaten_below = '0;
      for (int unsigned j = 0; j < DEPTH; j++) begin
        if (request_i[s][j]) begin
          beaten_below = beaten_below | first_q[j];
        end
      end
      for (int unsigned i = 0; i < DEPTH; i++) begin
        beaten_above[i] = |(request_i[s] & ~first_q[i] & above(i));
      end
    end

    assign grant_o[s] = request_i[s] & ~beaten_below & ~beaten_above;
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar s = 0; s < SELECTS; s++) begin : g_check
    a_grant_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o[s]));
    a_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o[s] & ~request_i[s]) == '0);
  end
  a_alloc_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> (32'(alloc_index_i) < DEPTH));
`endif

endmodule
