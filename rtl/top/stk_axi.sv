// ============================================================================
// stk_axi.sv
// AXI4 top with four host ports
// ============================================================================

module stk_axi #(
    parameter  stk_pkg::stk_cfg_t CFG          = stk_pkg::STK_CFG_AXI,
    parameter  type               axi_req_t    = stk_pkg::stk_axi_req_t,
    parameter  type               axi_rsp_t    = stk_pkg::stk_axi_rsp_t,
    parameter  type               req_t        = stk_pkg::stk_chan_req_t,
    parameter  type               wdata_t      = stk_pkg::stk_wdata_t,
    parameter  type               rsp_t        = stk_pkg::stk_line_rsp_t,
    parameter  type               tag_t        = stk_pkg::stk_rd_tag_t,
    localparam int unsigned       NUM_PORTS    = CFG.num_ports,
    localparam int unsigned       NUM_CHANNELS = CFG.num_channels
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  axi_req_t                axi_req_i       [   NUM_PORTS],
    output axi_rsp_t                axi_rsp_o       [   NUM_PORTS],
    input  stk_pkg::stk_apb_req_t   apb_req_i,
    output stk_pkg::stk_apb_rsp_t   apb_rsp_o,
    output logic                    irq_o,
    output stk_pkg::stk_phy_cmd_t   phy_cmd_o       [NUM_CHANNELS],
    output stk_pkg::stk_phy_wdata_t phy_wdata_o     [NUM_CHANNELS],
    input  stk_pkg::stk_phy_rdata_t phy_rdata_i     [NUM_CHANNELS],
    output logic                    phy_init_req_o,
    input  logic                    phy_init_done_i,
    input  logic                    phy_init_error_i
);

  import stk_pkg::*;

  // ---- Reset -----------------------------------------------------------------

  logic rst_n;

  stk_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ---- Core ------------------------------------------------------------------

  logic                              open;
  stk_map_cfg_t                      map_cfg;
  stk_tenant_cfg_t                   tenant_cfg[stk_pkg::NUM_TENANTS];
  stk_port_cfg_t                     port_cfg  [           NUM_PORTS];
  stk_qos_cfg_t                      qos_cfg;
  logic            [NUM_TENANTS-1:0] adm_valid [           NUM_PORTS] [NUM_CHANNELS];
  req_t                              adm_req   [           NUM_PORTS] [NUM_CHANNELS] [NUM_TENANTS];
  logic            [NUM_TENANTS-1:0] adm_grant [           NUM_PORTS] [NUM_CHANNELS];
  wdata_t                            wdata     [           NUM_PORTS];
  logic                              rsp_valid [           NUM_PORTS];
  rsp_t                              rsp       [           NUM_PORTS];
  logic                              port_idle [           NUM_PORTS];
  stk_lat_sample_t                   lat_sample[           NUM_PORTS];

  stk_core #(
      .CFG    (CFG),
      .req_t  (req_t),
      .wdata_t(wdata_t),
      .rsp_t  (rsp_t),
      .tag_t  (tag_t)
  ) u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .irq_o           (irq_o),
      .phy_cmd_o       (phy_cmd_o),
      .phy_wdata_o     (phy_wdata_o),
      .phy_rdata_i     (phy_rdata_i),
      .phy_init_req_o  (phy_init_req_o),
      .phy_init_done_i (phy_init_done_i),
      .phy_init_error_i(phy_init_error_i),
      .open_o          (open),
      .map_cfg_o       (map_cfg),
      .tenant_cfg_o    (tenant_cfg),
      .port_cfg_o      (port_cfg),
      .qos_cfg_o       (qos_cfg),
      .adm_valid_i     (adm_valid),
      .adm_req_i       (adm_req),
      .adm_grant_o     (adm_grant),
      .wdata_i         (wdata),
      .rsp_valid_o     (rsp_valid),
      .rsp_o           (rsp),
      .port_idle_i     (port_idle),
      .lat_sample_i    (lat_sample)
  );

  // ---- Host ports ------------------------------------------------------------

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    stk_port_axi #(
        .CFG       (CFG),
        .PORT_INDEX(p),
        .axi_req_t (axi_req_t),
        .axi_rsp_t (axi_rsp_t),
        .req_t     (req_t)
    ) u_port (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .open_i      (open),
        .axi_req_i   (axi_req_i[p]),
        .axi_rsp_o   (axi_rsp_o[p]),
        .port_cfg_i  (port_cfg[p]),
        .map_cfg_i   (map_cfg),
        .tenant_cfg_i(tenant_cfg),
        .qos_cfg_i   (qos_cfg),
        .adm_valid_o (adm_valid[p]),
        .adm_req_o   (adm_req[p]),
        .adm_grant_i (adm_grant[p]),
        .wdata_o     (wdata[p]),
        .rsp_valid_i (rsp_valid[p]),
        .rsp_i       (rsp[p]),
        .lat_sample_o(lat_sample[p]),
        .idle_o      (port_idle[p])
    );
  end

endmodule
