// ============================================================================
// stk_nat_tb_pkg.sv
// Top-level testbench classes for stk_nat
// ============================================================================

package stk_nat_tb_pkg;

  import stk_pkg::*;

  // Models shared with the stk_axi testbench, included unchanged
  `include "stk_tb_util.svh"
  `include "stk_tb_rs.svh"
  `include "stk_tb_regs.svh"
  `include "stk_tb_map.svh"
  `include "stk_tb_phy.svh"
  `include "stk_tb_apb.svh"

  // Native agents, scoreboard, counter model, environment and tests
  `include "stk_nat_tb_sb.svh"
  `include "stk_nat_tb_counters.svh"
  `include "stk_nat_tb_master.svh"
  `include "stk_nat_tb_env.svh"
  `include "stk_nat_tb_tests.svh"

endpackage
