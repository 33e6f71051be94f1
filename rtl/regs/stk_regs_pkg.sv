// ============================================================================
// stk_regs_pkg.sv
// Register offsets, fields, limits and reset values
// ============================================================================

package stk_regs_pkg;

  import stk_pkg::*;

  // Some constants serve only the header cross-check and later counters.
  /* verilator lint_off UNUSEDPARAM */

  // ---- Address decode --------------------------------------------------------
  // A register is named by its page (address bits 11:8) and its word within
  // the page (address bits 7:2).

  localparam int unsigned REG_OFFSET_W = 12;
  localparam int unsigned REG_PAGE_W = 4;
  localparam int unsigned REG_WORD_W = 6;

  typedef enum logic [REG_PAGE_W-1:0] {
    PAGE_GLOBAL = 4'h0,
    PAGE_TIMING = 4'h1,
    PAGE_INIT   = 4'h2,
    PAGE_MAP    = 4'h3,
    PAGE_TENANT = 4'h4,
    PAGE_PORT   = 4'h6,
    PAGE_QOS    = 4'h7,
    PAGE_ECC    = 4'h8,
    PAGE_POWER  = 4'h9,
    PAGE_COUNT  = 4'hA,
    PAGE_HIST0  = 4'hB,
    PAGE_HIST1  = 4'hC
  } stk_reg_page_e;

  // ---- Global page -----------------------------------------------------------

  typedef enum logic [REG_WORD_W-1:0] {
    WORD_ID         = 6'd0,
    WORD_CONFIG     = 6'd1,
    WORD_CTRL       = 6'd2,
    WORD_COMMIT     = 6'd3,
    WORD_STATUS     = 6'd4,
    WORD_IRQ_STATUS = 6'd5,
    WORD_IRQ_ENABLE = 6'd6,
    WORD_PHY_ERROR  = 6'd7
  } stk_global_word_e;

  localparam logic [31:0] ID_VALUE = 32'h53544B01;

  localparam int unsigned CTRL_INIT_START = 0;

  localparam int unsigned COMMIT_TIMING = 0;
  localparam int unsigned COMMIT_QOS = 1;
  localparam int unsigned COMMIT_ERASURE = 4;

  localparam int unsigned STATUS_INIT_DONE = 0;
  localparam int unsigned STATUS_INIT_BUSY = 1;
  localparam int unsigned STATUS_INIT_FAIL = 2;
  localparam int unsigned STATUS_TIMING_PENDING = 3;
  localparam int unsigned STATUS_ERASURE_PENDING = 4;
  localparam int unsigned STATUS_ERASURE_FULL = 8;
  localparam int unsigned STATUS_MAP_CONFLICT = 12;
  localparam int unsigned STATUS_IDLE = 13;

  localparam int unsigned IRQ_W = 9;
  localparam int unsigned IRQ_UNCORRECTABLE = 0;
  localparam int unsigned IRQ_POISON = 1;
  localparam int unsigned IRQ_LOG_OVERFLOW = 2;
  localparam int unsigned IRQ_RECORD_OVERFLOW = 3;
  localparam int unsigned IRQ_PHY_ERROR = 4;
  localparam int unsigned IRQ_INIT_FAIL = 5;
  localparam int unsigned IRQ_ERASURE_FULL = 6;
  localparam int unsigned IRQ_REFRESH_OVERRUN = 7;
  localparam int unsigned IRQ_SCRUB_PASS = 8;
  localparam logic [IRQ_W-1:0] IRQ_MASK = 9'h1FF;

  localparam int unsigned PHY_ERROR_MISSING = 0;
  localparam int unsigned PHY_ERROR_SPURIOUS = 4;

  // Per-channel fields of STATUS, COMMIT and PHY_ERROR are four bits wide.
  localparam int unsigned MAX_CHANNELS = 4;

  // ---- Timing page -----------------------------------------------------------

  localparam int unsigned NUM_TIMING = 24;

  typedef enum logic [REG_WORD_W-1:0] {
    WORD_T_RCD_RD   = 6'd0,
    WORD_T_RCD_WR   = 6'd1,
    WORD_T_RP       = 6'd2,
    WORD_T_RAS      = 6'd3,
    WORD_T_RC       = 6'd4,
    WORD_T_RRD_S    = 6'd5,
    WORD_T_RRD_L    = 6'd6,
    WORD_T_FAW      = 6'd7,
    WORD_T_CCD_S    = 6'd8,
    WORD_T_CCD_L    = 6'd9,
    WORD_T_RD2WR    = 6'd10,
    WORD_T_WR2RD_S  = 6'd11,
    WORD_T_WR2RD_L  = 6'd12,
    WORD_T_RD2PRE   = 6'd13,
    WORD_T_WR2PRE   = 6'd14,
    WORD_T_RREFD    = 6'd15,
    WORD_T_RFC_AB   = 6'd16,
    WORD_T_RFC_PB   = 6'd17,
    WORD_T_REFI     = 6'd18,
    WORD_T_XP       = 6'd19,
    WORD_T_CKE      = 6'd20,
    WORD_T_XS       = 6'd21,
    WORD_T_CKESR    = 6'd22,
    WORD_T_MOD      = 6'd23,
    WORD_LATENCY    = 6'd32,
    WORD_REFRESH    = 6'd33,
    WORD_IDLE_CLOSE = 6'd34
  } stk_timing_word_e;

  // Field mask of each timing register, by word
  localparam logic [15:0] TIMING_MASK[NUM_TIMING] = '{
      16'h00FF,  // T_RCD_RD
      16'h00FF,  // T_RCD_WR
      16'h00FF,  // T_RP
      16'h00FF,  // T_RAS
      16'h00FF,  // T_RC
      16'h00FF,  // T_RRD_S
      16'h00FF,  // T_RRD_L
      16'h00FF,  // T_FAW
      16'h00FF,  // T_CCD_S
      16'h00FF,  // T_CCD_L
      16'h00FF,  // T_RD2WR
      16'h00FF,  // T_WR2RD_S
      16'h00FF,  // T_WR2RD_L
      16'h00FF,  // T_RD2PRE
      16'h00FF,  // T_WR2PRE
      16'h00FF,  // T_RREFD
      16'h0FFF,  // T_RFC_AB
      16'h0FFF,  // T_RFC_PB
      16'hFFFF,  // T_REFI
      16'h00FF,  // T_XP
      16'h00FF,  // T_CKE
      16'h0FFF,  // T_XS
      16'h00FF,  // T_CKESR
      16'h00FF  // T_MOD
  };

  // ---- Channel control -------------------------------------------------------

  localparam int unsigned RL_MIN = 2;
  localparam int unsigned WL_MIN = 4;
  localparam int unsigned POSTPONE_MIN = 1;
  localparam int unsigned POSTPONE_MAX = 8;
  localparam int unsigned PULLIN_MAX = 8;

  // ---- Refresh rule ----------------------------------------------------------
  // T_REFI must hold an urgent refresh and every wait it can meet: closing a
  // row opened just before the request turned urgent, or leaving power-down,
  // the refresh itself and REF_PIPE_CLOCKS of command pipeline per refresh.
  // Per-bank mode holds one REFPB per bank in each interval, and the first of
  // a round can wait T_RFC_PB for the bank refreshed last in the one before.
  // The restart after a commit and the exit from self-refresh start with no
  // refresh owed, so they may take two credit periods at any postpone limit.
  // A per-bank credit period also holds the copy of a commit drain after
  // T_RFC_PB of the REFPB before it, REF_COPY_CLOCKS more. Without them a
  // credit can land in every copy window and the drain never ends.

  localparam int unsigned REF_PIPE_CLOCKS = 16;
  localparam int unsigned REF_COPY_CLOCKS = 8;
  localparam int unsigned REF_CLOSE_W = 10;
  localparam int unsigned REF_WAIT_W = 13;
  localparam int unsigned REF_NEED_W = 17;

  function automatic logic [REF_WAIT_W-1:0] ref_max(input logic [REF_WAIT_W-1:0] a,
                                                     input logic [REF_WAIT_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // Only the terms of the rule are read from the whole set
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic refresh_rule_met(input stk_timing_t timing, input stk_ref_mode_e mode);
    logic [REF_CLOSE_W-1:0] close;
    logic [ REF_WAIT_W-1:0] exit_down;
    logic [ REF_WAIT_W-1:0] restart;
    logic [ REF_WAIT_W-1:0] per_refresh;
    logic [ REF_NEED_W-1:0] need;
    logic [ REF_NEED_W-1:0] restart_need;
    logic [ REF_NEED_W-1:0] refi;
    close = REF_CLOSE_W'(timing.t_ras) + REF_CLOSE_W'(timing.t_rd2pre) +
        REF_CLOSE_W'(timing.t_wr2pre) + REF_CLOSE_W'(timing.t_rp);
    exit_down = REF_WAIT_W'(timing.t_cke) + REF_WAIT_W'(timing.t_xp);

    // Longest hold of a refresh after the restart
    restart = ref_max(REF_WAIT_W'(timing.t_rfc_ab), REF_WAIT_W'(timing.t_rfc_pb));
    restart = ref_max(restart, REF_WAIT_W'(timing.t_rrefd));
    restart = ref_max(restart, REF_WAIT_W'(timing.t_xs));
    restart = ref_max(restart, REF_WAIT_W'(timing.t_xp));
    restart = ref_max(restart, REF_WAIT_W'(timing.t_mod));
    restart_need = REF_NEED_W'(restart) + REF_NEED_W'(close) + REF_NEED_W'(REF_PIPE_CLOCKS);

    refi = REF_NEED_W'(timing.t_refi);
    if (mode == REF_PER_BANK) begin
      per_refresh = ref_max(
          REF_WAIT_W'(close) + REF_WAIT_W'(timing.t_rrefd),
          REF_WAIT_W'(timing.t_rfc_pb) + REF_WAIT_W'(REF_COPY_CLOCKS)
      );
      per_refresh = ref_max(per_refresh, exit_down);
      need = (REF_NEED_W'(per_refresh) + REF_NEED_W'(REF_PIPE_CLOCKS)) << $clog2(NUM_BANKS);
      return (refi >= need) && (refi >= (restart_need << ($clog2(NUM_BANKS) - 1)));
    end
    need = REF_NEED_W'(ref_max(REF_WAIT_W'(close), exit_down)) + REF_NEED_W'(timing.t_rfc_ab) +
        REF_NEED_W'(REF_PIPE_CLOCKS);
    return (refi >= need) && ((refi << 1) >= restart_need);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---- Init page -------------------------------------------------------------

  localparam logic [REG_WORD_W-1:0] WORD_INIT_LEN = 6'd0;
  localparam logic [REG_WORD_W-1:0] WORD_INIT_TRAIN_TIMEOUT = 6'd1;
  localparam int unsigned INIT_ENTRY_BIT = 7;
  localparam int unsigned INIT_LEN_W = 6;
  localparam int unsigned MAX_INIT_ENTRIES = 32;

  // ---- Map, tenant and port pages --------------------------------------------

  typedef enum logic [REG_WORD_W-1:0] {
    WORD_MAP_COLUMN     = 6'd0,
    WORD_MAP_CHANNEL    = 6'd1,
    WORD_MAP_BANK_GROUP = 6'd2,
    WORD_MAP_BANK       = 6'd3,
    WORD_MAP_CTRL       = 6'd4
  } stk_map_word_e;

  // Tenant t occupies words 8t to 8t + 5 of its page
  localparam int unsigned TENANT_REG_W = 3;

  typedef enum logic [TENANT_REG_W-1:0] {
    TREG_WIN_BASE_LO = 3'd0,
    TREG_WIN_BASE_HI = 3'd1,
    TREG_WIN_SIZE    = 3'd2,
    TREG_CONFINE     = 3'd3,
    TREG_ROW_BASE    = 3'd4,
    TREG_WIN_CTRL    = 3'd5
  } stk_tenant_reg_e;

  localparam int unsigned WIN_LOG2_MAX = 25;
  localparam int unsigned WIN_SIZE_W = 5;
  localparam int unsigned WIN_BASE_LO_LINE_W = 26;

  localparam stk_map_cfg_t MAP_CFG_RESET = '{
      col_sel        : {4'd3, 4'd2, 4'd1, 4'd0},
      channel_sel    : {4'd5, 4'd4},
      bank_group_sel : {4'd7, 4'd6},
      bank_sel       : {4'd9, 4'd8},
      xor_en         : 1'b0
  };

  // ---- ECC page --------------------------------------------------------------
  // Address bit 7 selects counters over masks, bits 6:4 the channel and
  // bits 3:2 the register.

  localparam int unsigned ECC_COUNTER_BIT = 7;
  localparam int unsigned ECC_REG_W = 2;
  localparam int unsigned NUM_MASK_WORDS = 3;
  localparam int unsigned NUM_COUNTERS = 4;

  typedef enum logic [ECC_REG_W-1:0] {
    CNT_CORRECTED     = 2'd0,
    CNT_UNCORRECTABLE = 2'd1,
    CNT_POISON        = 2'd2,
    CNT_PHY_ERROR     = 2'd3
  } stk_counter_e;

  // ---- QoS page --------------------------------------------------------------
  // Word bits 5:3 select the group and bits 2:0 the tenant or the scalar.

  localparam int unsigned QOS_GROUP_W = 3;

  typedef enum logic [QOS_GROUP_W-1:0] {
    QOS_QUANTUM     = 3'd0,
    QOS_TOKEN_RATE  = 3'd1,
    QOS_TOKEN_DEPTH = 3'd2,
    QOS_TENANT      = 3'd3,
    QOS_SCALAR      = 3'd4,
    QOS_PORT_CAP    = 3'd5
  } stk_qos_group_e;

  typedef enum logic [2:0] {
    QOS_STARVE_CAP = 3'd0,
    QOS_LC_RESERVE = 3'd1,
    QOS_AGE_CAP_LC = 3'd2,
    QOS_AGE_CAP_RD = 3'd3,
    QOS_AGE_CAP_WR = 3'd4,
    QOS_WR_BATCH   = 3'd5,
    QOS_LC_POLICY  = 3'd6
  } stk_qos_scalar_e;

  localparam int unsigned TENANT_QOS_WC = 0;
  localparam int unsigned TENANT_QOS_LC = 1;
  localparam int unsigned TENANT_QOS_CAP = 8;
  localparam int unsigned WR_BATCH_HIGH = 0;
  localparam int unsigned WR_BATCH_LOW = 8;
  localparam int unsigned WR_BATCH_MIN = 16;
  localparam int unsigned LC_POLICY_PASS = 16;
  localparam int unsigned PORT_CAP_WR = 16;

  localparam int unsigned QUEUE_ENTRIES = 64;
  localparam int unsigned LC_RESERVE_MAX = 32;
  localparam int unsigned RD_SLOTS_MAX = 128;
  localparam int unsigned WR_LINES_MAX = 64;

  // ---- Power and scrub page --------------------------------------------------

  typedef enum logic [REG_WORD_W-1:0] {
    WORD_POWER_CTRL     = 6'd0,
    WORD_PD_IDLE        = 6'd1,
    WORD_SR_IDLE        = 6'd2,
    WORD_POWER_STATUS   = 6'd3,
    WORD_SCRUB_CTRL     = 6'd8,
    WORD_SCRUB_INTERVAL = 6'd9,
    WORD_SCRUB_RANGE    = 6'd10,
    WORD_SCRUB_PASSES   = 6'd12,
    WORD_ELOG_STATUS    = 6'd16,
    WORD_ELOG_ADDR      = 6'd17,
    WORD_ELOG_INFO      = 6'd18,
    WORD_ELOG_POP       = 6'd19,
    WORD_ELOG_DROPS     = 6'd20,
    WORD_POISON_STATUS  = 6'd24,
    WORD_POISON_CTRL    = 6'd25
  } stk_power_word_e;

  localparam int unsigned POWER_PD_EN = 0;
  localparam int unsigned POWER_SR_EN = 1;
  localparam int unsigned POWER_SR_REQ = 2;
  localparam int unsigned PD_IDLE_W = 16;
  localparam int unsigned SR_IDLE_W = 24;
  localparam int unsigned SCRUB_INTERVAL_W = 24;
  localparam int unsigned SCRUB_LAST = 16;
  localparam int unsigned ELOG_COUNT_W = 6;
  localparam int unsigned ELOG_DEPTH = 32;
  localparam int unsigned ELOG_HEAD_VALID = 8;

  localparam stk_scrub_cfg_t SCRUB_CFG_RESET = '{
      enable    : 1'b0,
      interval  : 24'd4096,
      row_first : 15'd0,
      row_last  : 15'h7FFF
  };

  // ---- Tenant counter pages --------------------------------------------------
  // Words 0 to 31 of the counter page hold four words per tenant. Histogram
  // bin b of tenant t is at 0xB00 + 0x40 t + 4 b, over two pages.

  localparam logic [REG_WORD_W-1:0] WORD_CNT_CTRL = 6'd32;
  localparam logic [REG_WORD_W-1:0] WORD_HIST_EDGE = 6'd33;
  localparam int unsigned CNT_CTRL_SNAPSHOT = 0;
  localparam int unsigned CNT_CTRL_CLEAR = 1;
  localparam int unsigned LINE_COUNT_W = 48;
  localparam int unsigned HIST_BINS = 16;
  localparam int unsigned HIST_BIN_W = 4;
  localparam int unsigned HIST_COUNT_W = 32;
  localparam int unsigned HIST_EDGE_W = 16;

  typedef enum logic [1:0] {
    LINES_RD_LO = 2'd0,
    LINES_RD_HI = 2'd1,
    LINES_WR_LO = 2'd2,
    LINES_WR_HI = 2'd3
  } stk_lines_word_e;

  /* verilator lint_on UNUSEDPARAM */

endpackage
