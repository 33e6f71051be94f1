// ============================================================================
// stk_regs.sv
// APB register file, shadows, status and interrupts
// ============================================================================

module stk_regs #(
    parameter stk_pkg::stk_cfg_t CFG = stk_pkg::STK_CFG_AXI
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  stk_pkg::stk_apb_req_t                           apb_req_i,
    output stk_pkg::stk_apb_rsp_t                           apb_rsp_o,
    output logic                                            irq_o,
    output stk_pkg::stk_timing_t                            timing_shadow_o,
    output logic                                            timing_commit_o,
    input  logic                     [CFG.num_channels-1:0] timing_pending_i,
    output stk_pkg::stk_chan_ctrl_t                         chan_ctrl_o,
    output logic                                            init_start_o,
    output stk_pkg::stk_init_entry_t                        init_table_o    [CFG.init_table_depth],
    output logic                     [                 5:0] init_len_o,
    output logic                     [                31:0] train_timeout_o,
    input  logic                                            init_busy_i,
    input  logic                                            init_done_i,
    input  logic                                            init_fail_i,
    output stk_pkg::stk_map_cfg_t                           map_cfg_o,
    output stk_pkg::stk_tenant_cfg_t                        tenant_cfg_o    [stk_pkg::NUM_TENANTS],
    output stk_pkg::stk_port_cfg_t                          port_cfg_o      [       CFG.num_ports],
    output logic                                            map_conflict_o,
    input  logic                                            idle_i,
    output stk_pkg::stk_qos_cfg_t                           qos_cfg_o,
    output stk_pkg::stk_lane_mask_t                         erasure_mask_o  [    CFG.num_channels],
    output logic                     [CFG.num_channels-1:0] erasure_load_o,
    input  logic                     [CFG.num_channels-1:0] erasure_busy_i,
    input  logic                     [CFG.num_channels-1:0] erasure_full_i,
    input  stk_pkg::stk_ecc_evt_t                           ecc_evt_i       [    CFG.num_channels],
    input  logic                     [CFG.num_channels-1:0] phy_missing_i,
    input  logic                     [CFG.num_channels-1:0] phy_spurious_i
);

  import stk_pkg::*;
  import stk_regs_pkg::*;

  localparam int unsigned NUM_CH = CFG.num_channels;
  localparam int unsigned NUM_PORTS = CFG.num_ports;
  localparam int unsigned INIT_DEPTH = CFG.init_table_depth;
  localparam int unsigned INIT_IDX_W = stk_clog2(INIT_DEPTH);
  localparam int unsigned CH_IDX_W = stk_clog2(NUM_CH);
  localparam int unsigned TENANT_IDX_W = stk_clog2(NUM_TENANTS);

  localparam logic [APB_DATA_W-1:0] CONFIG_VALUE = {
    20'd0, 4'(CFG.num_tenants), 4'(CFG.num_channels), 4'(CFG.num_ports)
  };

  // ---- APB access ------------------------------------------------------------

  logic                    access;
  logic                    write_access;
  logic                    in_range;
  logic [  REG_PAGE_W-1:0] page;
  logic [  REG_WORD_W-1:0] word;
  logic [  APB_DATA_W-1:0] wdata;
  logic [REG_OFFSET_W-1:2] offset;
  logic [    CH_IDX_W-1:0] ecc_channel;
  logic [   ECC_REG_W-1:0] ecc_reg;

  assign access = apb_req_i.psel && apb_req_i.penable;
  assign write_access = access && apb_req_i.pwrite;
  assign in_range     = (apb_req_i.paddr[1:0] == '0) &&
      (apb_req_i.paddr[APB_ADDR_W-1:REG_OFFSET_W] == '0);
  assign offset = apb_req_i.paddr[REG_OFFSET_W-1:2];
  assign page = apb_req_i.paddr[8+:REG_PAGE_W];
  assign word = apb_req_i.paddr[2+:REG_WORD_W];
  assign wdata = apb_req_i.pwdata;
  assign ecc_channel = apb_req_i.paddr[4+:CH_IDX_W];
  assign ecc_reg = apb_req_i.paddr[2+:ECC_REG_W];

  // ---- Register decode -------------------------------------------------------

  logic sel_global;
  logic sel_timing;
  logic sel_chan_ctrl;
  logic sel_init;
  logic sel_init_entry;
  logic sel_map;
  logic sel_tenant;
  logic sel_port;
  logic sel_qos;
  logic sel_mask;
  logic sel_counter;
  logic mapped;

  always_comb begin
    sel_global = (page == PAGE_GLOBAL) && (word <= WORD_PHY_ERROR);
    sel_timing = (page == PAGE_TIMING) && (32'(word) < NUM_TIMING);
    sel_chan_ctrl = (page == PAGE_TIMING) && (word >= WORD_LATENCY) && (word <= WORD_IDLE_CLOSE);
    sel_init = (page == PAGE_INIT) &&
        ((word == WORD_INIT_LEN) || (word == WORD_INIT_TRAIN_TIMEOUT));
    sel_init_entry = (page == PAGE_INIT) && apb_req_i.paddr[INIT_ENTRY_BIT] &&
        (32'(apb_req_i.paddr[INIT_ENTRY_BIT-1:2]) < INIT_DEPTH);
    sel_map = (page == PAGE_MAP) && (word <= WORD_MAP_CTRL);
    sel_tenant = (page == PAGE_TENANT) && (apb_req_i.paddr[2+:TENANT_REG_W] <= TREG_WIN_CTRL);
    sel_port = (page == PAGE_PORT) && (32'(word) < NUM_PORTS);
    sel_qos = (page == PAGE_QOS) && (32'(word) < NUM_TENANTS);
    sel_mask = (page == PAGE_ECC) && !apb_req_i.paddr[ECC_COUNTER_BIT] &&
        (32'(apb_req_i.paddr[ECC_COUNTER_BIT-1:4]) < NUM_CH) &&
        (32'(ecc_reg) < NUM_MASK_WORDS);
    sel_counter = (page == PAGE_ECC) && apb_req_i.paddr[ECC_COUNTER_BIT] &&
        (32'(apb_req_i.paddr[ECC_COUNTER_BIT-1:4]) < NUM_CH);
    mapped = in_range && (sel_global || sel_timing || sel_chan_ctrl || sel_init ||
                          sel_init_entry || sel_map || sel_tenant || sel_port || sel_qos ||
                          sel_mask || sel_counter);
  end

  // ---- Access rules ----------------------------------------------------------

  logic              read_only;
  logic              static_reg;
  logic              map_reg;
  logic              value_ok;
  logic              map_value_ok;
  logic              write_error;
  logic              write_en;
  logic [NUM_CH-1:0] erasure_over;

  assign read_only = sel_global &&
      ((word == WORD_ID) || (word == WORD_CONFIG) || (word == WORD_STATUS));
  assign static_reg = (sel_chan_ctrl && (word != WORD_IDLE_CLOSE)) || sel_init || sel_init_entry;
  assign map_reg = sel_map || sel_tenant || sel_port;

  always_comb begin
    value_ok = 1'b1;
    if (sel_timing) begin
      for (int unsigned i = 0; i < NUM_TIMING; i++) begin
        if (32'(word) == i) begin
          value_ok = (wdata[15:0] & TIMING_MASK[i]) != '0;
        end
      end
    end
    if (sel_chan_ctrl && (word == WORD_LATENCY)) begin
      value_ok = (32'(wdata[4:0]) >= RL_MIN) && (32'(wdata[12:8]) >= WL_MIN);
    end
    if (sel_chan_ctrl && (word == WORD_REFRESH)) begin
      value_ok = (32'(wdata[7:4]) >= POSTPONE_MIN) && (32'(wdata[7:4]) <= POSTPONE_MAX) &&
          (32'(wdata[11:8]) <= PULLIN_MAX);
    end
    if (sel_init && (word == WORD_INIT_LEN)) begin
      value_ok = 32'(wdata[INIT_LEN_W-1:0]) <= INIT_DEPTH;
    end
    if (sel_tenant) begin
      value_ok = map_value_ok;
    end
    if (sel_qos) begin
      value_ok = wdata[QUANTUM_W-1:0] != '0;
    end
    // A timing commit during init is refused, because the drain cannot hold
    // the mode-register sequence.
    if (sel_global && (word == WORD_COMMIT)) begin
      value_ok = ((wdata[COMMIT_ERASURE+:NUM_CH] & erasure_over) == '0) &&
          !(wdata[COMMIT_TIMING] && init_busy_i);
    end
  end

  assign write_error = !mapped || read_only || (static_reg && (init_busy_i || init_done_i)) ||
      (map_reg && !idle_i) || !value_ok;
  assign write_en = write_access && !write_error;

  logic ctrl_write;
  logic commit_write;
  logic irq_status_write;
  logic irq_enable_write;
  logic phy_error_write;

  assign ctrl_write       = write_en && sel_global && (word == WORD_CTRL);
  assign commit_write     = write_en && sel_global && (word == WORD_COMMIT);
  assign irq_status_write = write_en && sel_global && (word == WORD_IRQ_STATUS);
  assign irq_enable_write = write_en && sel_global && (word == WORD_IRQ_ENABLE);
  assign phy_error_write  = write_en && sel_global && (word == WORD_PHY_ERROR);

  // ---- Control pulses --------------------------------------------------------

  logic init_start_q;
  logic timing_commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_start_q    <= 1'b0;
      timing_commit_q <= 1'b0;
    end else begin
      init_start_q    <= ctrl_write && wdata[CTRL_INIT_START] && !init_busy_i && !init_done_i;
      timing_commit_q <= commit_write && wdata[COMMIT_TIMING];
    end
  end

  assign init_start_o    = init_start_q;
  assign timing_commit_o = timing_commit_q;

  // ---- Timing shadow ---------------------------------------------------------
  // Channels copy timing_shadow_o at their safe point, so it carries the value
  // of the last commit and later writes wait for the next one.

  stk_timing_t timing_shadow_q;
  stk_timing_t timing_committed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_shadow_q <= STK_TIMING_REF;
    end else if (write_en && sel_timing) begin
      case (word)
        WORD_T_RCD_RD:  timing_shadow_q.t_rcd_rd <= wdata[7:0];
        WORD_T_RCD_WR:  timing_shadow_q.t_rcd_wr <= wdata[7:0];
        WORD_T_RP:      timing_shadow_q.t_rp <= wdata[7:0];
        WORD_T_RAS:     timing_shadow_q.t_ras <= wdata[7:0];
        WORD_T_RC:      timing_shadow_q.t_rc <= wdata[7:0];
        WORD_T_RRD_S:   timing_shadow_q.t_rrd_s <= wdata[7:0];
        WORD_T_RRD_L:   timing_shadow_q.t_rrd_l <= wdata[7:0];
        WORD_T_FAW:     timing_shadow_q.t_faw <= wdata[7:0];
        WORD_T_CCD_S:   timing_shadow_q.t_ccd_s <= wdata[7:0];
        WORD_T_CCD_L:   timing_shadow_q.t_ccd_l <= wdata[7:0];
        WORD_T_RD2WR:   timing_shadow_q.t_rd2wr <= wdata[7:0];
        WORD_T_WR2RD_S: timing_shadow_q.t_wr2rd_s <= wdata[7:0];
        WORD_T_WR2RD_L: timing_shadow_q.t_wr2rd_l <= wdata[7:0];
        WORD_T_RD2PRE:  timing_shadow_q.t_rd2pre <= wdata[7:0];
        WORD_T_WR2PRE:  timing_shadow_q.t_wr2pre <= wdata[7:0];
        WORD_T_RREFD:   timing_shadow_q.t_rrefd <= wdata[7:0];
        WORD_T_RFC_AB:  timing_shadow_q.t_rfc_ab <= wdata[11:0];
        WORD_T_RFC_PB:  timing_shadow_q.t_rfc_pb <= wdata[11:0];
        WORD_T_REFI:    timing_shadow_q.t_refi <= wdata[15:0];
        WORD_T_XP:      timing_shadow_q.t_xp <= wdata[7:0];
        WORD_T_CKE:     timing_shadow_q.t_cke <= wdata[7:0];
        WORD_T_XS:      timing_shadow_q.t_xs <= wdata[11:0];
        WORD_T_CKESR:   timing_shadow_q.t_ckesr <= wdata[7:0];
        WORD_T_MOD:     timing_shadow_q.t_mod <= wdata[7:0];
        default:        ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_committed_q <= STK_TIMING_REF;
    end else if (commit_write && wdata[COMMIT_TIMING]) begin
      timing_committed_q <= timing_shadow_q;
    end
  end

  assign timing_shadow_o = timing_committed_q;

  logic [APB_DATA_W-1:0] timing_rdata;

  always_comb begin
    case (word)
      WORD_T_RCD_RD:   timing_rdata = APB_DATA_W'(timing_shadow_q.t_rcd_rd);
      WORD_T_RCD_WR:   timing_rdata = APB_DATA_W'(timing_shadow_q.t_rcd_wr);
      WORD_T_RP:       timing_rdata = APB_DATA_W'(timing_shadow_q.t_rp);
      WORD_T_RAS:      timing_rdata = APB_DATA_W'(timing_shadow_q.t_ras);
      WORD_T_RC:       timing_rdata = APB_DATA_W'(timing_shadow_q.t_rc);
      WORD_T_RRD_S:    timing_rdata = APB_DATA_W'(timing_shadow_q.t_rrd_s);
      WORD_T_RRD_L:    timing_rdata = APB_DATA_W'(timing_shadow_q.t_rrd_l);
      WORD_T_FAW:      timing_rdata = APB_DATA_W'(timing_shadow_q.t_faw);
      WORD_T_CCD_S:    timing_rdata = APB_DATA_W'(timing_shadow_q.t_ccd_s);
      WORD_T_CCD_L:    timing_rdata = APB_DATA_W'(timing_shadow_q.t_ccd_l);
      WORD_T_RD2WR:    timing_rdata = APB_DATA_W'(timing_shadow_q.t_rd2wr);
      WORD_T_WR2RD_S:  timing_rdata = APB_DATA_W'(timing_shadow_q.t_wr2rd_s);
      WORD_T_WR2RD_L:  timing_rdata = APB_DATA_W'(timing_shadow_q.t_wr2rd_l);
      WORD_T_RD2PRE:   timing_rdata = APB_DATA_W'(timing_shadow_q.t_rd2pre);
      WORD_T_WR2PRE:   timing_rdata = APB_DATA_W'(timing_shadow_q.t_wr2pre);
      WORD_T_RREFD:    timing_rdata = APB_DATA_W'(timing_shadow_q.t_rrefd);
      WORD_T_RFC_AB:   timing_rdata = APB_DATA_W'(timing_shadow_q.t_rfc_ab);
      WORD_T_RFC_PB:   timing_rdata = APB_DATA_W'(timing_shadow_q.t_rfc_pb);
      WORD_T_REFI:     timing_rdata = APB_DATA_W'(timing_shadow_q.t_refi);
      WORD_T_XP:       timing_rdata = APB_DATA_W'(timing_shadow_q.t_xp);
      WORD_T_CKE:      timing_rdata = APB_DATA_W'(timing_shadow_q.t_cke);
      WORD_T_XS:       timing_rdata = APB_DATA_W'(timing_shadow_q.t_xs);
      WORD_T_CKESR:    timing_rdata = APB_DATA_W'(timing_shadow_q.t_ckesr);
      WORD_T_MOD:      timing_rdata = APB_DATA_W'(timing_shadow_q.t_mod);
      WORD_LATENCY:    timing_rdata = APB_DATA_W'({3'd0, chan_ctrl_o.wl, 3'd0, chan_ctrl_o.rl});
      WORD_REFRESH: begin
        timing_rdata = APB_DATA_W'({
          chan_ctrl_o.ref_pullin_max, chan_ctrl_o.ref_postpone_max, 3'd0, chan_ctrl_o.ref_mode
        });
      end
      WORD_IDLE_CLOSE: timing_rdata = APB_DATA_W'(chan_ctrl_o.idle_close);
      default:         timing_rdata = '0;
    endcase
  end

  // ---- Channel control -------------------------------------------------------

  stk_chan_ctrl_t chan_ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_ctrl_q <= CHAN_CTRL_RESET;
    end else if (write_en && sel_chan_ctrl) begin
      case (word)
        WORD_LATENCY: begin
          chan_ctrl_q.rl <= wdata[4:0];
          chan_ctrl_q.wl <= wdata[12:8];
        end
        WORD_REFRESH: begin
          chan_ctrl_q.ref_mode         <= stk_ref_mode_e'(wdata[0]);
          chan_ctrl_q.ref_postpone_max <= wdata[7:4];
          chan_ctrl_q.ref_pullin_max   <= wdata[11:8];
        end
        WORD_IDLE_CLOSE: chan_ctrl_q.idle_close <= wdata[7:0];
        default:         ;
      endcase
    end
  end

  assign chan_ctrl_o = chan_ctrl_q;

  // ---- Init ------------------------------------------------------------------

  logic            [INIT_LEN_W-1:0] init_len_q;
  logic            [          31:0] train_timeout_q;
  stk_init_entry_t                  init_table_q    [INIT_DEPTH];
  logic            [INIT_IDX_W-1:0] init_idx;

  assign init_idx = apb_req_i.paddr[2+:INIT_IDX_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_len_q      <= '0;
      train_timeout_q <= '0;
    end else if (write_en && sel_init) begin
      if (word == WORD_INIT_LEN) begin
        init_len_q <= wdata[INIT_LEN_W-1:0];
      end else begin
        train_timeout_q <= wdata;
      end
    end
  end

  for (genvar i = 0; i < INIT_DEPTH; i++) begin : g_init_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        init_table_q[i] <= '0;
      end else if (write_en && sel_init_entry && (32'(init_idx) == i)) begin
        init_table_q[i] <= stk_init_entry_t'(wdata);
      end
    end

    assign init_table_o[i] = init_table_q[i];
  end

  assign init_len_o      = init_len_q;
  assign train_timeout_o = train_timeout_q;

  logic [APB_DATA_W-1:0] init_rdata;

  always_comb begin
    if (apb_req_i.paddr[INIT_ENTRY_BIT]) begin
      init_rdata = APB_DATA_W'(init_table_q[init_idx]);
    end else if (word == WORD_INIT_LEN) begin
      init_rdata = APB_DATA_W'(init_len_q);
    end else begin
      init_rdata = train_timeout_q;
    end
  end

  // ---- Map, windows and ports ------------------------------------------------

  logic [APB_DATA_W-1:0] map_rdata;

  stk_regs_map #(
      .CFG(CFG)
  ) u_map (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (write_en && map_reg),
      .addr_i      (offset),
      .wdata_i     (wdata),
      .value_ok_o  (map_value_ok),
      .rdata_o     (map_rdata),
      .map_cfg_o   (map_cfg_o),
      .tenant_cfg_o(tenant_cfg_o),
      .port_cfg_o  (port_cfg_o)
  );

  stk_regs_conflict u_conflict (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .map_write_i (write_en && map_reg),
      .map_cfg_i   (map_cfg_o),
      .tenant_cfg_i(tenant_cfg_o),
      .conflict_o  (map_conflict_o)
  );

  // ---- QoS -------------------------------------------------------------------

  logic [ NUM_TENANTS-1:0][QUANTUM_W-1:0] quantum_shadow_q;
  logic [ NUM_TENANTS-1:0][QUANTUM_W-1:0] quantum_active_q;
  logic [TENANT_IDX_W-1:0]                qos_idx;

  assign qos_idx = apb_req_i.paddr[2+:TENANT_IDX_W];

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_quantum
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        quantum_shadow_q[t] <= QUANTUM_W'(1);
      end else if (write_en && sel_qos && (32'(qos_idx) == t)) begin
        quantum_shadow_q[t] <= wdata[QUANTUM_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quantum_active_q <= {NUM_TENANTS{QUANTUM_W'(1)}};
    end else if (commit_write && wdata[COMMIT_QOS]) begin
      quantum_active_q <= quantum_shadow_q;
    end
  end

  always_comb begin
    qos_cfg_o         = STK_QOS_CFG_RESET;
    qos_cfg_o.quantum = quantum_active_q;
  end

  // ---- ECC -------------------------------------------------------------------

  logic [NUM_CH-1:0]                 erasure_pending;
  logic [NUM_CH-1:0][APB_DATA_W-1:0] mask_rdata;
  logic [NUM_CH-1:0][APB_DATA_W-1:0] count_rdata;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ecc
    stk_regs_ecc u_ecc (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .mask_write_i   (write_en && sel_mask && (32'(ecc_channel) == c)),
        .counter_write_i(write_en && sel_counter && (32'(ecc_channel) == c)),
        .reg_i          (ecc_reg),
        .wdata_i        (wdata),
        .commit_i       (commit_write && wdata[COMMIT_ERASURE+c]),
        .over_limit_o   (erasure_over[c]),
        .mask_rdata_o   (mask_rdata[c]),
        .count_rdata_o  (count_rdata[c]),
        .mask_o         (erasure_mask_o[c]),
        .load_o         (erasure_load_o[c]),
        .busy_i         (erasure_busy_i[c]),
        .pending_o      (erasure_pending[c]),
        .evt_i          (ecc_evt_i[c]),
        .phy_missing_i  (phy_missing_i[c]),
        .phy_spurious_i (phy_spurious_i[c])
    );
  end

  // ---- Interrupts ------------------------------------------------------------

  logic [         IRQ_W-1:0] irq_status_q;
  logic [         IRQ_W-1:0] irq_enable_q;
  logic [         IRQ_W-1:0] irq_event;
  logic                      init_fail_q;
  logic [        NUM_CH-1:0] erasure_full_q;
  logic [2*MAX_CHANNELS-1:0] phy_error_q;
  logic [2*MAX_CHANNELS-1:0] phy_error_event;

  always_comb begin
    irq_event = '0;
    for (int unsigned c = 0; c < NUM_CH; c++) begin
      if (ecc_evt_i[c].valid && !ecc_evt_i[c].missing) begin
        if (ecc_evt_i[c].status.ecc_class == ECC_UNCORRECTABLE) begin
          irq_event[IRQ_UNCORRECTABLE] = 1'b1;
        end
        if (ecc_evt_i[c].status.ecc_class == ECC_POISON) begin
          irq_event[IRQ_POISON] = 1'b1;
        end
      end
    end
    irq_event[IRQ_PHY_ERROR] = (|phy_missing_i) || (|phy_spurious_i);
    irq_event[IRQ_INIT_FAIL] = init_fail_i && !init_fail_q;
    irq_event[IRQ_ERASURE_FULL] = |(erasure_full_i & ~erasure_full_q);
  end

  always_comb begin
    phy_error_event = '0;
    phy_error_event[PHY_ERROR_MISSING+:NUM_CH] = phy_missing_i;
    phy_error_event[PHY_ERROR_SPURIOUS+:NUM_CH] = phy_spurious_i;
  end

  // A clear and an event in the same cycle leave the bit set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q   <= '0;
      irq_enable_q   <= '0;
      init_fail_q    <= 1'b0;
      erasure_full_q <= '0;
      phy_error_q    <= '0;
    end else begin
      irq_status_q <= ((irq_status_q & ~({IRQ_W{irq_status_write}} & wdata[IRQ_W-1:0])) |
                       irq_event) & IRQ_MASK;
      if (irq_enable_write) begin
        irq_enable_q <= wdata[IRQ_W-1:0] & IRQ_MASK;
      end
      init_fail_q <= init_fail_i;
      erasure_full_q <= erasure_full_i;
      phy_error_q    <= (phy_error_q & ~({2 * MAX_CHANNELS{phy_error_write}} &
                                         wdata[2*MAX_CHANNELS-1:0])) | phy_error_event;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // ---- Status ----------------------------------------------------------------

  logic [APB_DATA_W-1:0] status;

  always_comb begin
    status                                 = '0;
    status[STATUS_INIT_DONE]               = init_done_i;
    status[STATUS_INIT_BUSY]               = init_busy_i;
    status[STATUS_INIT_FAIL]               = init_fail_i;
    status[STATUS_TIMING_PENDING]          = timing_commit_q || (|timing_pending_i);
    status[STATUS_ERASURE_PENDING+:NUM_CH] = erasure_pending;
    status[STATUS_ERASURE_FULL+:NUM_CH]    = erasure_full_i;
    status[STATUS_MAP_CONFLICT]            = map_conflict_o;
    status[STATUS_IDLE]                    = idle_i;
  end

  // ---- Read mux --------------------------------------------------------------
  // Decoded by page, then by the word bits inside the page, to keep the
  // zero-wait read path short.

  logic [APB_DATA_W-1:0] global_rdata;
  logic [APB_DATA_W-1:0] ecc_rdata;
  logic [APB_DATA_W-1:0] rdata;

  always_comb begin
    case (word)
      WORD_ID:         global_rdata = ID_VALUE;
      WORD_CONFIG:     global_rdata = CONFIG_VALUE;
      WORD_STATUS:     global_rdata = status;
      WORD_IRQ_STATUS: global_rdata = APB_DATA_W'(irq_status_q);
      WORD_IRQ_ENABLE: global_rdata = APB_DATA_W'(irq_enable_q);
      WORD_PHY_ERROR:  global_rdata = APB_DATA_W'(phy_error_q);
      default:         global_rdata = '0;
    endcase
  end

  assign ecc_rdata = apb_req_i.paddr[ECC_COUNTER_BIT] ? count_rdata[ecc_channel] :
      mask_rdata[ecc_channel];

  always_comb begin
    case (page)
      PAGE_GLOBAL: rdata = global_rdata;
      PAGE_TIMING: rdata = timing_rdata;
      PAGE_INIT:   rdata = init_rdata;
      PAGE_MAP:    rdata = map_rdata;
      PAGE_TENANT: rdata = map_rdata;
      PAGE_PORT:   rdata = map_rdata;
      PAGE_QOS:    rdata = APB_DATA_W'(quantum_shadow_q[qos_idx]);
      PAGE_ECC:    rdata = ecc_rdata;
      default:     rdata = '0;
    endcase
  end

  // Transfers stall while the block is held in reset
  assign apb_rsp_o.pready  = rst_ni;
  assign apb_rsp_o.prdata  = mapped ? rdata : '0;
  assign apb_rsp_o.pslverr = access && (!mapped || (apb_req_i.pwrite && write_error));

  // PSTRB is ignored, because every write covers the whole register
  logic unused_apb;
  assign unused_apb = ^apb_req_i.pstrb;

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  initial assert (NUM_CH <= MAX_CHANNELS && INIT_DEPTH <= MAX_INIT_ENTRIES);

  a_pready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pready);
  a_pslverr_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !access |-> !apb_rsp_o.pslverr);
  a_setup_before_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (apb_req_i.psel && !apb_req_i.penable) |=> apb_req_i.psel && apb_req_i.penable);
  a_unmapped_reads_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mapped |-> apb_rsp_o.prdata == '0);
  a_commit_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timing_commit_o |=> !timing_commit_o);
  a_init_start_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_start_o |=> !init_start_o);
  a_refused_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (write_access && sel_global && word == WORD_COMMIT && write_error) |=>
                   !timing_commit_o && $stable(
      quantum_active_q
  ));
  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   irq_o == ((irq_status_q & irq_enable_q) != '0));
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_quantum_check
    a_quantum_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     quantum_active_q[t] != '0 && quantum_shadow_q[t] != '0);
  end
  a_map_write_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (write_en && map_reg) |-> idle_i);
  a_static_write_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (write_en && static_reg) |-> !init_busy_i && !init_done_i);
`endif

endmodule
