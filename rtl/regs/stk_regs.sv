// ============================================================================
// stk_regs.sv
// APB register file, shadows, status and interrupts
// ============================================================================

module stk_regs #(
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

  import stk_pkg::*;
  import stk_regs_pkg::*;

  localparam int unsigned NUM_CH = CFG.num_channels;
  localparam int unsigned NUM_PORTS = CFG.num_ports;
  localparam int unsigned INIT_DEPTH = CFG.init_table_depth;
  localparam int unsigned INIT_IDX_W = stk_clog2(INIT_DEPTH);
  localparam int unsigned CH_IDX_W = stk_clog2(NUM_CH);

  localparam logic [APB_DATA_W-1:0] CONFIG_VALUE = {
    20'd0, 4'(CFG.num_tenants), 4'(CFG.num_channels), 4'(CFG.num_ports)
  };

  // ---- APB access ------------------------------------------------------------

  logic                    setup;
  logic                    access;
  logic                    write_access;
  logic                    in_range;
  logic [  REG_PAGE_W-1:0] page;
  logic [  REG_WORD_W-1:0] word;
  logic [  APB_DATA_W-1:0] wdata;
  logic [REG_OFFSET_W-1:2] offset;
  logic [    CH_IDX_W-1:0] ecc_channel;
  logic [   ECC_REG_W-1:0] ecc_reg;

  assign setup = apb_req_i.psel && !apb_req_i.penable;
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
  logic sel_power;
  logic sel_count;
  logic qos_hit;
  logic power_hit;
  logic power_read_only;
  logic count_hit;
  logic count_read_only;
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
    sel_qos = (page == PAGE_QOS) && qos_hit;
    sel_mask = (page == PAGE_ECC) && !apb_req_i.paddr[ECC_COUNTER_BIT] &&
        (32'(apb_req_i.paddr[ECC_COUNTER_BIT-1:4]) < NUM_CH) &&
        (32'(ecc_reg) < NUM_MASK_WORDS);
    sel_counter = (page == PAGE_ECC) && apb_req_i.paddr[ECC_COUNTER_BIT] &&
        (32'(apb_req_i.paddr[ECC_COUNTER_BIT-1:4]) < NUM_CH);
    sel_power = (page == PAGE_POWER) && power_hit;
    sel_count = count_hit;
    mapped = in_range && (sel_global || sel_timing || sel_chan_ctrl || sel_init ||
                          sel_init_entry || sel_map || sel_tenant || sel_port || sel_qos ||
                          sel_mask || sel_counter || sel_power || sel_count);
  end

  // ---- Access rules ----------------------------------------------------------

  logic              read_only;
  logic              static_reg;
  logic              map_reg;
  logic              commit_reg;
  logic              refresh_reg;
  logic              value_ok;
  logic              timing_value_ok;
  logic              timing_commit_ok;
  logic              timing_refresh_ok;
  logic              map_value_ok;
  logic              qos_value_ok;
  logic              qos_commit_ok;
  logic              power_value_ok;
  logic [NUM_CH-1:0] erasure_over;
  logic [NUM_CH-1:0] erasure_eight;
  logic [NUM_CH-1:0] erasure_refused;
  logic [NUM_CH-1:0] record_complete;

  assign read_only = (sel_global &&
                      ((word == WORD_ID) || (word == WORD_CONFIG) || (word == WORD_STATUS))) ||
      (sel_power && power_read_only) || (sel_count && count_read_only);
  assign static_reg = (sel_chan_ctrl && (word != WORD_IDLE_CLOSE)) || sel_init || sel_init_entry;
  assign map_reg = sel_map || sel_tenant || sel_port;
  assign commit_reg = sel_global && (word == WORD_COMMIT);
  assign refresh_reg = sel_chan_ctrl && (word == WORD_REFRESH);

  // Field checks on the written value and on registers that change only by
  // APB writes
  always_comb begin
    value_ok = 1'b1;
    if (sel_timing || sel_chan_ctrl) begin
      value_ok = timing_value_ok;
    end
    if (sel_init && (word == WORD_INIT_LEN)) begin
      value_ok = 32'(wdata[INIT_LEN_W-1:0]) <= INIT_DEPTH;
    end
    if (sel_tenant) begin
      value_ok = map_value_ok;
    end
    if (sel_qos) begin
      value_ok = qos_value_ok;
    end
    if (sel_power) begin
      value_ok = power_value_ok;
    end
  end

  // ---- Setup-phase decode ----------------------------------------------------
  // PADDR, PWRITE and PWDATA are stable from the setup phase on, so the decode
  // and field checks are registered there and the access phase sees flops and
  // live state only. The flops have no reset and load in every cycle, so an
  // access whose setup phase falls in reset is judged on the reset state.

  logic                       unmapped_q;
  logic                       field_error_q;
  logic                       static_reg_q;
  logic                       map_reg_q;
  logic                       commit_reg_q;
  logic                       refresh_reg_q;
  logic          [NUM_CH-1:0] commit_erasure_q;
  logic                       commit_timing_q;
  logic                       commit_qos_q;
  stk_ref_mode_e              refresh_mode_q;

  always_ff @(posedge clk_i) begin
    unmapped_q       <= !mapped;
    field_error_q    <= !mapped || read_only || !value_ok;
    static_reg_q     <= static_reg;
    map_reg_q        <= map_reg;
    commit_reg_q     <= commit_reg;
    refresh_reg_q    <= refresh_reg;
    commit_erasure_q <= wdata[COMMIT_ERASURE+:NUM_CH];
    commit_timing_q  <= wdata[COMMIT_TIMING];
    commit_qos_q     <= wdata[COMMIT_QOS];
    refresh_mode_q   <= stk_ref_mode_e'(wdata[0]);
  end

  // ---- Access-phase judgment -------------------------------------------------
  // Inputs and lagging rule flags can change between the two phases, so the
  // rules on them are judged in the access phase.

  logic commit_refused;
  logic write_error;
  logic write_en;

  // An 8-lane mask leaves no redundancy to recognize poison, so it is refused
  // while the channel's poison record is not known to hold every such line.
  assign erasure_refused = erasure_over | (erasure_eight & ~record_complete);

  // A timing commit during init is refused, because the drain cannot hold
  // the mode-register sequence.
  assign commit_refused = ((commit_erasure_q & erasure_refused) != '0) ||
      (commit_timing_q && (init_busy_i || !timing_commit_ok)) ||
      (commit_qos_q && !qos_commit_ok);

  assign write_error = field_error_q || (static_reg_q && (init_busy_i || init_done_i)) ||
      (map_reg_q && !idle_i) || (commit_reg_q && commit_refused) ||
      (refresh_reg_q && !timing_refresh_ok);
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

  // ---- Timing and channel control -------------------------------------------

  logic [APB_DATA_W-1:0] timing_rdata;

  stk_regs_timing u_timing (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .timing_write_i(write_en && sel_timing),
      .ctrl_write_i  (write_en && sel_chan_ctrl),
      .word_i        (word),
      .wdata_i       (wdata),
      .commit_i      (commit_write && wdata[COMMIT_TIMING]),
      .refresh_mode_i(refresh_mode_q),
      .value_ok_o    (timing_value_ok),
      .commit_ok_o   (timing_commit_ok),
      .refresh_ok_o  (timing_refresh_ok),
      .rdata_o       (timing_rdata),
      .timing_o      (timing_shadow_o),
      .chan_ctrl_o   (chan_ctrl_o)
  );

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

  logic [APB_DATA_W-1:0] qos_rdata;

  stk_regs_qos u_qos (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_en && sel_qos),
      .word_i     (word),
      .wdata_i    (wdata),
      .commit_i   (commit_write && wdata[COMMIT_QOS]),
      .hit_o      (qos_hit),
      .value_ok_o (qos_value_ok),
      .commit_ok_o(qos_commit_ok),
      .rdata_o    (qos_rdata),
      .qos_cfg_o  (qos_cfg_o)
  );

  // ---- Power, scrub, error log and poison record --------------------------------

  logic [APB_DATA_W-1:0] power_rdata;

  stk_regs_err #(
      .NUM_CH(NUM_CH)
  ) u_err (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .write_i           (write_en && sel_power),
      .setup_write_i     (setup && apb_req_i.pwrite && in_range && sel_power),
      .word_i            (word),
      .wdata_i           (wdata),
      .hit_o             (power_hit),
      .read_only_o       (power_read_only),
      .value_ok_o        (power_value_ok),
      .rdata_o           (power_rdata),
      .power_cfg_o       (power_cfg_o),
      .power_state_i     (power_state_i),
      .scrub_cfg_o       (scrub_cfg_o),
      .scrub_pass_i      (scrub_pass_i),
      .elog_head_i       (elog_head_i),
      .elog_count_i      (elog_count_i),
      .elog_drops_i      (elog_drops_i),
      .elog_pop_o        (elog_pop_o),
      .elog_drops_clear_o(elog_drops_clear_o),
      .record_complete_i (record_complete_i),
      .record_overflow_i (record_overflow_i),
      .record_complete_o (record_complete)
  );

  // ---- Tenant counters and histograms -----------------------------------------

  logic [APB_DATA_W-1:0] tenant_count_rdata;

  stk_regs_cnt #(
      .NUM_CH   (NUM_CH),
      .NUM_PORTS(NUM_PORTS)
  ) u_cnt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .addr_i      (offset),
      .write_i     (write_en && sel_count),
      .wdata_i     (wdata),
      .hit_o       (count_hit),
      .read_only_o (count_read_only),
      .rdata_o     (tenant_count_rdata),
      .bw_evt_i    (bw_evt_i),
      .lat_sample_i(lat_sample_i)
  );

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
        .eight_lanes_o  (erasure_eight[c]),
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
  logic [        NUM_CH-1:0] record_overflow_q;
  logic [        NUM_CH-1:0] ref_overrun_q;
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
    irq_event[IRQ_LOG_OVERFLOW] = elog_overflow_i;
    irq_event[IRQ_RECORD_OVERFLOW] = |(record_overflow_i & ~record_overflow_q);
    irq_event[IRQ_PHY_ERROR] = (|phy_missing_i) || (|phy_spurious_i);
    irq_event[IRQ_INIT_FAIL] = init_fail_i && !init_fail_q;
    irq_event[IRQ_ERASURE_FULL] = |(erasure_full_i & ~erasure_full_q);
    irq_event[IRQ_REFRESH_OVERRUN] = |(ref_overrun_i & ~ref_overrun_q);
    irq_event[IRQ_SCRUB_PASS] = |scrub_pass_i;
  end

  always_comb begin
    phy_error_event = '0;
    phy_error_event[PHY_ERROR_MISSING+:NUM_CH] = phy_missing_i;
    phy_error_event[PHY_ERROR_SPURIOUS+:NUM_CH] = phy_spurious_i;
  end

  // A clear and an event in the same cycle leave the bit set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q      <= '0;
      irq_enable_q      <= '0;
      init_fail_q       <= 1'b0;
      erasure_full_q    <= '0;
      record_overflow_q <= '0;
      ref_overrun_q     <= '0;
      phy_error_q       <= '0;
    end else begin
      irq_status_q <= ((irq_status_q & ~({IRQ_W{irq_status_write}} & wdata[IRQ_W-1:0])) |
                       irq_event) & IRQ_MASK;
      if (irq_enable_write) begin
        irq_enable_q <= wdata[IRQ_W-1:0] & IRQ_MASK;
      end
      init_fail_q <= init_fail_i;
      erasure_full_q <= erasure_full_i;
      record_overflow_q <= record_overflow_i;
      ref_overrun_q <= ref_overrun_i;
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
    status[STATUS_INIT_BUSY]               = init_busy_i || init_start_q;
    status[STATUS_INIT_FAIL]               = init_fail_i;
    status[STATUS_TIMING_PENDING]          = timing_commit_q || (|timing_pending_i);
    status[STATUS_ERASURE_PENDING+:NUM_CH] = erasure_pending;
    status[STATUS_ERASURE_FULL+:NUM_CH]    = erasure_full_i;
    status[STATUS_MAP_CONFLICT]            = map_conflict_o;
    status[STATUS_IDLE]                    = idle_i;
  end

  // ---- Read mux --------------------------------------------------------------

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
      PAGE_QOS:    rdata = qos_rdata;
      PAGE_ECC:    rdata = ecc_rdata;
      PAGE_POWER:  rdata = power_rdata;
      PAGE_COUNT:  rdata = tenant_count_rdata;
      PAGE_HIST0:  rdata = tenant_count_rdata;
      PAGE_HIST1:  rdata = tenant_count_rdata;
      default:     rdata = '0;
    endcase
  end

  // ---- Read data register ----------------------------------------------------
  // Loaded in every cycle, so PRDATA in the access phase holds the value read
  // in the setup phase. It has no reset, so that a read whose setup phase falls
  // in reset returns the reset value.

  logic [APB_DATA_W-1:0] read_data;
  logic [APB_DATA_W-1:0] prdata_q;

  assign read_data = mapped ? rdata : '0;

  always_ff @(posedge clk_i) begin
    prdata_q <= read_data;
  end

  // ---- APB response ----------------------------------------------------------

  // Transfers stall while the block is held in reset
  assign apb_rsp_o.pready  = rst_ni;
  assign apb_rsp_o.prdata  = prdata_q;
  assign apb_rsp_o.pslverr = access && (unmapped_q || (apb_req_i.pwrite && write_error));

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
                   setup |=> apb_req_i.psel && apb_req_i.penable);
  a_unmapped_reads_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (setup && !mapped) |=> apb_rsp_o.prdata == '0);
  a_commit_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timing_commit_o |=> !timing_commit_o);
  a_init_start_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_start_o |=> !init_start_o);
  a_refused_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (write_access && sel_global && word == WORD_COMMIT && write_error) |=>
                   !timing_commit_o && $stable(
      qos_cfg_o
  ));
  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   irq_o == ((irq_status_q & irq_enable_q) != '0));
  a_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ));
  for (genvar c = 0; c < NUM_CH; c++) begin : g_erasure_check
    a_eight_lanes_need_record :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (commit_write && wdata[COMMIT_ERASURE+c]) |->
                     !erasure_over[c] && (!erasure_eight[c] || record_complete[c]));
  end
  // Not disabled in reset, so that a setup phase in reset is covered
  a_prdata_from_setup :
  assert property (@(posedge clk_i) setup ##1 (access && rst_ni) |-> apb_rsp_o.prdata == $past(
      read_data
  ));
  a_pready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !apb_rsp_o.pready);
  a_unmapped_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (setup && !mapped) |=> apb_rsp_o.pslverr);
  a_write_matches_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_access |-> (write_en == !apb_rsp_o.pslverr));
  a_log_pulse_in_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (elog_pop_o || elog_drops_clear_o) |-> write_en && sel_power);
  a_map_write_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (write_en && map_reg) |-> idle_i);
  a_static_write_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (write_en && static_reg) |-> !init_busy_i && !init_done_i);
`endif

endmodule
