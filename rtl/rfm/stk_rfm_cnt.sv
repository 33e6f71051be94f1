// ============================================================================
// stk_rfm_cnt.sv
// Per-tenant ACT and mitigation trigger counts
// ============================================================================

module stk_rfm_cnt #(
    parameter  stk_pkg::stk_cfg_t CFG         = stk_pkg::STK_CFG_AXI,
    localparam int unsigned       NUM_CH      = CFG.num_channels,
    localparam int unsigned       NUM_TENANTS = CFG.num_tenants
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  stk_rfm_pkg::stk_rfm_evt_t                                   evt_i        [     NUM_CH],
    input  logic                                                        snapshot_i,
    input  logic                                                        clear_i,
    input  logic                      [stk_rfm_pkg::TENANT_COUNT_W-1:0] drfm_limit_i [NUM_TENANTS],
    output logic                      [                NUM_TENANTS-1:0] limit_o,
    input  logic                      [          stk_pkg::TENANT_W-1:0] read_tenant_i,
    input  logic                      [                            1:0] read_kind_i,
    output logic                      [stk_rfm_pkg::TENANT_COUNT_W-1:0] read_data_o
);

  import stk_pkg::*;
  import stk_rfm_pkg::*;

  localparam int unsigned NUM_KINDS = 3;
  localparam int unsigned KIND_ACTS = 0;
  localparam int unsigned KIND_RFMS = 1;
  localparam int unsigned KIND_DRFMS = 2;
  localparam int unsigned INC_W = $clog2(NUM_CH + 1);

  typedef logic [TENANT_COUNT_W-1:0] count_t;

  // ---- Events by kind --------------------------------------------------------

  stk_rfm_tenant_evt_t kind_evt[NUM_KINDS][NUM_CH];

  for (genvar c = 0; c < NUM_CH; c++) begin : g_kind_evt
    assign kind_evt[KIND_ACTS][c]  = evt_i[c].act;
    assign kind_evt[KIND_RFMS][c]  = evt_i[c].rfm_trigger;
    assign kind_evt[KIND_DRFMS][c] = evt_i[c].drfm_trigger;
  end

  // ---- Increments ------------------------------------------------------------
  // One event of each kind per channel, summed per tenant

  logic [NUM_KINDS-1:0][NUM_TENANTS-1:0][INC_W-1:0] inc;

  always_comb begin
    inc = '0;
    for (int unsigned k = 0; k < NUM_KINDS; k++) begin
      for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
        for (int unsigned c = 0; c < NUM_CH; c++) begin
          inc[k][t] = inc[k][t] + INC_W'(kind_evt[k][c].valid && (32'(kind_evt[k][c].tenant) == t));
        end
      end
    end
  end

  // ---- Live and snapshot counts ----------------------------------------------
  // The CNT_CTRL write acts in its access phase. The snapshot takes the live
  // counts, which hold the events before that cycle, and a clear restarts
  // them from the events of that cycle.

  count_t [NUM_KINDS-1:0][NUM_TENANTS-1:0] live_q;
  count_t [NUM_KINDS-1:0][NUM_TENANTS-1:0] snap_q;
  count_t [NUM_KINDS-1:0][NUM_TENANTS-1:0] live_next;

  for (genvar k = 0; k < NUM_KINDS; k++) begin : g_kind
    for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
      logic [TENANT_COUNT_W:0] sum;

      assign sum = {1'b0, live_q[k][t]} + (TENANT_COUNT_W + 1)'(inc[k][t]);

      // Counts saturate at their largest value
      always_comb begin
        if (clear_i) begin
          live_next[k][t] = count_t'(inc[k][t]);
        end else if (sum[TENANT_COUNT_W]) begin
          live_next[k][t] = '1;
        end else begin
          live_next[k][t] = sum[TENANT_COUNT_W-1:0];
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          live_q[k][t] <= '0;
        end else begin
          live_q[k][t] <= live_next[k][t];
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          snap_q[k][t] <= '0;
        end else if (snapshot_i) begin
          snap_q[k][t] <= live_q[k][t];
        end
      end
    end
  end

  // ---- DRFM limit ------------------------------------------------------------
  // Judged in the cycle of the triggers, on the live count that includes them

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_limit
    assign limit_o[t] = (inc[KIND_DRFMS][t] != '0) && (live_next[KIND_DRFMS][t] > drfm_limit_i[t]);
  end

  // ---- Read data -------------------------------------------------------------

  always_comb begin
    read_data_o = '0;
    if ((32'(read_kind_i) < NUM_KINDS) && (32'(read_tenant_i) < NUM_TENANTS)) begin
      read_data_o = snap_q[read_kind_i][read_tenant_i];
    end
  end

  // Saturation flags are taken by stk_rfm_regs
  logic unused_evt;

  always_comb begin
    unused_evt = 1'b0;
    for (int unsigned c = 0; c < NUM_CH; c++) begin
      unused_evt = unused_evt ^ evt_i[c].raa_saturated ^ evt_i[c].est_saturated;
    end
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NUM_KINDS-1:0][31:0] events_seen;
  logic [NUM_KINDS-1:0][31:0] events_summed;

  always_comb begin
    for (int unsigned k = 0; k < NUM_KINDS; k++) begin
      events_seen[k]   = '0;
      events_summed[k] = '0;
      for (int unsigned c = 0; c < NUM_CH; c++) begin
        events_seen[k] += 32'(kind_evt[k][c].valid);
      end
      for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
        events_summed[k] += 32'(inc[k][t]);
      end
    end
  end

  initial assert (NUM_TENANTS <= stk_pkg::NUM_TENANTS && NUM_TENANTS >= 1);

  a_clear_with_snapshot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> snapshot_i);
  for (genvar k = 0; k < NUM_KINDS; k++) begin : g_kind_check
    a_no_event_dropped :
    assert property (@(posedge clk_i) disable iff (!rst_ni) events_summed[k] == events_seen[k]);
    for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant_check
      a_count_rises :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !clear_i |-> live_next[k][t] >= live_q[k][t]);
      a_count_exact :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       (!clear_i && live_q[k][t] <= ~count_t'(inc[k][t])) |->
                       live_next[k][t] == live_q[k][t] + count_t'(inc[k][t]));
      a_clear_restarts :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       clear_i |-> live_next[k][t] == count_t'(inc[k][t]));
      a_snapshot_holds :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !snapshot_i |=> $stable(
          snap_q[k][t]
      ));
    end
  end
`endif

endmodule
