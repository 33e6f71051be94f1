// ============================================================================
// stk_chan_rest.sv
// Layout top of stk_chan without its laid-out units
// ============================================================================

module stk_chan_rest #(
    parameter  stk_pkg::stk_cfg_t CFG        = stk_pkg::STK_CFG_AXI,
    parameter  type               req_t      = stk_pkg::stk_chan_req_t,
    parameter  type               wdata_t    = stk_pkg::stk_wdata_t,
    parameter  type               rsp_t      = stk_pkg::stk_line_rsp_t,
    parameter  type               tag_t      = stk_pkg::stk_rd_tag_t,
    localparam int unsigned       NUM_PORTS  = CFG.num_ports,
    localparam int unsigned       PORT_IDX_W = stk_pkg::stk_clog2(NUM_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic init_busy_i,
    input stk_pkg::stk_row_cmd_t init_cmd_i,
    output logic mrs_ready_o,
    input stk_pkg::stk_timing_t timing_shadow_i,
    input logic timing_commit_i,
    output logic timing_pending_o,
    input stk_pkg::stk_chan_ctrl_t chan_ctrl_i,
    input stk_pkg::stk_power_cfg_t power_cfg_i,
    input stk_pkg::stk_sched_cfg_t sched_cfg_i,
    output logic [stk_pkg::ENTRY_COUNT_W-1:0] tenant_count_o[stk_pkg::NUM_TENANTS],
    output logic [stk_pkg::ENTRY_COUNT_W-1:0] free_count_o,
    output stk_pkg::stk_power_state_e power_state_o,
    output logic ref_overrun_o,
    input logic enq_valid_i,
    input req_t enq_req_i,
    output logic enq_ready_o,
    input wdata_t wdata_i,
    input stk_pkg::stk_lane_mask_t erasure_mask_i,
    input logic erasure_load_i,
    output logic erasure_busy_o,
    output logic erasure_full_o,
    output stk_pkg::stk_ecc_evt_t ecc_evt_o,
    output logic record_overflow_o,
    output logic phy_missing_o,
    output logic phy_spurious_o,
    output logic [NUM_PORTS-1:0] rsp_avail_o,
    input logic rsp_take_i,
    input logic [PORT_IDX_W-1:0] rsp_take_port_i,
    output logic rsp_valid_o,
    output rsp_t rsp_o,
    output stk_pkg::stk_phy_cmd_t phy_cmd_o,
    output stk_pkg::stk_phy_wdata_t phy_wdata_o,
    input stk_pkg::stk_phy_rdata_t phy_rdata_i,
    output logic idle_o
);

  // The units that are laid out on their own and the decoder are removed by
  // syn/stk_rest.tcl after elaboration, and their pins become ports of this
  // top. What remains is the channel's own registers and steering and the
  // read path of stk_chan_rd around the decoder.
  stk_chan #(
      .CFG    (CFG),
      .req_t  (req_t),
      .wdata_t(wdata_t),
      .rsp_t  (rsp_t),
      .tag_t  (tag_t)
  ) u_chan (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (enable_i),
      .init_busy_i      (init_busy_i),
      .init_cmd_i       (init_cmd_i),
      .mrs_ready_o      (mrs_ready_o),
      .timing_shadow_i  (timing_shadow_i),
      .timing_commit_i  (timing_commit_i),
      .timing_pending_o (timing_pending_o),
      .chan_ctrl_i      (chan_ctrl_i),
      .power_cfg_i      (power_cfg_i),
      .sched_cfg_i      (sched_cfg_i),
      .tenant_count_o   (tenant_count_o),
      .free_count_o     (free_count_o),
      .power_state_o    (power_state_o),
      .ref_overrun_o    (ref_overrun_o),
      .enq_valid_i      (enq_valid_i),
      .enq_req_i        (enq_req_i),
      .enq_ready_o      (enq_ready_o),
      .wdata_i          (wdata_i),
      .erasure_mask_i   (erasure_mask_i),
      .erasure_load_i   (erasure_load_i),
      .erasure_busy_o   (erasure_busy_o),
      .erasure_full_o   (erasure_full_o),
      .ecc_evt_o        (ecc_evt_o),
      .record_overflow_o(record_overflow_o),
      .phy_missing_o    (phy_missing_o),
      .phy_spurious_o   (phy_spurious_o),
      .rsp_avail_o      (rsp_avail_o),
      .rsp_take_i       (rsp_take_i),
      .rsp_take_port_i  (rsp_take_port_i),
      .rsp_valid_o      (rsp_valid_o),
      .rsp_o            (rsp_o),
      .phy_cmd_o        (phy_cmd_o),
      .phy_wdata_o      (phy_wdata_o),
      .phy_rdata_i      (phy_rdata_i),
      .idle_o           (idle_o)
  );

endmodule
