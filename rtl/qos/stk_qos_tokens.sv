// ============================================================================
// stk_qos_tokens.sv
// Per-tenant token buckets shared by the channels
// ============================================================================

module stk_qos_tokens #(
    parameter  stk_pkg::stk_cfg_t CFG          = stk_pkg::STK_CFG_AXI,
    localparam int unsigned       NUM_CHANNELS = CFG.num_channels
) (
    input  logic                                                        clk_i,
    input  logic                                                        rst_ni,
    input  logic [stk_pkg::NUM_TENANTS-1:0][ stk_pkg::TOKEN_RATE_W-1:0] token_rate_i,
    input  logic [stk_pkg::NUM_TENANTS-1:0][stk_pkg::TOKEN_DEPTH_W-1:0] token_depth_i,
    input  logic [stk_pkg::NUM_TENANTS-1:0]                             charge_i     [NUM_CHANNELS],
    output logic [stk_pkg::NUM_TENANTS-1:0]                             has_tokens_o [NUM_CHANNELS]
);

  import stk_pkg::*;

  // ---- Level format ----------------------------------------------------------
  // Levels are signed, in 1/256 line. A tenant can be charged on every channel
  // in the cycle its last fraction of a line is spent, so the level may fall
  // below zero, and it saturates at one line per channel below zero.

  localparam int unsigned LEVEL_W = TOKEN_DEPTH_W + TOKEN_FRAC_W + 2;
  localparam int unsigned CHARGE_W = $clog2(NUM_CHANNELS + 1);

  typedef logic signed [LEVEL_W-1:0] level_t;

  localparam level_t LINE = level_t'(1) <<< TOKEN_FRAC_W;
  localparam level_t FLOOR = -(level_t'(NUM_CHANNELS) <<< TOKEN_FRAC_W);

  level_t [NUM_TENANTS-1:0] level_q;
  level_t [NUM_TENANTS-1:0] level_d;
  logic   [NUM_TENANTS-1:0] has_tokens_q;
  logic   [NUM_TENANTS-1:0] has_tokens_d;

  // ---- Buckets ---------------------------------------------------------------
  // Every charge count is evaluated from registered state, and the late
  // charges only select one, to keep the grant path out of the adders.

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_bucket
    logic   [  CHARGE_W-1:0] charges;
    level_t                  sum;
    level_t                  ceiling;
    level_t                  option          [NUM_CHANNELS+1];
    logic   [NUM_CHANNELS:0] option_positive;

    always_comb begin
      charges = '0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        charges = charges + CHARGE_W'(charge_i[c][t]);
      end
    end

    assign sum     = level_q[t] + level_t'(token_rate_i[t]);
    assign ceiling = level_t'(token_depth_i[t]) <<< TOKEN_FRAC_W;

    for (genvar k = 0; k <= NUM_CHANNELS; k++) begin : g_option
      level_t raw;

      assign raw = sum - level_t'(k) * LINE;

      always_comb begin
        if (raw > ceiling) begin
          option[k] = ceiling;
        end else if (raw < FLOOR) begin
          option[k] = FLOOR;
        end else begin
          option[k] = raw;
        end
      end

      assign option_positive[k] = (option[k] > level_t'(0));
    end

    assign level_d[t]      = option[charges];
    assign has_tokens_d[t] = option_positive[charges];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
        level_q[t]      <= level_t'(STK_QOS_CFG_RESET.token_depth[t]) <<< TOKEN_FRAC_W;
        has_tokens_q[t] <= (STK_QOS_CFG_RESET.token_depth[t] != '0);
      end
    end else begin
      level_q      <= level_d;
      has_tokens_q <= has_tokens_d;
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_out
    assign has_tokens_o[c] = has_tokens_q;
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  logic level_in_range;
  logic flag_matches_level;

  always_comb begin
    level_in_range     = 1'b1;
    flag_matches_level = 1'b1;
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      level_in_range     = level_in_range && (level_q[t] >= FLOOR);
      flag_matches_level = flag_matches_level && (has_tokens_q[t] == (level_q[t] > level_t'(0)));
    end
  end

  initial assert (CFG.num_tenants == NUM_TENANTS && NUM_CHANNELS >= 1);

  a_level_above_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_in_range);
  a_flag_matches_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flag_matches_level);
`endif

endmodule
