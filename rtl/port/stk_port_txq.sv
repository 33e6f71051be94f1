// ============================================================================
// stk_port_txq.sv
// Accepted bursts queued per tenant ahead of the splitter
// ============================================================================

module stk_port_txq #(
    parameter  int unsigned N       = 128,
    parameter  type         data_t  = stk_port_pkg::stk_port_cmd_t,
    localparam int unsigned IDX_W   = (N <= 1) ? 1 : $clog2(N),
    localparam int unsigned TENANTS = stk_pkg::NUM_TENANTS
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Accepted burst, named by its tracker
    input  logic                push_i,
    input  logic  [  IDX_W-1:0] push_index_i,
    input  data_t               push_data_i,
    // Oldest burst of every tenant
    output logic  [TENANTS-1:0] head_valid_o,
    output data_t               head_o      [TENANTS],
    // Tenants whose head may start, one is taken when the splitter is free
    input  logic  [TENANTS-1:0] ready_i,
    input  logic                take_i,
    output logic                valid_o,
    output data_t               data_o,
    output logic                empty_o
);

  import stk_pkg::*;

  localparam int unsigned TEN_IW = $clog2(TENANTS);
  localparam int unsigned COUNT_W = $clog2(N + 1);
  localparam int unsigned WIDTH = $bits(data_t);

  // ==========================================================================
  // Choice of tenant
  // ==========================================================================

  logic [TENANTS-1:0] choice_onehot;
  logic [ TEN_IW-1:0] choice_tenant;
  logic               choice_valid;
  logic [TENANTS-1:0] pop;

  stk_rr_arb #(
      .N(TENANTS)
  ) u_choice (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (head_valid_o & ready_i),
      .advance_i    (take_i),
      .grant_o      (choice_onehot),
      .grant_idx_o  (choice_tenant),
      .grant_valid_o(choice_valid)
  );

  assign valid_o = choice_valid;
  assign data_o  = head_o[choice_tenant];
  assign pop     = (take_i && choice_valid) ? choice_onehot : '0;

  // ==========================================================================
  // Lists
  // ==========================================================================
  // Each tenant keeps its oldest burst in flops and the rest in the RAM at
  // their tracker index, linked by next_q. A tracker is reused only after its
  // burst has left the list, so the entry and its link are never overwritten
  // while queued.

  logic  [  IDX_W-1:0] next_q          [      N];
  logic  [COUNT_W-1:0] count_q         [TENANTS];
  logic  [  IDX_W-1:0] head_index_q    [TENANTS];
  logic  [  IDX_W-1:0] tail_index_q    [TENANTS];
  data_t               head_q          [TENANTS];
  logic                refill_q;
  logic  [ TEN_IW-1:0] refill_tenant_q;
  logic  [  WIDTH-1:0] ram_rd_data;
  logic                refill_en;
  logic  [  IDX_W-1:0] refill_index;
  logic                link_en;
  logic  [  IDX_W-1:0] link_from;
  logic  [TENANTS-1:0] push_to;
  logic  [TENANTS-1:0] push_head;

  for (genvar t = 0; t < TENANTS; t++) begin : g_push
    assign push_to[t] = push_i && 32'(push_data_i.tenant) == t;
    assign push_head[t] = push_to[t] && (count_q[t] == '0 || (pop[t] && count_q[t] == COUNT_W'(1)));
  end

  always_comb begin
    link_en   = 1'b0;
    link_from = '0;
    for (int unsigned t = 0; t < TENANTS; t++) begin
      if (push_to[t] && !push_head[t]) begin
        link_en   = 1'b1;
        link_from = tail_index_q[t];
      end
    end
  end

  // The next head is read in the cycle of the pop and used from the RAM
  // output in the cycle after, until it is captured.
  assign refill_en    = take_i && choice_valid && count_q[choice_tenant] > COUNT_W'(1);
  assign refill_index = next_q[head_index_q[choice_tenant]];

  always_ff @(posedge clk_i) begin
    if (link_en) begin
      next_q[link_from] <= push_index_i;
    end
  end

  stk_ram_1r1w #(
      .DEPTH(N),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (push_i),
      .wr_addr_i(push_index_i),
      .wr_data_i(WIDTH'(push_data_i)),
      .rd_en_i  (refill_en),
      .rd_addr_i(refill_index),
      .rd_data_o(ram_rd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_q        <= 1'b0;
      refill_tenant_q <= '0;
      for (int unsigned t = 0; t < TENANTS; t++) begin
        count_q[t]      <= '0;
        head_index_q[t] <= '0;
        tail_index_q[t] <= '0;
      end
    end else begin
      refill_q <= refill_en;
      if (refill_en) begin
        refill_tenant_q <= choice_tenant;
      end
      for (int unsigned t = 0; t < TENANTS; t++) begin
        count_q[t] <= count_q[t] + COUNT_W'(push_to[t]) - COUNT_W'(pop[t]);
        if (push_to[t]) begin
          tail_index_q[t] <= push_index_i;
        end
        if (push_head[t]) begin
          head_index_q[t] <= push_index_i;
        end else if (pop[t]) begin
          head_index_q[t] <= next_q[head_index_q[t]];
        end
      end
    end
  end

  // ---- Head data -------------------------------------------------------------

  for (genvar t = 0; t < TENANTS; t++) begin : g_head
    logic from_ram;

    assign from_ram        = refill_q && 32'(refill_tenant_q) == t;
    assign head_valid_o[t] = (count_q[t] != '0);
    assign head_o[t]       = from_ram ? data_t'(ram_rd_data) : head_q[t];

    always_ff @(posedge clk_i) begin
      if (push_head[t]) begin
        head_q[t] <= push_data_i;
      end else if (from_ram) begin
        head_q[t] <= data_t'(ram_rd_data);
      end
    end
  end

  always_comb begin
    empty_o = 1'b1;
    for (int unsigned t = 0; t < TENANTS; t++) begin
      if (count_q[t] != '0) begin
        empty_o = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [TENANTS-1:0] count_over;

  always_comb begin
    for (int unsigned t = 0; t < TENANTS; t++) begin
      count_over[t] = 32'(count_q[t]) + 32'(push_to[t]) > N;
    end
  end

  a_count_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_over == '0);
  a_refill_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refill_q |-> count_q[refill_tenant_q] != '0);
  a_head_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take_i && choice_valid |->
                   32'(data_o.tracker) == 32'(head_index_q[choice_tenant]));
  a_head_tenant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   choice_valid |-> data_o.tenant == choice_tenant);

  // ---- Trackers queued, for the push check -----------------------------------
  // The links and the RAM have no reset, so a push of a queued tracker would
  // corrupt a list and later read an entry never written.

  logic [N-1:0] queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (push_i && 32'(push_index_i) == i) begin
          queued_q[i] <= 1'b1;
        end else if (take_i && choice_valid && 32'(head_index_q[choice_tenant]) == i) begin
          queued_q[i] <= 1'b0;
        end
      end
    end
  end

  a_push_unqueued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !queued_q[push_index_i]);
`endif

endmodule
