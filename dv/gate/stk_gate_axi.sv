// ============================================================================
// stk_gate_axi.sv
// stk_axi with packed ports for the netlist
// ============================================================================

// The RTL check builds this module around a renamed copy of stk_axi, since
// the testbench's stk_axi is then the wrapper of dv/gate/stk_axi_gate.sv.
`ifndef STK_GATE_DUT
`define STK_GATE_DUT stk_axi
`endif

module stk_gate_axi #(
    parameter  stk_pkg::stk_cfg_t CFG          = stk_gate_pkg::STK_CFG_GATE,
    localparam int unsigned       NUM_PORTS    = CFG.num_ports,
    localparam int unsigned       NUM_CHANNELS = CFG.num_channels
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  stk_pkg::stk_axi_req_t   [   NUM_PORTS-1:0] axi_req_i,
    output stk_pkg::stk_axi_rsp_t   [   NUM_PORTS-1:0] axi_rsp_o,
    input  stk_pkg::stk_apb_req_t                      apb_req_i,
    output stk_pkg::stk_apb_rsp_t                      apb_rsp_o,
    output logic                                       irq_o,
    output stk_pkg::stk_phy_cmd_t   [NUM_CHANNELS-1:0] phy_cmd_o,
    output stk_pkg::stk_phy_wdata_t [NUM_CHANNELS-1:0] phy_wdata_o,
    input  stk_pkg::stk_phy_rdata_t [NUM_CHANNELS-1:0] phy_rdata_i,
    output logic                                       phy_init_req_o,
    input  logic                                       phy_init_done_i,
    input  logic                                       phy_init_error_i
);

  // ---- Unpacked ports ------------------------------------------------------------

  stk_pkg::stk_axi_req_t   axi_req  [   NUM_PORTS];
  stk_pkg::stk_axi_rsp_t   axi_rsp  [   NUM_PORTS];
  stk_pkg::stk_phy_cmd_t   phy_cmd  [NUM_CHANNELS];
  stk_pkg::stk_phy_wdata_t phy_wdata[NUM_CHANNELS];
  stk_pkg::stk_phy_rdata_t phy_rdata[NUM_CHANNELS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign axi_req[p]   = axi_req_i[p];
    assign axi_rsp_o[p] = axi_rsp[p];
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    assign phy_cmd_o[c]   = phy_cmd[c];
    assign phy_wdata_o[c] = phy_wdata[c];
    assign phy_rdata[c]   = phy_rdata_i[c];
  end

  // ---- Block ---------------------------------------------------------------------

  `STK_GATE_DUT #(
      .CFG(CFG)
  ) u_axi (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .axi_req_i       (axi_req),
      .axi_rsp_o       (axi_rsp),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .irq_o           (irq_o),
      .phy_cmd_o       (phy_cmd),
      .phy_wdata_o     (phy_wdata),
      .phy_rdata_i     (phy_rdata),
      .phy_init_req_o  (phy_init_req_o),
      .phy_init_done_i (phy_init_done_i),
      .phy_init_error_i(phy_init_error_i)
  );

endmodule
