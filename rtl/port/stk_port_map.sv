// ============================================================================
// stk_port_map.sv
// Port address map stage and channel request
// ============================================================================

module stk_port_map #(
    parameter  stk_pkg::stk_cfg_t CFG        = stk_pkg::STK_CFG_AXI,
    parameter  int unsigned       PORT_INDEX = 0,
    parameter  type               side_t     = stk_port_pkg::stk_port_side_t,
    parameter  type               req_t      = stk_pkg::stk_chan_req_t,
    localparam int unsigned       CH_N       = CFG.num_channels,
    localparam int unsigned       CH_IW      = (CH_N <= 1) ? 1 : $clog2(CH_N)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Lookup
    input  logic                                 valid_i,
    input  stk_pkg::stk_line_addr_t              line_i,
    input  stk_pkg::stk_tenant_t                 tenant_i,
    input  side_t                                side_i,
    input  stk_pkg::stk_map_cfg_t                map_cfg_i,
    input  stk_pkg::stk_tenant_cfg_t             tenant_cfg_i[stk_pkg::NUM_TENANTS],
    // Result, two cycles later
    output logic                                 valid_o,
    output logic                                 in_window_o,
    output side_t                                side_o,
    output logic                     [CH_IW-1:0] channel_o,
    output req_t                                 req_o
);

  import stk_pkg::*;

  stk_phys_addr_t phys;

  stk_amap #(
      .CFG   (CFG),
      .side_t(side_t)
  ) u_amap (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (valid_i),
      .line_i      (line_i),
      .tenant_i    (tenant_i),
      .side_i      (side_i),
      .map_cfg_i   (map_cfg_i),
      .tenant_cfg_i(tenant_cfg_i),
      .valid_o     (valid_o),
      .phys_o      (phys),
      .in_window_o (in_window_o),
      .side_o      (side_o)
  );

  // ---- Channel request -------------------------------------------------------

  always_comb begin
    req_o            = '0;
    req_o.write      = side_o.write;
    req_o.partial    = side_o.partial;
    req_o.tenant     = side_o.tenant;
    req_o.port       = PORT_W'(PORT_INDEX);
    req_o.slot       = side_o.index;
    req_o.bank_group = phys.bank_group;
    req_o.bank       = phys.bank;
    req_o.row        = phys.row;
    req_o.column     = phys.column;
  end

  assign channel_o = CH_IW'(phys.channel);

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_partial_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   valid_o && !side_o.write |-> !side_o.partial);
`endif

endmodule
