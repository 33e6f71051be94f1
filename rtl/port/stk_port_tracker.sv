// ============================================================================
// stk_port_tracker.sv
// Transaction trackers with per-ID order and split state
// ============================================================================

module stk_port_tracker #(
    parameter  int unsigned N     = 64,
    parameter  int unsigned ID_W  = 8,
    localparam int unsigned IDX_W = (N <= 1) ? 1 : $clog2(N)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Allocation at acceptance
    output logic                             alloc_avail_o,
    output logic                 [IDX_W-1:0] alloc_index_o,
    input  logic                             alloc_i,
    input  logic                 [ ID_W-1:0] alloc_id_i,
    input  stk_pkg::stk_tenant_t             alloc_tenant_i,
    output logic                             alloc_conflict_o,
    // Line split
    input  logic                             split_i,
    input  logic                 [IDX_W-1:0] split_index_i,
    input  logic                             split_last_i,
    // Release
    input  logic                             free_i,
    input  logic                 [IDX_W-1:0] free_index_i,
    // Tracker state
    output logic                 [    N-1:0] used_o,
    output logic                 [    N-1:0] valid_o,
    output logic                 [    N-1:0] head_o,
    output logic                 [ ID_W-1:0] id_o            [N],
    output logic                 [IDX_W-1:0] prev_o          [N],
    output logic                 [    N-1:0] split_done_o
);

  import stk_pkg::*;

  // ---- Allocation and ID order -----------------------------------------------

  logic [    N-1:0] free_onehot;
  logic [    N-1:0] tail_match;
  logic [    N-1:0] unused_next_valid;
  logic [IDX_W-1:0] unused_next       [N];

  assign free_onehot = free_i ? (N'(1) << free_index_i) : '0;

  stk_port_alloc #(
      .N(N)
  ) u_alloc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .avail_o  (alloc_avail_o),
      .index_o  (alloc_index_o),
      .take_i   (alloc_i),
      .release_i(free_onehot),
      .used_o   (used_o)
  );

  // Successors are found from the predecessor indices, so next is not used
  stk_port_id_order #(
      .N   (N),
      .ID_W(ID_W)
  ) u_id_order (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_i      (alloc_i),
      .alloc_index_i(alloc_index_o),
      .alloc_id_i   (alloc_id_i),
      .free_i       (free_i),
      .free_index_i (free_index_i),
      .valid_o      (valid_o),
      .head_o       (head_o),
      .id_o         (id_o),
      .next_valid_o (unused_next_valid),
      .next_o       (unused_next),
      .prev_o       (prev_o),
      .tail_match_o (tail_match)
  );

  // ---- One tenant per ID -----------------------------------------------------
  // Every outstanding transaction of an ID has one tenant, so checking the
  // youngest of the ID is enough.

  stk_tenant_t         tenant_q     [N];
  logic        [N-1:0] tenant_clash;

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      tenant_q[alloc_index_o] <= alloc_tenant_i;
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < N; t++) begin
      tenant_clash[t] = tail_match[t] && (tenant_q[t] != alloc_tenant_i);
    end
  end

  assign alloc_conflict_o = |tenant_clash;

  // ---- Split state -----------------------------------------------------------

  logic [N-1:0] split_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_done_q <= '0;
    end else begin
      for (int unsigned t = 0; t < N; t++) begin
        if (alloc_i && 32'(alloc_index_o) == t) begin
          split_done_q[t] <= 1'b0;
        end
        if (split_i && split_last_i && 32'(split_index_i) == t) begin
          split_done_q[t] <= 1'b1;
        end
      end
    end
  end

  assign split_done_o = split_done_q;

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_alloc_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> alloc_avail_o);
  a_alloc_one_tenant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !alloc_conflict_o);
  a_split_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   split_i |-> valid_o[split_index_i] && !split_done_q[split_index_i]);
  a_free_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_i |-> valid_o[free_index_i]);
  a_used_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used_o == valid_o);
`endif

endmodule
