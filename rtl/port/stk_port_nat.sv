// ============================================================================
// stk_port_nat.sv
// Native host port
// ============================================================================

module stk_port_nat #(
    parameter  stk_pkg::stk_cfg_t CFG        = stk_pkg::STK_CFG_NAT,
    parameter  int unsigned       PORT_INDEX = 0,
    parameter  type               nat_req_t  = stk_pkg::stk_nat_req_t,
    parameter  type               nat_rsp_t  = stk_pkg::stk_nat_rsp_t,
    parameter  type               req_t      = stk_pkg::stk_chan_req_t,
    localparam int unsigned       CH_N       = CFG.num_channels,
    localparam int unsigned       TENANTS    = stk_pkg::NUM_TENANTS
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   open_i,
    input  nat_req_t                               nat_req_i,
    output nat_rsp_t                               nat_rsp_o,
    input  stk_pkg::stk_port_cfg_t                 port_cfg_i,
    input  stk_pkg::stk_map_cfg_t                  map_cfg_i,
    input  stk_pkg::stk_tenant_cfg_t               tenant_cfg_i[TENANTS],
    input  stk_pkg::stk_qos_cfg_t                  qos_cfg_i,
    output logic                     [TENANTS-1:0] adm_valid_o [   CH_N],
    output req_t                                   adm_req_o   [   CH_N][TENANTS],
    input  logic                     [TENANTS-1:0] adm_grant_i [   CH_N],
    output stk_pkg::stk_wdata_t                    wdata_o,
    input  logic                                   rsp_valid_i,
    input  stk_pkg::stk_line_rsp_t                 rsp_i,
    output stk_pkg::stk_lat_sample_t               lat_sample_o,
    output logic                                   idle_o
);

  localparam int unsigned CH_IW = (CH_N <= 1) ? 1 : $clog2(CH_N);

  logic                           push;
  logic [              CH_IW-1:0] push_channel;
  req_t                           push_req;
  logic                           push_ready;
  logic                           wr_present;
  logic [stk_pkg::RSP_SLOT_W-1:0] wr_index;
  logic                           wr_granted;
  logic                           queue_empty;

  // ---- Front end -------------------------------------------------------------

  stk_port_nat_front #(
      .CFG       (CFG),
      .PORT_INDEX(PORT_INDEX),
      .nat_req_t (nat_req_t),
      .nat_rsp_t (nat_rsp_t),
      .req_t     (req_t)
  ) u_front (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .open_i        (open_i),
      .nat_req_i     (nat_req_i),
      .nat_rsp_o     (nat_rsp_o),
      .port_cfg_i    (port_cfg_i),
      .map_cfg_i     (map_cfg_i),
      .tenant_cfg_i  (tenant_cfg_i),
      .qos_cfg_i     (qos_cfg_i),
      .push_o        (push),
      .push_channel_o(push_channel),
      .push_req_o    (push_req),
      .push_ready_i  (push_ready),
      .wr_present_i  (wr_present),
      .wr_index_i    (wr_index),
      .wr_granted_i  (wr_granted),
      .queue_empty_i (queue_empty),
      .wdata_o       (wdata_o),
      .rsp_valid_i   (rsp_valid_i),
      .rsp_i         (rsp_i),
      .lat_sample_o  (lat_sample_o),
      .idle_o        (idle_o)
  );

  // ---- Tenant queues ---------------------------------------------------------

  stk_port_tq #(
      .CFG  (CFG),
      .req_t(req_t)
  ) u_tq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (push),
      .push_channel_i(push_channel),
      .push_req_i    (push_req),
      .push_ready_o  (push_ready),
      .adm_valid_o   (adm_valid_o),
      .adm_req_o     (adm_req_o),
      .adm_grant_i   (adm_grant_i),
      .wr_present_o  (wr_present),
      .wr_index_o    (wr_index),
      .wr_granted_o  (wr_granted),
      .empty_o       (queue_empty)
  );

endmodule
