// ============================================================================
// tb_port_if.sv
// Signals between the port testbench classes and the DUT
// ============================================================================

interface tb_port_if
  import stk_pkg::*;
#(
    parameter int unsigned CHANNELS = 4
) (
    input logic clk
);

  logic                              rst_n;
  logic                              open;
  stk_axi_req_t                      axi_req;
  stk_axi_rsp_t                      axi_rsp;
  logic            [NUM_TENANTS-1:0] adm_valid   [CHANNELS];
  stk_chan_req_t                     adm_req     [CHANNELS] [NUM_TENANTS];
  logic                              grant_en    [CHANNELS];
  int unsigned                       grant_start [CHANNELS];
  logic            [NUM_TENANTS-1:0] tenant_hold;
  logic            [NUM_TENANTS-1:0] chan_hold   [CHANNELS];
  logic            [NUM_TENANTS-1:0] rate_hold   [CHANNELS];
  logic            [NUM_TENANTS-1:0] adm_grant   [CHANNELS];
  stk_wdata_t                        wdata;
  logic                              rsp_valid;
  stk_line_rsp_t                     rsp;
  stk_qos_cfg_t                      qos_cfg;
  stk_lat_sample_t                   lat_sample;
  logic                              idle;

endinterface
