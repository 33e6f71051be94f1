// ============================================================================
// tb_rfm_if.sv
// Testbench interface around stk_rfm
// ============================================================================

interface tb_rfm_if (
    input logic clk_i
);

  import stk_pkg::*;

  localparam int unsigned NUM_CH = 4;
  localparam int unsigned NUM_BK = NUM_BANKS;

  logic                            rst_ni;
  stk_apb_req_t                    apb_req;
  stk_apb_rsp_t                    apb_rsp;
  logic                            irq;
  stk_rfm_obs_t                    obs        [NUM_CH];
  stk_rfm_req_t                    req        [NUM_CH] [NUM_BK];
  logic         [NUM_CH-1:0][NUM_BK-1:0] hold;
  logic         [             1:0] radius;
  logic         [             3:0] window_log2;

endinterface
