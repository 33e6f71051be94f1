// ============================================================================
// stk_regs_rest.sv
// Layout top of stk_regs without its register groups
// ============================================================================

module stk_regs_rest #(
    parameter stk_pkg::stk_cfg_t CFG = stk_pkg::STK_CFG_AXI
) (
    input logic clk_i,
    input logic rst_ni,
    input stk_pkg::stk_apb_req_t apb_req_i,
    output stk_pkg::stk_apb_rsp_t apb_rsp_o,
    output logic irq_o,
    output stk_pkg::stk_timing_t timing_shadow_o,
    output logic timing_commit_o,
    input logic [CFG.num_channels-1:0] timing_pending_i,
    output stk_pkg::stk_chan_ctrl_t chan_ctrl_o,
    output logic init_start_o,
    output stk_pkg::stk_init_entry_t init_table_o[CFG.init_table_depth],
    output logic [5:0] init_len_o,
    output logic [31:0] train_timeout_o,
    input logic init_busy_i,
    input logic init_done_i,
    input logic init_fail_i,
    output stk_pkg::stk_map_cfg_t map_cfg_o,
    output stk_pkg::stk_tenant_cfg_t tenant_cfg_o[stk_pkg::NUM_TENANTS],
    output stk_pkg::stk_port_cfg_t port_cfg_o[CFG.num_ports],
    output logic map_conflict_o,
    input logic idle_i,
    output stk_pkg::stk_qos_cfg_t qos_cfg_o,
    output stk_pkg::stk_lane_mask_t erasure_mask_o[CFG.num_channels],
    output logic [CFG.num_channels-1:0] erasure_load_o,
    input logic [CFG.num_channels-1:0] erasure_busy_i,
    input logic [CFG.num_channels-1:0] erasure_full_i,
    input stk_pkg::stk_ecc_evt_t ecc_evt_i[CFG.num_channels],
    input logic [CFG.num_channels-1:0] phy_missing_i,
    input logic [CFG.num_channels-1:0] phy_spurious_i,
    output stk_pkg::stk_power_cfg_t power_cfg_o,
    input stk_pkg::stk_power_state_e power_state_i[CFG.num_channels],
    input logic [CFG.num_channels-1:0] ref_overrun_i,
    output stk_pkg::stk_scrub_cfg_t scrub_cfg_o,
    input logic [CFG.num_channels-1:0] scrub_pass_i,
    input stk_pkg::stk_elog_entry_t elog_head_i,
    input logic [5:0] elog_count_i,
    input logic [31:0] elog_drops_i,
    input logic elog_overflow_i,
    output logic elog_pop_o,
    output logic elog_drops_clear_o,
    input logic [CFG.num_channels-1:0] record_complete_i,
    input logic [CFG.num_channels-1:0] record_overflow_i,
    input stk_pkg::stk_bw_evt_t bw_evt_i[CFG.num_channels],
    input stk_pkg::stk_lat_sample_t lat_sample_i[CFG.num_ports]
);

  // The register groups are laid out on their own, so syn/stk_rest.tcl
  // removes them after elaboration and their pins become ports of this top.
  // What remains is the APB decode, the access rules and write enables, the
  // init and interrupt registers, the status and the read select.
  stk_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .apb_req_i         (apb_req_i),
      .apb_rsp_o         (apb_rsp_o),
      .irq_o             (irq_o),
      .timing_shadow_o   (timing_shadow_o),
      .timing_commit_o   (timing_commit_o),
      .timing_pending_i  (timing_pending_i),
      .chan_ctrl_o       (chan_ctrl_o),
      .init_start_o      (init_start_o),
      .init_table_o      (init_table_o),
      .init_len_o        (init_len_o),
      .train_timeout_o   (train_timeout_o),
      .init_busy_i       (init_busy_i),
      .init_done_i       (init_done_i),
      .init_fail_i       (init_fail_i),
      .map_cfg_o         (map_cfg_o),
      .tenant_cfg_o      (tenant_cfg_o),
      .port_cfg_o        (port_cfg_o),
      .map_conflict_o    (map_conflict_o),
      .idle_i            (idle_i),
      .qos_cfg_o         (qos_cfg_o),
      .erasure_mask_o    (erasure_mask_o),
      .erasure_load_o    (erasure_load_o),
      .erasure_busy_i    (erasure_busy_i),
      .erasure_full_i    (erasure_full_i),
      .ecc_evt_i         (ecc_evt_i),
      .phy_missing_i     (phy_missing_i),
      .phy_spurious_i    (phy_spurious_i),
      .power_cfg_o       (power_cfg_o),
      .power_state_i     (power_state_i),
      .ref_overrun_i     (ref_overrun_i),
      .scrub_cfg_o       (scrub_cfg_o),
      .scrub_pass_i      (scrub_pass_i),
      .elog_head_i       (elog_head_i),
      .elog_count_i      (elog_count_i),
      .elog_drops_i      (elog_drops_i),
      .elog_overflow_i   (elog_overflow_i),
      .elog_pop_o        (elog_pop_o),
      .elog_drops_clear_o(elog_drops_clear_o),
      .record_complete_i (record_complete_i),
      .record_overflow_i (record_overflow_i),
      .bw_evt_i          (bw_evt_i),
      .lat_sample_i      (lat_sample_i)
  );

endmodule
