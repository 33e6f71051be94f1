// ============================================================================
// stk_port_axi_rest.sv
// Layout top of stk_port_axi without its laid-out units
// ============================================================================

module stk_port_axi_rest #(
    parameter stk_pkg::stk_cfg_t CFG        = stk_pkg::STK_CFG_AXI,
    parameter int unsigned       PORT_INDEX = 0,
    parameter type               axi_req_t  = stk_pkg::stk_axi_req_t,
    parameter type               axi_rsp_t  = stk_pkg::stk_axi_rsp_t,
    parameter type               req_t      = stk_pkg::stk_chan_req_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic open_i,
    input axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o,
    input stk_pkg::stk_port_cfg_t port_cfg_i,
    input stk_pkg::stk_map_cfg_t map_cfg_i,
    input stk_pkg::stk_tenant_cfg_t tenant_cfg_i[stk_pkg::NUM_TENANTS],
    input stk_pkg::stk_qos_cfg_t qos_cfg_i,
    output logic [stk_pkg::NUM_TENANTS-1:0] adm_valid_o[CFG.num_channels],
    output req_t adm_req_o[CFG.num_channels][stk_pkg::NUM_TENANTS],
    input logic [stk_pkg::NUM_TENANTS-1:0] adm_grant_i[CFG.num_channels],
    output stk_pkg::stk_wdata_t wdata_o,
    input logic rsp_valid_i,
    input stk_pkg::stk_line_rsp_t rsp_i,
    output stk_pkg::stk_lat_sample_t lat_sample_o,
    output logic idle_o
);

  // syn/stk_rest.tcl removes the address map, the tenant queues, the AR
  // tracker queue and the read release after elaboration, and their pins
  // become ports of this top. The write merge, the AW queue, the split, the
  // write and response buffers with their macros and the write responses
  // stay here.
  stk_port_axi #(
      .CFG       (CFG),
      .PORT_INDEX(PORT_INDEX),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .req_t     (req_t)
  ) u_port (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .open_i      (open_i),
      .axi_req_i   (axi_req_i),
      .axi_rsp_o   (axi_rsp_o),
      .port_cfg_i  (port_cfg_i),
      .map_cfg_i   (map_cfg_i),
      .tenant_cfg_i(tenant_cfg_i),
      .qos_cfg_i   (qos_cfg_i),
      .adm_valid_o (adm_valid_o),
      .adm_req_o   (adm_req_o),
      .adm_grant_i (adm_grant_i),
      .wdata_o     (wdata_o),
      .rsp_valid_i (rsp_valid_i),
      .rsp_i       (rsp_i),
      .lat_sample_o(lat_sample_o),
      .idle_o      (idle_o)
  );

endmodule
