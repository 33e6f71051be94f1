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

  // ---- Increment stage -------------------------------------------------------
  // The events of a cycle are summed per tenant and registered, and the
  // CNT_CTRL command is registered beside them. In the next cycle the live
  // counts hold exactly the events before the command's cycle, which go to
  // the snapshot, and the sums of that cycle start the new interval.

  logic [NUM_KINDS-1:0][NUM_TENANTS-1:0][INC_W-1:0] inc_q;
  logic                                             snapshot_q;
  logic                                             clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q      <= '0;
      snapshot_q <= 1'b0;
      clear_q    <= 1'b0;
    end else begin
      for (int unsigned k = 0; k < NUM_KINDS; k++) begin
        for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
          logic [INC_W-1:0] sum;
          sum = '0;
          for (int unsigned c = 0; c < NUM_CH; c++) begin
            sum = sum + INC_W'(kind_evt[k][c].valid && (32'(kind_evt[k][c].tenant) == t));
          end
          inc_q[k][t] <= sum;
        end
      end
      snapshot_q <= snapshot_i;
      clear_q    <= clear_i;
    end
  end

  // ---- Live and snapshot counts ----------------------------------------------

  count_t [NUM_KINDS-1:0][NUM_TENANTS-1:0] live_q;
  count_t [NUM_KINDS-1:0][NUM_TENANTS-1:0] snap_q;
  count_t [NUM_KINDS-1:0][NUM_TENANTS-1:0] live_next;

  for (genvar k = 0; k < NUM_KINDS; k++) begin : g_kind
    for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
      logic [TENANT_COUNT_W:0] sum;

      assign sum = {1'b0, live_q[k][t]} + (TENANT_COUNT_W + 1)'(inc_q[k][t]);

      // Counts saturate at their largest value
      always_comb begin
        if (clear_q) begin
          live_next[k][t] = count_t'(inc_q[k][t]);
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
        end else if (snapshot_q) begin
          snap_q[k][t] <= live_q[k][t];
        end
      end
    end
  end

  // ---- DRFM limit ------------------------------------------------------------
  // Judged on the live count with this cycle's triggers of the tenant

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_limit
    assign limit_o[t] = (inc_q[KIND_DRFMS][t] != '0) &&
        (live_next[KIND_DRFMS][t] > drfm_limit_i[t]);
  end

  // ---- Read data -------------------------------------------------------------
  // The live count is forwarded in the snapshot cycle, so that a setup phase
  // right after the CNT_CTRL write reads the new snapshot.

  always_comb begin
    read_data_o = '0;
    if ((32'(read_kind_i) < NUM_KINDS) && (32'(read_tenant_i) < NUM_TENANTS)) begin
      read_data_o = snapshot_q ? live_q[read_kind_i][read_tenant_i] :
          snap_q[read_kind_i][read_tenant_i];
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
        events_summed[k] += 32'(inc_q[k][t]);
      end
    end
  end

  // Events of the previous cycle, zero from reset like the increments
  logic [NUM_KINDS-1:0][31:0] events_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_seen_q <= '0;
    end else begin
      events_seen_q <= events_seen;
    end
  end

  initial assert (NUM_TENANTS <= stk_pkg::NUM_TENANTS && NUM_TENANTS >= 1);

  a_clear_with_snapshot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> snapshot_i);
  for (genvar k = 0; k < NUM_KINDS; k++) begin : g_kind_check
    a_no_event_dropped :
    assert property (@(posedge clk_i) disable iff (!rst_ni) events_summed[k] == events_seen_q[k]);
    for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant_check
      a_count_rises :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_q |=> live_q[k][t] >= $past(
          live_q[k][t]
      ));
      a_clear_restarts :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       clear_q |=> live_q[k][t] == count_t'($past(
          inc_q[k][t]
      )));
      a_snapshot_holds :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !snapshot_q |=> $stable(
          snap_q[k][t]
      ));
    end
  end
`endif

endmodule
