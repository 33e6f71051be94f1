// ============================================================================
// stk_core.sv
// Shared core: registers, init, admission, channels, crossbar
// ============================================================================

module stk_core #(
    parameter  stk_pkg::stk_cfg_t CFG          = stk_pkg::STK_CFG_AXI,
    parameter  type               req_t        = stk_pkg::stk_chan_req_t,
    parameter  type               wdata_t      = stk_pkg::stk_wdata_t,
    parameter  type               rsp_t        = stk_pkg::stk_line_rsp_t,
    parameter  type               tag_t        = stk_pkg::stk_rd_tag_t,
    localparam int unsigned       NUM_PORTS    = CFG.num_ports,
    localparam int unsigned       NUM_CHANNELS = CFG.num_channels
) (
    input logic clk_i,
    input logic rst_ni,
    input stk_pkg::stk_apb_req_t apb_req_i,
    output stk_pkg::stk_apb_rsp_t apb_rsp_o,
    output logic irq_o,
    output stk_pkg::stk_phy_cmd_t phy_cmd_o[NUM_CHANNELS],
    output stk_pkg::stk_phy_wdata_t phy_wdata_o[NUM_CHANNELS],
    input stk_pkg::stk_phy_rdata_t phy_rdata_i[NUM_CHANNELS],
    output logic phy_init_req_o,
    input logic phy_init_done_i,
    input logic phy_init_error_i,
    output logic open_o,
    output stk_pkg::stk_map_cfg_t map_cfg_o,
    output stk_pkg::stk_tenant_cfg_t tenant_cfg_o[stk_pkg::NUM_TENANTS],
    output stk_pkg::stk_port_cfg_t port_cfg_o[NUM_PORTS],
    output stk_pkg::stk_qos_cfg_t qos_cfg_o,
    input logic [stk_pkg::NUM_TENANTS-1:0] adm_valid_i[NUM_PORTS][NUM_CHANNELS],
    input req_t adm_req_i[NUM_PORTS][NUM_CHANNELS][stk_pkg::NUM_TENANTS],
    output logic [stk_pkg::NUM_TENANTS-1:0] adm_grant_o[NUM_PORTS][NUM_CHANNELS],
    input wdata_t wdata_i[NUM_PORTS],
    output logic rsp_valid_o[NUM_PORTS],
    output rsp_t rsp_o[NUM_PORTS],
    input logic port_idle_i[NUM_PORTS],
    input stk_pkg::stk_lat_sample_t lat_sample_i[NUM_PORTS]
);

  import stk_pkg::*;

  localparam int unsigned PORT_IDX_W = stk_clog2(NUM_PORTS);

  // ---- Registers ---------------------------------------------------------------

  stk_timing_t                         timing_shadow;
  logic                                timing_commit;
  logic             [NUM_CHANNELS-1:0] timing_pending;
  stk_chan_ctrl_t                      chan_ctrl;
  logic                                init_start;
  stk_init_entry_t                     init_table       [CFG.init_table_depth];
  logic             [             5:0] init_len;
  logic             [            31:0] train_timeout;
  logic                                init_busy;
  logic                                init_done;
  logic                                init_fail;
  logic                                map_conflict;
  logic                                block_idle;
  stk_qos_cfg_t                        qos_cfg;
  stk_lane_mask_t                      erasure_mask     [        NUM_CHANNELS];
  logic             [NUM_CHANNELS-1:0] erasure_load;
  logic             [NUM_CHANNELS-1:0] erasure_busy;
  logic             [NUM_CHANNELS-1:0] erasure_full;
  stk_ecc_evt_t                        ecc_evt          [        NUM_CHANNELS];
  logic             [NUM_CHANNELS-1:0] phy_missing;
  logic             [NUM_CHANNELS-1:0] phy_spurious;
  stk_bw_evt_t                         bw_evt           [        NUM_CHANNELS];
  stk_power_cfg_t                      power_cfg;
  stk_scrub_cfg_t                      scrub_cfg;
  logic                                elog_pop;
  logic                                elog_drops_clear;
  stk_power_state_e                    power_state      [        NUM_CHANNELS];
  logic             [NUM_CHANNELS-1:0] ref_overrun;
  logic             [NUM_CHANNELS-1:0] scrub_pass;
  logic             [NUM_CHANNELS-1:0] record_complete;
  logic             [NUM_CHANNELS-1:0] record_overflow;
  stk_elog_entry_t                     elog_head;
  logic             [             5:0] elog_count;
  logic             [            31:0] elog_drops;
  logic                                elog_overflow;

  stk_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .apb_req_i         (apb_req_i),
      .apb_rsp_o         (apb_rsp_o),
      .irq_o             (irq_o),
      .timing_shadow_o   (timing_shadow),
      .timing_commit_o   (timing_commit),
      .timing_pending_i  (timing_pending),
      .chan_ctrl_o       (chan_ctrl),
      .init_start_o      (init_start),
      .init_table_o      (init_table),
      .init_len_o        (init_len),
      .train_timeout_o   (train_timeout),
      .init_busy_i       (init_busy),
      .init_done_i       (init_done),
      .init_fail_i       (init_fail),
      .map_cfg_o         (map_cfg_o),
      .tenant_cfg_o      (tenant_cfg_o),
      .port_cfg_o        (port_cfg_o),
      .map_conflict_o    (map_conflict),
      .idle_i            (block_idle),
      .qos_cfg_o         (qos_cfg),
      .erasure_mask_o    (erasure_mask),
      .erasure_load_o    (erasure_load),
      .erasure_busy_i    (erasure_busy),
      .erasure_full_i    (erasure_full),
      .ecc_evt_i         (ecc_evt),
      .phy_missing_i     (phy_missing),
      .phy_spurious_i    (phy_spurious),
      .power_cfg_o       (power_cfg),
      .power_state_i     (power_state),
      .ref_overrun_i     (ref_overrun),
      .scrub_cfg_o       (scrub_cfg),
      .scrub_pass_i      (scrub_pass),
      .elog_head_i       (elog_head),
      .elog_count_i      (elog_count),
      .elog_drops_i      (elog_drops),
      .elog_overflow_i   (elog_overflow),
      .elog_pop_o        (elog_pop),
      .elog_drops_clear_o(elog_drops_clear),
      .record_complete_i (record_complete),
      .record_overflow_i (record_overflow),
      .bw_evt_i          (bw_evt),
      .lat_sample_i      (lat_sample_i)
  );

  // ---- Init ------------------------------------------------------------------

  stk_row_cmd_t                    init_cmd;
  logic         [NUM_CHANNELS-1:0] mrs_ready;

  stk_init #(
      .CFG(CFG)
  ) u_init (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (init_start),
      .table_i         (init_table),
      .len_i           (init_len),
      .train_timeout_i (train_timeout),
      .phy_init_req_o  (phy_init_req_o),
      .phy_init_done_i (phy_init_done_i),
      .phy_init_error_i(phy_init_error_i),
      .mrs_ready_i     (&mrs_ready),
      .cmd_o           (init_cmd),
      .busy_o          (init_busy),
      .done_o          (init_done),
      .fail_o          (init_fail)
  );

  assign open_o = init_done && !map_conflict;
  assign qos_cfg_o = qos_cfg;

  // ---- Patrol scrub and error log --------------------------------------------

  logic scrub_valid[NUM_CHANNELS];
  req_t scrub_req  [NUM_CHANNELS];
  logic scrub_grant[NUM_CHANNELS];

  stk_scrub #(
      .CFG  (CFG),
      .req_t(req_t)
  ) u_scrub (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (init_done),
      .scrub_cfg_i       (scrub_cfg),
      .scrub_valid_o     (scrub_valid),
      .scrub_req_o       (scrub_req),
      .scrub_grant_i     (scrub_grant),
      .ecc_evt_i         (ecc_evt),
      .record_overflow_i (record_overflow),
      .pass_pulse_o      (scrub_pass),
      .record_complete_o (record_complete),
      .elog_head_o       (elog_head),
      .elog_count_o      (elog_count),
      .elog_drops_o      (elog_drops),
      .elog_overflow_o   (elog_overflow),
      .elog_pop_i        (elog_pop),
      .elog_drops_clear_i(elog_drops_clear)
  );

  // ---- Admission and channels ------------------------------------------------

  logic                                    chan_idle      [NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0][ NUM_PORTS-1:0] rsp_avail;
  logic [NUM_CHANNELS-1:0]                 rsp_take;
  logic [NUM_CHANNELS-1:0][PORT_IDX_W-1:0] rsp_take_port;
  logic [NUM_CHANNELS-1:0]                 chan_rsp_valid;
  rsp_t [NUM_CHANNELS-1:0]                 chan_rsp;

  // ---- Token buckets ---------------------------------------------------------

  logic [ NUM_TENANTS-1:0]                 token_charge   [NUM_CHANNELS];
  logic [ NUM_TENANTS-1:0]                 has_tokens     [NUM_CHANNELS];

  stk_qos_tokens #(
      .CFG(CFG)
  ) u_tokens (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .token_rate_i (qos_cfg.token_rate),
      .token_depth_i(qos_cfg.token_depth),
      .charge_i     (token_charge),
      .has_tokens_o (has_tokens)
  );

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    logic   [  NUM_TENANTS-1:0] req_valid   [  NUM_PORTS];
    req_t                       req         [  NUM_PORTS] [NUM_TENANTS];
    logic   [  NUM_TENANTS-1:0] grant       [  NUM_PORTS];
    logic   [ENTRY_COUNT_W-1:0] tenant_count[NUM_TENANTS];
    logic   [ENTRY_COUNT_W-1:0] free_count;
    logic                       enq_valid;
    req_t                       enq_req;
    logic                       enq_ready;
    wdata_t                     wdata;
    logic                       rsp_valid;
    rsp_t                       rsp;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign req_valid[p]      = adm_valid_i[p][c];
      assign req[p]            = adm_req_i[p][c];
      assign adm_grant_o[p][c] = grant[p];
    end


    stk_qos #(
        .CFG  (CFG),
        .req_t(req_t)
    ) u_qos (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .qos_cfg_i     (qos_cfg),
        .req_valid_i   (req_valid),
        .req_i         (req),
        .grant_o       (grant),
        .scrub_valid_i (scrub_valid[c]),
        .scrub_req_i   (scrub_req[c]),
        .scrub_grant_o (scrub_grant[c]),
        .tenant_count_i(tenant_count),
        .free_count_i  (free_count),
        .has_tokens_i  (has_tokens[c]),
        .charge_o      (token_charge[c]),
        .enq_ready_i   (enq_ready),
        .enq_valid_o   (enq_valid),
        .enq_req_o     (enq_req)
    );

    stk_core_wsel #(
        .CFG    (CFG),
        .req_t  (req_t),
        .wdata_t(wdata_t)
    ) u_wsel (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .grant_i      (grant),
        .scrub_grant_i(scrub_grant[c]),
        .enq_valid_i  (enq_valid),
        .enq_req_i    (enq_req),
        .wdata_i      (wdata_i),
        .wdata_o      (wdata),
        .bw_evt_o     (bw_evt[c])
    );

    stk_chan #(
        .CFG    (CFG),
        .req_t  (req_t),
        .wdata_t(wdata_t),
        .rsp_t  (rsp_t),
        .tag_t  (tag_t)
    ) u_chan (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .enable_i         (init_done),
        .init_busy_i      (init_busy),
        .init_cmd_i       (init_cmd),
        .mrs_ready_o      (mrs_ready[c]),
        .timing_shadow_i  (timing_shadow),
        .timing_commit_i  (timing_commit),
        .timing_pending_o (timing_pending[c]),
        .chan_ctrl_i      (chan_ctrl),
        .power_cfg_i      (power_cfg),
        .sched_cfg_i      (qos_cfg.sched),
        .tenant_count_o   (tenant_count),
        .free_count_o     (free_count),
        .power_state_o    (power_state[c]),
        .ref_overrun_o    (ref_overrun[c]),
        .enq_valid_i      (enq_valid),
        .enq_req_i        (enq_req),
        .enq_ready_o      (enq_ready),
        .wdata_i          (wdata),
        .erasure_mask_i   (erasure_mask[c]),
        .erasure_load_i   (erasure_load[c]),
        .erasure_busy_o   (erasure_busy[c]),
        .erasure_full_o   (erasure_full[c]),
        .ecc_evt_o        (ecc_evt[c]),
        .record_overflow_o(record_overflow[c]),
        .phy_missing_o    (phy_missing[c]),
        .phy_spurious_o   (phy_spurious[c]),
        .rsp_avail_o      (rsp_avail[c]),
        .rsp_take_i       (rsp_take[c]),
        .rsp_take_port_i  (rsp_take_port[c]),
        .rsp_valid_o      (rsp_valid),
        .rsp_o            (rsp),
        .phy_cmd_o        (phy_cmd_o[c]),
        .phy_wdata_o      (phy_wdata_o[c]),
        .phy_rdata_i      (phy_rdata_i[c]),
        .idle_o           (chan_idle[c])
    );

    assign chan_rsp_valid[c] = rsp_valid;
    assign chan_rsp[c]       = rsp;

