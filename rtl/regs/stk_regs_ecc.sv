// ============================================================================
// stk_regs_ecc.sv
// Erasure mask shadow, commit and decoder counters
// ============================================================================

module stk_regs_ecc (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  mask_write_i,
    input  logic                                                  counter_write_i,
    input  logic                    [stk_regs_pkg::ECC_REG_W-1:0] reg_i,
    input  logic                    [    stk_pkg::APB_DATA_W-1:0] wdata_i,
    input  logic                                                  commit_i,
    output logic                                                  over_limit_o,
    output logic                                                  eight_lanes_o,
    output logic                    [    stk_pkg::APB_DATA_W-1:0] mask_rdata_o,
    output logic                    [    stk_pkg::APB_DATA_W-1:0] count_rdata_o,
    output stk_pkg::stk_lane_mask_t                               mask_o,
    output logic                                                  load_o,
    input  logic                                                  busy_i,
    output logic                                                  pending_o,
    input  stk_pkg::stk_ecc_evt_t                                 evt_i,
    input  logic                                                  phy_missing_i,
    input  logic                                                  phy_spurious_i
);

  import stk_pkg::*;
  import stk_regs_pkg::*;

  localparam int unsigned LANE_COUNT_W = $clog2(SYMBOLS + 1);
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned INC_W = 2;
  localparam int unsigned HIGH_LANES = SYMBOLS - 2 * APB_DATA_W;
  localparam int unsigned TREE_LEAVES = 2 ** $clog2(SYMBOLS);

  // ---- Mask shadow -----------------------------------------------------------

  stk_lane_mask_t shadow_q;
  stk_lane_mask_t shadow_d;

  always_comb begin
    shadow_d = shadow_q;
    if (mask_write_i) begin
      case (reg_i)
        2'd0:    shadow_d[0+:APB_DATA_W] = wdata_i;
        2'd1:    shadow_d[APB_DATA_W+:APB_DATA_W] = wdata_i;
        2'd2:    shadow_d[2*APB_DATA_W+:HIGH_LANES] = wdata_i[HIGH_LANES-1:0];
        default: ;
      endcase
    end
  end

  // The lane count is taken from the shadow register, so the flags follow a
  // mask write by two cycles, in time for the access phase of the next APB
  // transfer. Counting the next shadow value put the count of all lanes on
  // the path from the APB inputs.
  logic [LANE_COUNT_W-1:0] lane_count;
  logic                    over_limit_q;
  logic                    eight_lanes_q;

  // Balanced adder tree, stored as a heap
  function automatic logic [LANE_COUNT_W-1:0] count_lanes(input stk_lane_mask_t mask);
    logic [LANE_COUNT_W-1:0] node[2*TREE_LEAVES];
    for (int unsigned i = 0; i < TREE_LEAVES; i++) begin
      node[TREE_LEAVES+i] = (i < SYMBOLS) ? LANE_COUNT_W'(mask[i]) : '0;
    end
    for (int unsigned i = TREE_LEAVES - 1; i >= 1; i--) begin
      node[i] = node[2*i] + node[2*i+1];
    end
    return node[1];
  endfunction

  assign lane_count = count_lanes(shadow_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q      <= '0;
      over_limit_q  <= 1'b0;
      eight_lanes_q <= 1'b0;
    end else begin
      shadow_q      <= shadow_d;
      over_limit_q  <= (32'(lane_count) > MAX_ERASURES);
      eight_lanes_q <= (32'(lane_count) == MAX_ERASURES);
    end
  end

  assign over_limit_o  = over_limit_q;
  assign eight_lanes_o = eight_lanes_q;

  // ---- Commit ----------------------------------------------------------------
  // A commit made while the decoder is still switching masks waits in
  // load_q, and a newer commit replaces it before it is loaded.

  stk_lane_mask_t active_q;
  logic           load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      load_q   <= 1'b0;
    end else if (commit_i) begin
      active_q <= shadow_q;
      load_q   <= 1'b1;
    end else if (load_o) begin
      load_q <= 1'b0;
    end
  end

  assign mask_o    = active_q;
  assign load_o    = load_q && !busy_i;
  assign pending_o = load_q || busy_i;

  // ---- Counters --------------------------------------------------------------
  // A line whose read-valid was missing is counted as a PHY error only.

  logic [NUM_COUNTERS-1:0][  INC_W-1:0] increment;
  logic [NUM_COUNTERS-1:0][COUNT_W-1:0] count_q;
  logic                                 decoded;

  assign decoded = evt_i.valid && !evt_i.missing;

  assign increment[CNT_CORRECTED] = INC_W'(decoded && (evt_i.status.ecc_class == ECC_CORRECTED));
  assign increment[CNT_UNCORRECTABLE] = INC_W'(decoded &&
                                               (evt_i.status.ecc_class == ECC_UNCORRECTABLE));
  assign increment[CNT_POISON] = INC_W'(decoded && (evt_i.status.ecc_class == ECC_POISON));
  assign increment[CNT_PHY_ERROR] = INC_W'(phy_missing_i) + INC_W'(phy_spurious_i);

  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_counter
    logic [COUNT_W-1:0] base;
    logic [  COUNT_W:0] sum;

    // A write clears the count, and an event of the same cycle still counts
    assign base = (counter_write_i && (32'(reg_i) == k)) ? '0 : count_q[k];
    assign sum  = {1'b0, base} + (COUNT_W + 1)'(increment[k]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[k] <= '0;
      end else begin
        count_q[k] <= sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
      end
    end
  end

  // Error and erasure counts are for the error log
  logic unused_status;
  assign unused_status = ^{evt_i.status.errors, evt_i.status.erasures, evt_i.status.outside,
                           evt_i.scrub, evt_i.record, evt_i.loc};

  // ---- Read data -------------------------------------------------------------

  always_comb begin
    case (reg_i)
      2'd0:    mask_rdata_o = shadow_q[0+:APB_DATA_W];
      2'd1:    mask_rdata_o = shadow_q[APB_DATA_W+:APB_DATA_W];
      2'd2:    mask_rdata_o = APB_DATA_W'(shadow_q[2*APB_DATA_W+:HIGH_LANES]);
      default: mask_rdata_o = '0;
    endcase
  end

  assign count_rdata_o = count_q[reg_i];

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  int unsigned active_lanes;
  always_comb active_lanes = $countones(active_q);

  a_active_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_lanes <= MAX_ERASURES);
  a_commit_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |-> !over_limit_q);
  a_load_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_o |-> !busy_i);
  a_load_after_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |=> pending_o);
  a_no_write_and_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_i && mask_write_i));
  for (genvar k = 0; k < NUM_COUNTERS; k++) begin : g_counter_check
    a_saturate :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (count_q[k] == '1 && !(counter_write_i && 32'(reg_i) == k)) |=>
                     count_q[k] == '1);
  end
`endif

endmodule
