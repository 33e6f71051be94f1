// ============================================================================
// stk_regs_conflict.sv
// Address map conflict check, two pipeline stages
// ============================================================================

module stk_regs_conflict (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     map_write_i,
    input  stk_pkg::stk_map_cfg_t    map_cfg_i,
    input  stk_pkg::stk_tenant_cfg_t tenant_cfg_i[stk_pkg::NUM_TENANTS],
    output logic                     conflict_o
);

  import stk_pkg::*;

  localparam int unsigned NUM_SEL = COL_W + CH_W + BG_W + BA_W;
  localparam int unsigned NUM_PAIRS = NUM_TENANTS * (NUM_TENANTS - 1) / 2;
  localparam int unsigned FREE_W = 4;
  localparam int unsigned ROW_LOG2_W = WIN_LOG2_W;

  // Rows of one tenant reach 2^(WIN_LOG2 max - column bits), so the end of a
  // range needs seven bits above the row field.
  localparam int unsigned ROW_END_W = ROW_W + 7;
  localparam logic [ROW_END_W-1:0] ROW_LIMIT = ROW_END_W'(1) << ROW_W;

  // ---- Stage 1: selects ------------------------------------------------------

  logic [NUM_SEL-1:0][MAP_SEL_W-1:0] selects;
  logic                              select_equal;
  logic                              select_equal_q;

  assign selects = {
    map_cfg_i.col_sel, map_cfg_i.channel_sel, map_cfg_i.bank_group_sel, map_cfg_i.bank_sel
  };

  always_comb begin
    select_equal = 1'b0;
    for (int unsigned i = 0; i < NUM_SEL; i++) begin
      for (int unsigned j = i + 1; j < NUM_SEL; j++) begin
        select_equal = select_equal || (selects[i] == selects[j]);
      end
    end
  end

  // ---- Stage 1: row ranges ---------------------------------------------------
  // A tenant spans 2^k rows from ROW_BASE in each of its cells, where k counts
  // the window offset bits below WIN_LOG2 that land in the row offset. A select
  // at or above WIN_LOG2 consumes no offset bit, because that bit is always
  // zero inside the window.

  logic [NUM_TENANTS-1:0][ROW_END_W-1:0] row_end;
  logic [NUM_TENANTS-1:0][ROW_END_W-1:0] row_end_q;
  logic [NUM_TENANTS-1:0]                overflow;
  logic [NUM_TENANTS-1:0]                overflow_q;

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_range
    logic [    FREE_W-1:0] consumed;
    logic [ROW_LOG2_W-1:0] row_log2;

    always_comb begin
      consumed = '0;
      for (int unsigned k = 0; k < COL_W; k++) begin
        consumed = consumed +
            FREE_W'(ROW_LOG2_W'(map_cfg_i.col_sel[k]) < tenant_cfg_i[t].win_log2);
      end
      for (int unsigned k = 0; k < CH_W; k++) begin
        consumed = consumed + FREE_W'(!tenant_cfg_i[t].channel_mask[k] &&
            (ROW_LOG2_W'(map_cfg_i.channel_sel[k]) < tenant_cfg_i[t].win_log2));
      end
      for (int unsigned k = 0; k < BA_W; k++) begin
        consumed = consumed + FREE_W'(!tenant_cfg_i[t].bank_mask[k] &&
            (ROW_LOG2_W'(map_cfg_i.bank_sel[k]) < tenant_cfg_i[t].win_log2));
      end
      for (int unsigned k = 0; k < BG_W; k++) begin
        consumed = consumed + FREE_W'(!tenant_cfg_i[t].bank_mask[BA_W+k] &&
            (ROW_LOG2_W'(map_cfg_i.bank_group_sel[k]) < tenant_cfg_i[t].win_log2));
      end
    end

    assign row_log2 = tenant_cfg_i[t].win_log2 - ROW_LOG2_W'(consumed);
    assign row_end[t] = ROW_END_W'(tenant_cfg_i[t].row_base) + (ROW_END_W'(1) << row_log2);
    assign overflow[t] = tenant_cfg_i[t].enable && (row_end[t] > ROW_LIMIT);
  end

  // ---- Stage 1: shared cells -------------------------------------------------
  // Two tenants share a cell when their forced channel bits agree and their
  // forced bank bits agree.

  logic [NUM_PAIRS-1:0] pair_share;
  logic [NUM_PAIRS-1:0] pair_share_q;

  always_comb begin
    int unsigned pair;
    pair = 0;
    for (int unsigned a = 0; a < NUM_TENANTS; a++) begin
      for (int unsigned b = a + 1; b < NUM_TENANTS; b++) begin
        pair_share[pair] = tenant_cfg_i[a].enable && tenant_cfg_i[b].enable &&
            (((tenant_cfg_i[a].channel_value ^ tenant_cfg_i[b].channel_value) &
              tenant_cfg_i[a].channel_mask & tenant_cfg_i[b].channel_mask) == '0) &&
            (((tenant_cfg_i[a].bank_value ^ tenant_cfg_i[b].bank_value) &
              tenant_cfg_i[a].bank_mask & tenant_cfg_i[b].bank_mask) == '0);
        pair++;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_equal_q <= 1'b0;
      row_end_q      <= '0;
      overflow_q     <= '0;
      pair_share_q   <= '0;
    end else begin
      select_equal_q <= select_equal;
      row_end_q      <= row_end;
      overflow_q     <= overflow;
      pair_share_q   <= pair_share;
    end
  end

  // ---- Stage 2: overlap ------------------------------------------------------

  logic [NUM_PAIRS-1:0] pair_overlap;
  logic                 conflict_q;

  always_comb begin
    int unsigned pair;
    pair = 0;
    for (int unsigned a = 0; a < NUM_TENANTS; a++) begin
      for (int unsigned b = a + 1; b < NUM_TENANTS; b++) begin
        pair_overlap[pair] = pair_share_q[pair] &&
            (ROW_END_W'(tenant_cfg_i[a].row_base) < row_end_q[b]) &&
            (ROW_END_W'(tenant_cfg_i[b].row_base) < row_end_q[a]);
        pair++;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conflict_q <= 1'b0;
    end else begin
      conflict_q <= select_equal_q || (|overflow_q) || (|pair_overlap);
    end
  end

  // ---- Settle ----------------------------------------------------------------
  // The result lags a map write by three cycles, so the conflict is held
  // asserted meanwhile to keep the ports closed on a stale answer.

  localparam int unsigned SETTLE_CYCLES = 2;

  logic [SETTLE_CYCLES-1:0] settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else begin
      settle_q <= {settle_q[SETTLE_CYCLES-2:0], map_write_i};
    end
  end

  assign conflict_o = conflict_q || (|settle_q);

  // Window bases are checked where they are written
  logic unused_cfg;
  always_comb begin
    unused_cfg = map_cfg_i.xor_en;
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      unused_cfg = unused_cfg ^ (^tenant_cfg_i[t].win_base);
    end
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_settle_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) map_write_i |=> conflict_o [* 2]);
  a_select_conflict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($stable(
      selects
  ) && select_equal) [* 3] |-> conflict_o);
`endif

endmodule
