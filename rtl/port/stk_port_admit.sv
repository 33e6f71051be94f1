// ============================================================================
// stk_port_admit.sv
// Read lines not yet admitted, per tracker
// ============================================================================

module stk_port_admit #(
    parameter  stk_pkg::stk_cfg_t CFG       = stk_pkg::STK_CFG_AXI,
    localparam int unsigned       TRK_N     = CFG.rd_outstanding,
    localparam int unsigned       SLOTS     = CFG.rd_outstanding,
    localparam int unsigned       GRANT_N   = CFG.num_channels,
    localparam int unsigned       TRK_IW    = (TRK_N <= 1) ? 1 : $clog2(TRK_N),
    localparam int unsigned       SLOT_W    = (SLOTS <= 1) ? 1 : $clog2(SLOTS),
    localparam int unsigned       PENDING_W = $clog2(SLOTS + 1)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // Line split
    input  logic                 link_i,
    input  logic [   TRK_IW-1:0] link_tracker_i,
    // Lines granted by admission, one per channel
    input  logic [  GRANT_N-1:0] grant_i,
    input  logic [   SLOT_W-1:0] grant_slot_i  [GRANT_N],
    // Line found outside the window
    input  logic                 refuse_i,
    input  logic [   SLOT_W-1:0] refuse_slot_i,
    // Owner of every slot, from the line lists
    input  logic [   TRK_IW-1:0] slot_owner_i  [  SLOTS],
    // Every line split so far has been admitted or refused
    output logic [    TRK_N-1:0] admitted_o,
    output logic [PENDING_W-1:0] pending_o     [  TRK_N]
);

  localparam int unsigned EVENT_N = GRANT_N + 1;
  localparam int unsigned EVENT_CW = $clog2(EVENT_N + 1);

  // ==========================================================================
  // Events, registered
  // ==========================================================================
  // Grants arrive late from the admission arbiters, so each is registered
  // before its owner is looked up. A slot keeps its owner for at least two
  // cycles after its grant or refusal, because its line must land, be sent
  // and its slot be split again, so the lookup in the next cycle is safe.

  logic [EVENT_N-1:0] event_valid_q;
  logic [ SLOT_W-1:0] event_slot_q  [EVENT_N];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= '0;
    end else begin
      event_valid_q <= {refuse_i, grant_i};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < GRANT_N; e++) begin
      if (grant_i[e]) begin
        event_slot_q[e] <= grant_slot_i[e];
      end
    end
    if (refuse_i) begin
      event_slot_q[GRANT_N] <= refuse_slot_i;
    end
  end

  // ==========================================================================
  // Counts per tracker
  // ==========================================================================

  logic [   TRK_IW-1:0] event_owner [EVENT_N];
  logic [PENDING_W-1:0] pending_q   [  TRK_N];
  logic [ EVENT_CW-1:0] done_count  [  TRK_N];
  logic [    TRK_N-1:0] link_onehot;

  always_comb begin
    for (int unsigned e = 0; e < EVENT_N; e++) begin
      event_owner[e] = slot_owner_i[event_slot_q[e]];
    end
  end

  assign link_onehot = link_i ? (TRK_N'(1) << link_tracker_i) : '0;

  always_comb begin
    for (int unsigned t = 0; t < TRK_N; t++) begin
      done_count[t] = '0;
      for (int unsigned e = 0; e < EVENT_N; e++) begin
        done_count[t] += EVENT_CW'(event_valid_q[e] && 32'(event_owner[e]) == t);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < TRK_N; t++) begin
        pending_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < TRK_N; t++) begin
        pending_q[t] <= pending_q[t] + PENDING_W'(link_onehot[t]) - PENDING_W'(done_count[t]);
      end
    end
  end

  for (genvar t = 0; t < TRK_N; t++) begin : g_admitted
    assign admitted_o[t] = (pending_q[t] == '0);
  end

  assign pending_o = pending_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [31:0] pending_sum;

  always_comb begin
    pending_sum = '0;
    for (int unsigned t = 0; t < TRK_N; t++) begin
      pending_sum += 32'(pending_q[t]);
    end
  end

  // Every pending line holds its own slot
  a_pending_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_sum <= SLOTS);

  for (genvar t = 0; t < TRK_N; t++) begin : g_assert
    a_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(done_count[t]) <= 32'(pending_q[t]) + 32'(link_onehot[t]));
  end
`endif

endmodule
