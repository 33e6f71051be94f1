// ============================================================================
// stk_port_alloc.sv
// Free-index allocator over a bitmap
// ============================================================================

module stk_port_alloc #(
    parameter  int unsigned N     = 64,
    localparam int unsigned IDX_W = (N <= 1) ? 1 : $clog2(N)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    output logic             avail_o,
    output logic [IDX_W-1:0] index_o,
    input  logic             take_i,
    input  logic [    N-1:0] release_i,
    output logic [    N-1:0] used_o
);

  logic [N-1:0] free_q;
  logic [N-1:0] take_onehot;
  logic [N-1:0] first_onehot;

  stk_find_first #(
      .N(N)
  ) u_first (
      .vector_i(free_q),
      .onehot_o(first_onehot),
      .index_o (index_o),
      .any_o   (avail_o)
  );

  assign take_onehot = take_i ? first_onehot : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      free_q <= (free_q & ~take_onehot) | release_i;
    end
  end

  assign used_o = ~free_q;

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_take_when_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> avail_o);
  a_release_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (release_i & free_q) == '0);
`endif

endmodule
