// ============================================================================
// stk_tb_pkg.sv
// Top-level testbench classes for stk_axi
// ============================================================================

package stk_tb_pkg;

  import stk_pkg::*;

  `include "stk_tb_util.svh"
  `include "stk_tb_rs.svh"
  `include "stk_tb_regs.svh"
  `include "stk_tb_map.svh"
  `include "stk_tb_phy.svh"
  `include "stk_tb_axi.svh"
  `include "stk_tb_sb.svh"
  `include "stk_tb_apb.svh"
  `include "stk_tb_env.svh"
  `include "stk_tb_tests.svh"

endpackage
