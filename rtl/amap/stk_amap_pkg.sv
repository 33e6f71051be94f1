// ============================================================================
// stk_amap_pkg.sv
// Address map pipeline constants
// ============================================================================

package stk_amap_pkg;

  // Cycles from valid_i to valid_o
  localparam int unsigned AMAP_LATENCY = 2;

  // Window offset bits that reach the physical address
  localparam int unsigned OFFSET_W = stk_pkg::COL_W + stk_pkg::CH_W + stk_pkg::BANK_ID_W +
      stk_pkg::ROW_W;

  // Row offset sources index a zero-extended copy of the offset
  localparam int unsigned SRC_W = 5;
  localparam int unsigned SRC_SPAN = 2 ** SRC_W;

endpackage
