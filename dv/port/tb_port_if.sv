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

  logic          rst_n;
  logic          open;
  stk_axi_req_t  axi_req;
  stk_axi_rsp_t  axi_rsp;
  logic          adm_valid [CHANNELS];
  stk_chan_req_t adm_req   [CHANNELS];
  logic          grant_en  [CHANNELS];
  logic          adm_grant [CHANNELS];
  stk_wdata_t    wdata;
  logic          rsp_valid;
  stk_line_rsp_t rsp;
  logic          idle;

endinterface
