// ============================================================================
// stk_rfm.sv
// Row-hammer refresh-management unit
// ============================================================================

module stk_rfm #(
    parameter  stk_pkg::stk_cfg_t CFG         = stk_pkg::STK_CFG_AXI,
    parameter  type               obs_t       = stk_pkg::stk_rfm_obs_t,
    parameter  type               req_t       = stk_pkg::stk_rfm_req_t,
    parameter  type               apb_req_t   = stk_pkg::stk_apb_req_t,
    parameter  type               apb_rsp_t   = stk_pkg::stk_apb_rsp_t,
    localparam int unsigned       NUM_CH      = CFG.num_channels,
    localparam int unsigned       NUM_BANKS   = CFG.num_bank_groups * CFG.banks_per_group,
    localparam int unsigned       NUM_TENANTS = CFG.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,
    input apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic irq_o,
    input obs_t obs_i[NUM_CH],
    output req_t req_o[NUM_CH][NUM_BANKS],
    output logic [NUM_CH-1:0][NUM_BANKS-1:0] hold_o,
    output logic [stk_rfm_pkg::RADIUS_W-1:0] radius_o,
    output logic [stk_rfm_pkg::WINDOW_LOG2_W-1:0] window_log2_o
);

  import stk_pkg::*;
  import stk_rfm_pkg::*;

  // ---- Channels --------------------------------------------------------------

  stk_rfm_regs_t                            regs;
  logic          [NUM_BANKS-1:0][RAA_W-1:0] raa     [NUM_CH];
  stk_rfm_evt_t                             evt     [NUM_CH];
  logic          [   NUM_CH-1:0]            raa_sat;
  logic          [   NUM_CH-1:0]            est_sat;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    stk_rfm_chan #(
        .CFG  (CFG),
        .obs_t(obs_t),
        .req_t(req_t)
    ) u_chan (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .regs_i(regs),
        .obs_i (obs_i[c]),
        .req_o (req_o[c]),
        .hold_o(hold_o[c]),
        .raa_o (raa[c]),
        .evt_o (evt[c])
    );

    assign raa_sat[c] = evt[c].raa_saturated;
    assign est_sat[c] = evt[c].est_saturated;
  end

  // ---- Registers -------------------------------------------------------------

  logic                      snapshot;
  logic                      clear;
  logic [TENANT_COUNT_W-1:0] drfm_limit   [NUM_TENANTS];
  logic [   NUM_TENANTS-1:0] tenant_limit;
  logic [      TENANT_W-1:0] count_tenant;
  logic [               1:0] count_kind;
  logic [TENANT_COUNT_W-1:0] count_rdata;

  stk_rfm_regs #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .apb_req_i     (apb_req_i),
      .apb_rsp_o     (apb_rsp_o),
      .irq_o         (irq_o),
      .regs_o        (regs),
      .radius_o      (radius_o),
      .window_log2_o (window_log2_o),
      .raa_i         (raa),
      .hold_i        (hold_o),
      .raa_sat_i     (raa_sat),
      .est_sat_i     (est_sat),
      .snapshot_o    (snapshot),
      .clear_o       (clear),
      .drfm_limit_o  (drfm_limit),
      .tenant_limit_i(tenant_limit),
      .count_tenant_o(count_tenant),
      .count_kind_o  (count_kind),
      .count_rdata_i (count_rdata)
  );

  // ---- Tenant counts ---------------------------------------------------------

  stk_rfm_cnt #(
      .CFG(CFG)
  ) u_cnt (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .evt_i        (evt),
      .snapshot_i   (snapshot),
      .clear_i      (clear),
      .drfm_limit_i (drfm_limit),
      .limit_o      (tenant_limit),
      .read_tenant_i(count_tenant),
      .read_kind_i  (count_kind),
      .read_data_o  (count_rdata)
  );

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  // The register map is laid out for these ranges
  initial
    assert (NUM_CH >= 1 && NUM_CH <= 4 && NUM_BANKS == stk_pkg::NUM_BANKS &&
            NUM_TENANTS >= 1 && NUM_TENANTS <= stk_pkg::NUM_TENANTS &&
            CFG.rfm_track_entries >= 2 && CFG.rfm_track_entries <= 255);

  // With the tracker disabled only the counts hold a bank
  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan_check
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
      a_disabled_count_hold :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !regs.enable |=> (!hold_o[c][b] || (raa[c][b] >= $past(regs.raa_mmt))));
    end
  end
`endif

endmodule
