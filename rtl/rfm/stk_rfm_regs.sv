// ============================================================================
// stk_rfm_regs.sv
// Refresh-management APB registers, status and interrupt
// ============================================================================

module stk_rfm_regs #(
    parameter  stk_pkg::stk_cfg_t CFG         = stk_pkg::STK_CFG_AXI,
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
    output stk_rfm_pkg::stk_rfm_regs_t regs_o,
    output logic [stk_rfm_pkg::RADIUS_W-1:0] radius_o,
    output logic [stk_rfm_pkg::WINDOW_LOG2_W-1:0] window_log2_o,
    input logic [NUM_BANKS-1:0][stk_rfm_pkg::RAA_W-1:0] raa_i[NUM_CH],
    input logic [NUM_CH-1:0][NUM_BANKS-1:0] hold_i,
    input logic [NUM_CH-1:0] raa_sat_i,
    input logic [NUM_CH-1:0] est_sat_i,
    output logic snapshot_o,
    output logic clear_o,
    output logic [stk_rfm_pkg::TENANT_COUNT_W-1:0] drfm_limit_o[NUM_TENANTS],
    input logic [NUM_TENANTS-1:0] tenant_limit_i,
    output logic [stk_pkg::TENANT_W-1:0] count_tenant_o,
    output logic [1:0] count_kind_o,
    input logic [stk_rfm_pkg::TENANT_COUNT_W-1:0] count_rdata_i
);

  import stk_pkg::*;
  import stk_rfm_pkg::*;

  // ---- Register words --------------------------------------------------------
  // A register is named by PADDR[11:2]. The tenant, count and bank indices of
  // the arrays sit in the low bits of the word.

  localparam int unsigned REG_WORD_W = 10;

  typedef logic [REG_WORD_W-1:0] word_t;

  localparam word_t WORD_ID = word_t'(RFM_ID >> 2);
  localparam word_t WORD_CONFIG = word_t'(RFM_CONFIG >> 2);
  localparam word_t WORD_CTRL = word_t'(RFM_CTRL >> 2);
  localparam word_t WORD_STATUS = word_t'(RFM_STATUS >> 2);
  localparam word_t WORD_IRQ_STATUS = word_t'(RFM_IRQ_STATUS >> 2);
  localparam word_t WORD_IRQ_ENABLE = word_t'(RFM_IRQ_ENABLE >> 2);
  localparam word_t WORD_SAT_STATUS = word_t'(RFM_SAT_STATUS >> 2);
  localparam word_t WORD_TENANT_STATUS = word_t'(RFM_TENANT_STATUS >> 2);
  localparam word_t WORD_RAA_IMT = word_t'(RFM_RAA_IMT >> 2);
  localparam word_t WORD_RAA_MMT = word_t'(RFM_RAA_MMT >> 2);
  localparam word_t WORD_RAA_REF_DEC = word_t'(RFM_RAA_REF_DEC >> 2);
  localparam word_t WORD_RAA_RFM_DEC = word_t'(RFM_RAA_RFM_DEC >> 2);
  localparam word_t WORD_TRACK_THRESHOLD = word_t'(RFM_TRACK_THRESHOLD >> 2);
  localparam word_t WORD_TRACK_SLACK = word_t'(RFM_TRACK_SLACK >> 2);
  localparam word_t WORD_TRACK_WINDOW = word_t'(RFM_TRACK_WINDOW >> 2);
  localparam word_t WORD_BLAST_RADIUS = word_t'(RFM_BLAST_RADIUS >> 2);
  localparam word_t WORD_CNT_CTRL = word_t'(RFM_CNT_CTRL >> 2);

  // Array blocks: DRFM_LIMIT words 0x20 + i, tenant counts 0x40 + 4i + kind,
  // RAA_COUNT 0x80 + 16c + b, HOLD 0xC0 + c
  localparam logic [4:0] BLOCK_LIMIT = RFM_DRFM_LIMIT[11:7];
  localparam logic [3:0] PAGE_COUNTS = RFM_TENANT_COUNTS[11:8];
  localparam logic [3:0] PAGE_RAA = RFM_RAA_COUNT[11:8];
  localparam logic [3:0] PAGE_HOLD = RFM_HOLD[11:8];

  localparam int unsigned KIND_DRFMS = 2;

  localparam int unsigned CNT_CTRL_SNAPSHOT = 0;
  localparam int unsigned CNT_CTRL_CLEAR = 1;

  localparam int unsigned SAT_TRACK = 4;

  localparam logic [APB_DATA_W-1:0] CONFIG_VALUE = {
    16'd0, 4'(CFG.num_tenants - 1), 8'(CFG.rfm_track_entries), 4'(CFG.num_channels)
  };

  localparam logic [RADIUS_W-1:0] RADIUS_MIN = 2'd1;
  localparam logic [RADIUS_W-1:0] RADIUS_MAX = 2'd2;

  // ---- APB phases ------------------------------------------------------------

  logic                   ready_q;
  logic                   setup;
  logic                   access;
  logic                   write_access;
  logic                   aligned;
  word_t                  word;
  logic  [APB_DATA_W-1:0] wdata;

  assign setup        = apb_req_i.psel && !apb_req_i.penable;
  assign access       = apb_req_i.psel && apb_req_i.penable;
  assign write_access = access && apb_req_i.pwrite && ready_q;
  assign aligned      = apb_req_i.paddr[1:0] == '0;
  assign word         = apb_req_i.paddr[11:2];
  assign wdata        = apb_req_i.pwdata;

  // PREADY rises one cycle after reset is released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // ---- Register decode -------------------------------------------------------

  logic                 sel_fixed;
  logic                 sel_limit;
  logic                 sel_count;
  logic                 sel_raa;
  logic                 sel_hold;
  logic                 mapped;
  logic                 read_only;
  logic [ TENANT_W-1:0] limit_index;
  logic [ TENANT_W-1:0] count_tenant;
  logic [          1:0] count_kind;
  logic [     CH_W-1:0] raa_channel;
  logic [BANK_ID_W-1:0] raa_bank;
  logic [     CH_W-1:0] hold_channel;

  assign limit_index  = word[TENANT_W-1:0];
  assign count_tenant = word[2+:TENANT_W];
  assign count_kind   = word[1:0];
  assign raa_channel  = word[4+:CH_W];
  assign raa_bank     = word[BANK_ID_W-1:0];
  assign hold_channel = word[CH_W-1:0];

  always_comb begin
    sel_fixed = word <= WORD_CNT_CTRL;
    sel_limit = (word[REG_WORD_W-1:5] == BLOCK_LIMIT) && (word[4:TENANT_W] == '0) &&
        (32'(limit_index) < NUM_TENANTS);
    sel_count = (word[REG_WORD_W-1:6] == PAGE_COUNTS) && (word[5:2+TENANT_W] == '0) &&
        (32'(count_tenant) < NUM_TENANTS) && (32'(count_kind) <= KIND_DRFMS);
    sel_raa = (word[REG_WORD_W-1:6] == PAGE_RAA) && (32'(raa_channel) < NUM_CH);
    sel_hold = (word[REG_WORD_W-1:6] == PAGE_HOLD) && (word[5:CH_W] == '0) &&
        (32'(hold_channel) < NUM_CH);
    mapped = aligned && (sel_fixed || sel_limit || sel_count || sel_raa || sel_hold);
    read_only = (sel_fixed && ((word == WORD_ID) || (word == WORD_CONFIG) ||
                               (word == WORD_STATUS))) || sel_count || sel_raa || sel_hold;
  end

  // ---- Register state --------------------------------------------------------

  stk_rfm_regs_t                                       regs_q;
  logic          [   RADIUS_W-1:0]                     radius_q;
  logic          [   IRQ_BITS-1:0]                     irq_status_q;
  logic          [   IRQ_BITS-1:0]                     irq_enable_q;
  logic          [     NUM_CH-1:0]                     raa_sat_q;
  logic          [     NUM_CH-1:0]                     est_sat_q;
  logic          [NUM_TENANTS-1:0]                     tenant_status_q;
  logic          [NUM_TENANTS-1:0][TENANT_COUNT_W-1:0] drfm_limit_q;

  // ---- Write checks ----------------------------------------------------------
  // Judged on the written value and the registers. Registers change only by
  // writes, which land at the end of an access phase, so they stand in the
  // setup phase as they will in the access phase.

  logic          [      RAA_W-1:0]                     field_value;
  logic                                                value_ok;

  assign field_value = wdata[RAA_W-1:0];

  always_comb begin
    value_ok = 1'b1;
    if (sel_fixed) begin
      case (word)
        WORD_RAA_IMT: value_ok = (field_value != '0) && (field_value <= regs_q.raa_mmt);
        WORD_RAA_MMT: value_ok = (field_value != '0) && (field_value >= regs_q.raa_imt);
        WORD_RAA_RFM_DEC: value_ok = field_value != '0;
        WORD_TRACK_THRESHOLD: value_ok = field_value != '0;
        WORD_TRACK_WINDOW: value_ok = !regs_q.enable;
        WORD_BLAST_RADIUS:
        value_ok = (wdata[RADIUS_W-1:0] >= RADIUS_MIN) && (wdata[RADIUS_W-1:0] <= RADIUS_MAX);
        default: value_ok = 1'b1;
      endcase
    end
  end

  // ---- Setup-phase judgment --------------------------------------------------
  // Loaded in every cycle without reset. PADDR, PWRITE and PWDATA hold from
  // the setup phase on, so the flops carry the judgment into the access phase.

  logic unmapped_q;
  logic write_error_q;

  always_ff @(posedge clk_i) begin
    unmapped_q    <= !mapped;
    write_error_q <= !mapped || read_only || !value_ok;
  end

  logic refused;
  logic write_en;

  assign refused  = write_access && write_error_q;
  assign write_en = write_access && !write_error_q;

  // ---- Writes ----------------------------------------------------------------

  logic irq_status_write;
  logic irq_enable_write;
  logic sat_status_write;
  logic tenant_status_write;

  assign irq_status_write    = write_en && sel_fixed && (word == WORD_IRQ_STATUS);
  assign irq_enable_write    = write_en && sel_fixed && (word == WORD_IRQ_ENABLE);
  assign sat_status_write    = write_en && sel_fixed && (word == WORD_SAT_STATUS);
  assign tenant_status_write = write_en && sel_fixed && (word == WORD_TENANT_STATUS);

  // threshold_slack follows either write in the same edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q   <= RFM_REGS_RESET;
      radius_q <= RADIUS_RESET;
    end else if (write_en && sel_fixed) begin
      case (word)
        WORD_CTRL:         regs_q.enable <= wdata[0];
        WORD_RAA_IMT:      regs_q.raa_imt <= field_value;
        WORD_RAA_MMT:      regs_q.raa_mmt <= field_value;
        WORD_RAA_REF_DEC:  regs_q.raa_ref_dec <= field_value;
        WORD_RAA_RFM_DEC:  regs_q.raa_rfm_dec <= field_value;
        WORD_TRACK_THRESHOLD: begin
          regs_q.threshold       <= wdata[THRESHOLD_W-1:0];
          regs_q.threshold_slack <= PROG_W'(wdata[THRESHOLD_W-1:0]) + PROG_W'(regs_q.slack);
        end
        WORD_TRACK_SLACK: begin
          regs_q.slack           <= wdata[SLACK_W-1:0];
          regs_q.threshold_slack <= PROG_W'(regs_q.threshold) + PROG_W'(wdata[SLACK_W-1:0]);
        end
        WORD_TRACK_WINDOW: regs_q.window_log2 <= wdata[WINDOW_LOG2_W-1:0];
        WORD_BLAST_RADIUS: radius_q <= wdata[RADIUS_W-1:0];
        default:           ;
      endcase
    end
  end

  for (genvar i = 0; i < NUM_TENANTS; i++) begin : g_limit
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drfm_limit_q[i] <= '1;
      end else if (write_en && sel_limit && (32'(limit_index) == i)) begin
        drfm_limit_q[i] <= wdata;
      end
    end

    assign drfm_limit_o[i] = drfm_limit_q[i];
  end

  assign regs_o = regs_q;
  assign radius_o = radius_q;
  assign window_log2_o = regs_q.window_log2;

  // ---- Tenant count commands -------------------------------------------------

  assign snapshot_o = write_en && sel_fixed && (word == WORD_CNT_CTRL) && wdata[CNT_CTRL_SNAPSHOT];
  assign clear_o = snapshot_o && wdata[CNT_CTRL_CLEAR];

  // ---- Status and interrupts -------------------------------------------------
  // A W1C clear and an event in the same cycle leave the bit set

  logic [IRQ_BITS-1:0] irq_event;

  always_comb begin
    irq_event                      = '0;
    irq_event[IRQ_TENANT_LIMIT]    = |tenant_limit_i;
    irq_event[IRQ_RAA_SATURATED]   = |raa_sat_i;
    irq_event[IRQ_TRACK_SATURATED] = |est_sat_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q    <= '0;
      irq_enable_q    <= '0;
      raa_sat_q       <= '0;
      est_sat_q       <= '0;
      tenant_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~({IRQ_BITS{irq_status_write}} & wdata[IRQ_BITS-1:0])) |
          irq_event;
      if (irq_enable_write) begin
        irq_enable_q <= wdata[IRQ_BITS-1:0];
      end
      raa_sat_q <= (raa_sat_q & ~({NUM_CH{sat_status_write}} & wdata[NUM_CH-1:0])) | raa_sat_i;
      est_sat_q <= (est_sat_q & ~({NUM_CH{sat_status_write}} & wdata[SAT_TRACK+:NUM_CH])) |
          est_sat_i;
      tenant_status_q <= (tenant_status_q &
                          ~({NUM_TENANTS{tenant_status_write}} & wdata[NUM_TENANTS-1:0])) |
          tenant_limit_i;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  logic [NUM_CH-1:0] held;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_held
    assign held[c] = |hold_i[c];
  end

  // ---- Read mux --------------------------------------------------------------

  logic [APB_DATA_W-1:0] fixed_rdata;
  logic [APB_DATA_W-1:0] rdata;

  assign count_tenant_o = count_tenant;
  assign count_kind_o   = count_kind;

  always_comb begin
    fixed_rdata = '0;
    case (word)
      WORD_ID:              fixed_rdata = RFM_ID_VALUE;
      WORD_CONFIG:          fixed_rdata = CONFIG_VALUE;
      WORD_CTRL:            fixed_rdata[0] = regs_q.enable;
      WORD_STATUS:          fixed_rdata[NUM_CH-1:0] = held;
      WORD_IRQ_STATUS:      fixed_rdata[IRQ_BITS-1:0] = irq_status_q;
      WORD_IRQ_ENABLE:      fixed_rdata[IRQ_BITS-1:0] = irq_enable_q;
      WORD_SAT_STATUS: begin
        fixed_rdata[NUM_CH-1:0]        = raa_sat_q;
        fixed_rdata[SAT_TRACK+:NUM_CH] = est_sat_q;
      end
      WORD_TENANT_STATUS:   fixed_rdata[NUM_TENANTS-1:0] = tenant_status_q;
      WORD_RAA_IMT:         fixed_rdata[RAA_W-1:0] = regs_q.raa_imt;
      WORD_RAA_MMT:         fixed_rdata[RAA_W-1:0] = regs_q.raa_mmt;
      WORD_RAA_REF_DEC:     fixed_rdata[RAA_W-1:0] = regs_q.raa_ref_dec;
      WORD_RAA_RFM_DEC:     fixed_rdata[RAA_W-1:0] = regs_q.raa_rfm_dec;
      WORD_TRACK_THRESHOLD: fixed_rdata[THRESHOLD_W-1:0] = regs_q.threshold;
      WORD_TRACK_SLACK:     fixed_rdata[SLACK_W-1:0] = regs_q.slack;
      WORD_TRACK_WINDOW:    fixed_rdata[WINDOW_LOG2_W-1:0] = regs_q.window_log2;
      WORD_BLAST_RADIUS:    fixed_rdata[RADIUS_W-1:0] = radius_q;
      default:              fixed_rdata = '0;
    endcase
  end

  always_comb begin
    rdata = '0;
    if (sel_fixed) begin
      rdata = fixed_rdata;
    end else if (sel_limit) begin
      rdata = drfm_limit_q[limit_index];
    end else if (sel_count) begin
      rdata = count_rdata_i;
    end else if (sel_raa) begin
      rdata[RAA_W-1:0] = raa_i[raa_channel][raa_bank];
    end else if (sel_hold) begin
      rdata[NUM_BANKS-1:0] = hold_i[hold_channel];
    end
  end

  // ---- Read data register ----------------------------------------------------
  // Loaded in every cycle without reset, so PRDATA in the access phase holds
  // the value read in the setup phase.

  logic [APB_DATA_W-1:0] read_data;
  logic [APB_DATA_W-1:0] prdata_q;

  assign read_data = mapped ? rdata : '0;

  always_ff @(posedge clk_i) begin
    prdata_q <= read_data;
  end

  // ---- APB response ----------------------------------------------------------

  assign apb_rsp_o.pready = ready_q;
  assign apb_rsp_o.prdata = prdata_q;
  assign apb_rsp_o.pslverr = access && ready_q && (unmapped_q || (apb_req_i.pwrite && write_error_q));

  // PSTRB is ignored, and PADDR[15:12] selects the page in the parent
  logic unused_apb;
  assign unused_apb = ^{apb_req_i.pstrb, apb_req_i.paddr[APB_ADDR_W-1:12]};

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  initial
    assert (NUM_CH <= 4 && NUM_TENANTS <= stk_pkg::NUM_TENANTS && NUM_BANKS == stk_pkg::NUM_BANKS);

  a_pready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !apb_rsp_o.pready);
  a_pready_low_after_reset :
  assert property (@(posedge clk_i) $rose(rst_ni) |-> !apb_rsp_o.pready);
  a_pready_high :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> apb_rsp_o.pready);
  a_setup_before_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   setup |=> apb_req_i.psel && apb_req_i.penable);
  a_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ));
  a_pslverr_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(access && apb_rsp_o.pready) |-> !apb_rsp_o.pslverr);
  a_prdata_from_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   setup ##1 access |-> apb_rsp_o.prdata == $past(
      read_data
  ));
  a_unmapped_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (setup && !mapped) ##1 (access && ready_q) |-> apb_rsp_o.pslverr);
  a_write_matches_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_access |-> (write_en == !apb_rsp_o.pslverr));
  a_refused_write_no_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refused |=> $stable(
      regs_q
  ) && $stable(
      radius_q
  ) && $stable(
      irq_enable_q
  ) && $stable(
      drfm_limit_q
  ));
  a_refused_write_no_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refused |-> !snapshot_o);
  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   irq_o == ((irq_status_q & irq_enable_q) != '0));
  a_threshold_slack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   regs_o.threshold_slack == PROG_W'(regs_o.threshold) + PROG_W'(regs_o.slack));
  a_levels_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   regs_o.raa_imt != '0 && regs_o.raa_imt <= regs_o.raa_mmt &&
                   regs_o.threshold != '0 && regs_o.raa_rfm_dec != '0 &&
                   radius_o >= RADIUS_MIN && radius_o <= RADIUS_MAX);
  a_window_while_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      window_log2_o
  ) |-> !$past(
      regs_o.enable
  ));
  a_clear_with_snapshot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_o |-> snapshot_o);
`endif

endmodule
