// ============================================================================
// stk_qos_if.sv
// Testbench interface around the four channel arbiters
// ============================================================================

interface stk_qos_if (
    input logic clk_i
);

  import stk_pkg::*;

  localparam int unsigned NUM_PORTS = `TB_QOS_PORTS;
  localparam int unsigned NUM_CHANNELS = 4;

  logic                              rst_ni;
  stk_qos_cfg_t                      qos_cfg;
  logic          [  NUM_TENANTS-1:0] req_valid   [NUM_CHANNELS] [  NUM_PORTS];
  stk_chan_req_t                     req         [NUM_CHANNELS] [  NUM_PORTS] [NUM_TENANTS];
  logic          [  NUM_TENANTS-1:0] grant       [NUM_CHANNELS] [  NUM_PORTS];
  logic                              scrub_valid [NUM_CHANNELS];
  stk_chan_req_t                     scrub_req   [NUM_CHANNELS];
  logic                              scrub_grant [NUM_CHANNELS];
  logic          [ENTRY_COUNT_W-1:0] tenant_count[NUM_CHANNELS] [NUM_TENANTS];
  logic          [ENTRY_COUNT_W-1:0] free_count  [NUM_CHANNELS];
  logic                              enq_ready   [NUM_CHANNELS];
  logic                              enq_valid   [NUM_CHANNELS];
  stk_chan_req_t                     enq_req     [NUM_CHANNELS];
  logic          [  NUM_TENANTS-1:0] charge      [NUM_CHANNELS];
  logic          [  NUM_TENANTS-1:0] has_tokens  [NUM_CHANNELS];

endinterface
