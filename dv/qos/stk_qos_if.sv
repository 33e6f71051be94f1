// ============================================================================
// stk_qos_if.sv
// Testbench interface around stk_qos, nine requesters
// ============================================================================

interface stk_qos_if (
    input logic clk_i
);

  import stk_pkg::*;

  localparam int unsigned NUM_REQ = 9;

  logic          rst_ni;
  stk_qos_cfg_t  qos_cfg;
  logic          req_valid [NUM_REQ];
  stk_chan_req_t req       [NUM_REQ];
  logic          grant     [NUM_REQ];
  logic          enq_ready;
  logic          enq_valid;
  stk_chan_req_t enq_req;

endinterface