`ifndef SYNTHESIS
    a_scrub_is_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     scrub_grant[c] |-> (enq_req.scrub && enq_req.write && enq_req.partial));
`endif
  end

  // ---- Response crossbar -----------------------------------------------------

  logic [NUM_PORTS-1:0] port_rsp_valid;
  rsp_t [NUM_PORTS-1:0] port_rsp;

  stk_xbar #(
      .CFG  (CFG),
      .rsp_t(rsp_t)
  ) u_xbar (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .avail_i         (rsp_avail),
      .take_o          (rsp_take),
      .take_port_o     (rsp_take_port),
      .chan_rsp_valid_i(chan_rsp_valid),
      .chan_rsp_i      (chan_rsp),
      .port_rsp_valid_o(port_rsp_valid),
      .port_rsp_o      (port_rsp)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rsp
    assign rsp_valid_o[p] = port_rsp_valid[p];
    assign rsp_o[p]       = port_rsp[p];
  end

  // ---- Idle ------------------------------------------------------------------

  always_comb begin
    block_idle = 1'b1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      block_idle = block_idle && port_idle_i[p];
    end
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      block_idle = block_idle && chan_idle[c];
    end
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  logic port_write_once_ok;
  logic closed_request;

  // A port's write buffer has one read port, so one write grant per cycle
  always_comb begin
    port_write_once_ok = 1'b1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      int unsigned writes;
      writes = 0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
          writes += 32'(adm_grant_o[p][c][t] && adm_req_i[p][c][t].write);
        end
      end
      if (writes > 1) begin
        port_write_once_ok = 1'b0;
      end
    end
  end

  always_comb begin
    closed_request = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        closed_request = closed_request || ((adm_valid_i[p][c] != '0) && !init_done);
      end
    end
  end

  a_one_write_grant_per_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_write_once_ok);
  a_no_request_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !closed_request);
`endif

endmodule
