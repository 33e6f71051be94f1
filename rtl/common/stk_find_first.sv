// ============================================================================
// stk_find_first.sv
// Lowest set bit of a vector, log depth
// ============================================================================

module stk_find_first #(
    parameter  int unsigned N     = 64,
    localparam int unsigned IDX_W = (N <= 1) ? 1 : $clog2(N)
) (
    input  logic [    N-1:0] vector_i,
    output logic [    N-1:0] onehot_o,
    output logic [IDX_W-1:0] index_o,
    output logic             any_o
);

  // ---- Prefix OR -------------------------------------------------------------

  logic [N-1:0] at_or_below;

  always_comb begin
    at_or_below = vector_i;
    for (int unsigned shift = 1; shift < N; shift = shift * 2) begin
      at_or_below = at_or_below | (at_or_below << shift);
    end
  end

  assign onehot_o = vector_i & ~(at_or_below << 1);
  assign any_o    = at_or_below[N-1];

  // ---- Encode ----------------------------------------------------------------

  always_comb begin
    for (int unsigned b = 0; b < IDX_W; b++) begin
      logic [N-1:0] has_bit;
      for (int unsigned i = 0; i < N; i++) begin
        has_bit[i] = ((i >> b) & 1) == 1;
      end
      index_o[b] = |(onehot_o & has_bit);
    end
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(vector_i)) begin
      a_onehot : assert ($onehot0(onehot_o));
      a_any : assert (any_o == (vector_i != '0));
    end
  end
`endif

endmodule
