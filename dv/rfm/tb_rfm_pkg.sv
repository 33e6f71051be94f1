// ============================================================================
// tb_rfm_pkg.sv
// Refresh-management testbench classes
// ============================================================================

package tb_rfm_pkg;

  import stk_pkg::*;
  import stk_rfm_pkg::*;

  localparam int unsigned NUM_CH = 4;
  localparam int unsigned NUM_BK = NUM_BANKS;
  localparam int unsigned NUM_ENTRIES = 8;
  localparam int unsigned NUM_TEN = NUM_TENANTS;
  localparam int unsigned ROW_COUNT = 1 << ROW_W;
  localparam int unsigned RAA_LIMIT = (1 << RAA_W) - 1;
  localparam int unsigned EST_LIMIT = (1 << EST_W) - 1;
  localparam int unsigned PROG_LIMIT = (1 << PROG_W) - 1;

  `include "tb_rfm_model.svh"
  `include "tb_rfm_stack.svh"
  `include "tb_rfm_standin.svh"
  `include "tb_rfm_env.svh"
  `include "tb_rfm_tests.svh"

endpackage
