// ============================================================================
// stk_port_id_order.sv
// Per-ID acceptance order of transaction trackers
// ============================================================================

module stk_port_id_order #(
    parameter  int unsigned N     = 64,
    parameter  int unsigned ID_W  = 8,
    localparam int unsigned IDX_W = (N <= 1) ? 1 : $clog2(N)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             alloc_i,
    input  logic [IDX_W-1:0] alloc_index_i,
    input  logic [ ID_W-1:0] alloc_id_i,
    input  logic             free_i,
    input  logic [IDX_W-1:0] free_index_i,
    output logic [    N-1:0] valid_o,
    output logic [    N-1:0] head_o,
    output logic [ ID_W-1:0] id_o         [N],
    output logic [    N-1:0] next_valid_o,
    output logic [IDX_W-1:0] next_o       [N],
    output logic [IDX_W-1:0] prev_o       [N],
    output logic [    N-1:0] tail_match_o
);

  // Trackers of one ID form a list in acceptance order. A tracker is the head
  // of its ID when no older tracker of the ID is still valid.
  logic [    N-1:0] valid_q;
  logic [    N-1:0] head_q;
  logic [    N-1:0] tail_q;
  logic [    N-1:0] next_valid_q;
  logic [IDX_W-1:0] next_q       [N];
  logic [IDX_W-1:0] prev_q       [N];
  logic [ ID_W-1:0] id_q         [N];

  // ---- Tail match ------------------------------------------------------------

  logic [    N-1:0] tail_match;
  logic [IDX_W-1:0] tail_index;
  logic             tail_found;
  logic             tail_leaving;

  always_comb begin
    tail_index = '0;
    for (int unsigned i = 0; i < N; i++) begin
      tail_match[i] = valid_q[i] && tail_q[i] && (id_q[i] == alloc_id_i);
      if (tail_match[i]) begin
        tail_index = tail_index | IDX_W'(i);
      end
    end
  end

  assign tail_found   = |tail_match;
  assign tail_leaving = free_i && tail_match[free_index_i];

  // ---- State -----------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      next_valid_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        // Link behind the current tail of the ID
        if (alloc_i && tail_match[i]) begin
          tail_q[i]       <= 1'b0;
          next_valid_q[i] <= 1'b1;
        end

        // Leave, and promote the successor
        if (free_i && 32'(free_index_i) == i) begin
          valid_q[i]      <= 1'b0;
          head_q[i]       <= 1'b0;
          tail_q[i]       <= 1'b0;
          next_valid_q[i] <= 1'b0;
        end
        if (free_i && next_valid_q[free_index_i] && 32'(next_q[free_index_i]) == i) begin
          head_q[i] <= 1'b1;
        end

        // Enter
        if (alloc_i && 32'(alloc_index_i) == i) begin
          valid_q[i]      <= 1'b1;
          head_q[i]       <= !tail_found || tail_leaving;
          tail_q[i]       <= 1'b1;
          next_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < N; i++) begin
      if (alloc_i && tail_match[i]) begin
        next_q[i] <= alloc_index_i;
      end
      if (alloc_i && 32'(alloc_index_i) == i) begin
        id_q[i]   <= alloc_id_i;
        prev_q[i] <= tail_index;
      end
    end
  end

  assign valid_o      = valid_q;
  assign head_o       = head_q;
  assign id_o         = id_q;
  assign next_valid_o = next_valid_q;
  assign next_o       = next_q;
  assign tail_match_o = tail_match;

  // A tracker whose predecessor has left is the head of its ID, so a stale
  // predecessor index is harmless to any user that also checks the head.
  assign prev_o       = prev_q;

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !valid_q[alloc_index_i]);
  a_free_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_i |-> valid_q[free_index_i] && head_q[free_index_i]);
  a_one_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> $onehot0(tail_match));
  a_not_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_i && free_i |-> alloc_index_i != free_index_i);

  for (genvar i = 0; i < N; i++) begin : g_prev_check
    a_prev_links :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_q[i] && !head_q[i] |->
                     valid_q[prev_q[i]] && next_valid_q[prev_q[i]] &&
                     32'(next_q[prev_q[i]]) == i);
  end
`endif

endmodule
