// ============================================================================
// stk_bank.sv
// Bank, bank-group and channel timing checker
// ============================================================================

module stk_bank
  import stk_pkg::*;
  import stk_bank_pkg::*;
#(
    parameter stk_pkg::stk_cfg_t CFG = stk_pkg::STK_CFG_AXI
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  stk_pkg::stk_timing_t     timing_shadow_i,
    input  logic                     commit_req_i,
    output logic                     commit_pending_o,
    output logic                     hold_o,
    output stk_pkg::stk_timing_t     timing_o,
    input  stk_pkg::stk_row_cmd_t    row_cmd_i,
    input  stk_pkg::stk_col_cmd_t    col_cmd_i,
    output stk_pkg::stk_bank_state_t bank_state_o    [stk_pkg::NUM_BANKS],
    output stk_pkg::stk_bank_ready_t ready_now_o     [stk_pkg::NUM_BANKS],
    output stk_pkg::stk_bank_ready_t ready_next_o    [stk_pkg::NUM_BANKS],
    output stk_pkg::stk_chan_ready_t chan_now_o,
    output stk_pkg::stk_chan_ready_t chan_next_o
);

  localparam int unsigned NUM_GROUPS = CFG.num_bank_groups;
  localparam int unsigned FAW_ACTS = 4;

  typedef enum logic [1:0] {
    PWR_ACTIVE = 2'd0,
    PWR_DOWN   = 2'd1,
    PWR_SELF   = 2'd2
  } power_e;

  // ---- State -------------------------------------------------------------------
  // Each stored timer leaves out the commands of the previous cycle, which
  // are registered and folded back in (the bypass below). This keeps the
  // issued commands off every adder and comparator.

  stk_timing_t                  timing_q;
  stk_spacing_t                 spacing_q;
  logic                         pending_q;
  power_e                       power_q;
  logic         [NUM_BANKS-1:0] open_q;
  logic         [    ROW_W-1:0] row_q        [ NUM_BANKS];
  stk_row_cmd_t                 last_row_q;
  stk_col_cmd_t                 last_col_q;
  stk_timer_t                   auto_wait_q;
  stk_timer_t                   auto_wait_d;

  // Per bank
  stk_timer_t                   bank_rc_q    [ NUM_BANKS];
  stk_timer_t                   bank_rp_q    [ NUM_BANKS];
  stk_timer_t                   bank_pre_q   [ NUM_BANKS];
  stk_timer_t                   bank_rd_q    [ NUM_BANKS];
  stk_timer_t                   bank_wr_q    [ NUM_BANKS];

  // Per bank group
  stk_timer_t                   group_act_q  [NUM_GROUPS];
  stk_timer_t                   group_rd_q   [NUM_GROUPS];
  stk_timer_t                   group_wr_q   [NUM_GROUPS];

  // Per channel
  stk_timer_t                   faw_q        [  FAW_ACTS];
  stk_timer_t                   chan_base_q;
  stk_timer_t                   chan_mod_q;
  stk_timer_t                   pdx_q;
  stk_timer_t                   srx_q;

  // Timers with the previous cycle's commands folded in
  stk_timer_t                   bank_rc      [ NUM_BANKS];
  stk_timer_t                   bank_rp      [ NUM_BANKS];
  stk_timer_t                   bank_pre     [ NUM_BANKS];
  stk_timer_t                   bank_rd      [ NUM_BANKS];
  stk_timer_t                   bank_wr      [ NUM_BANKS];
  stk_timer_t                   group_act    [NUM_GROUPS];
  stk_timer_t                   group_rd     [NUM_GROUPS];
  stk_timer_t                   group_wr     [NUM_GROUPS];
  stk_timer_t                   chan_base;
  stk_timer_t                   chan_mod;
  stk_timer_t                   pdx;
  stk_timer_t                   srx;

  stk_timer_t                   faw_d        [  FAW_ACTS];

  // ---- Issued commands ---------------------------------------------------------

  logic                         row_act;
  logic                         row_pre;
  logic                         row_prea;
  logic                         row_refab;
  logic                         row_refpb;
  logic                         row_mrs;
  logic                         row_pde;
  logic                         row_pdx;
  logic                         row_sre;
  logic                         row_srx;
  logic         [BANK_ID_W-1:0] row_bank;
  logic         [   SLOT_W-1:0] row_slot;

  logic                         col_valid;
  logic                         col_read;
  logic                         col_auto_pre;
  logic         [BANK_ID_W-1:0] col_bank;
  logic         [   SLOT_W-1:0] col_slot;

  always_comb begin
    row_act      = row_cmd_i.valid && (row_cmd_i.op == ROW_ACT);
    row_pre      = row_cmd_i.valid && (row_cmd_i.op == ROW_PRE);
    row_prea     = row_cmd_i.valid && (row_cmd_i.op == ROW_PREA);
    row_refab    = row_cmd_i.valid && (row_cmd_i.op == ROW_REFAB);
    row_refpb    = row_cmd_i.valid && (row_cmd_i.op == ROW_REFPB);
    row_mrs      = row_cmd_i.valid && (row_cmd_i.op == ROW_MRS);
    row_pde      = row_cmd_i.valid && (row_cmd_i.op == ROW_PDE);
    row_pdx      = row_cmd_i.valid && (row_cmd_i.op == ROW_PDX);
    row_sre      = row_cmd_i.valid && (row_cmd_i.op == ROW_SRE);
    row_srx      = row_cmd_i.valid && (row_cmd_i.op == ROW_SRX);
    row_bank     = {row_cmd_i.bank_group, row_cmd_i.bank};
    row_slot     = row_cmd_i.slot;

    col_valid    = col_cmd_i.valid;
    col_read     = (col_cmd_i.op == COL_RD) || (col_cmd_i.op == COL_RDA);
    col_auto_pre = (col_cmd_i.op == COL_RDA) || (col_cmd_i.op == COL_WRA);
    col_bank     = {col_cmd_i.bank_group, col_cmd_i.bank};
    col_slot     = col_cmd_i.slot;
  end

  // Previous cycle
  logic                 last_act;
  logic                 last_pre;
  logic                 last_prea;
  logic                 last_refpb;
  logic [BANK_ID_W-1:0] last_row_bank;
  logic [     BG_W-1:0] last_row_group;

  logic                 last_col_valid;
  logic                 last_col_auto;
  logic [BANK_ID_W-1:0] last_col_bank;
  logic [     BG_W-1:0] last_col_group;

  always_comb begin
    last_act       = last_row_q.valid && (last_row_q.op == ROW_ACT);
    last_pre       = last_row_q.valid && (last_row_q.op == ROW_PRE);
    last_prea      = last_row_q.valid && (last_row_q.op == ROW_PREA);
    last_refpb     = last_row_q.valid && (last_row_q.op == ROW_REFPB);
    last_row_bank  = {last_row_q.bank_group, last_row_q.bank};
    last_row_group = last_row_q.bank_group;

    last_col_valid = last_col_q.valid;
    last_col_auto  = (last_col_q.op == COL_RDA) || (last_col_q.op == COL_WRA);
    last_col_bank  = {last_col_q.bank_group, last_col_q.bank};
    last_col_group = last_col_q.bank_group;
  end

  // ---- Spacing by slot ---------------------------------------------------------
  // Every spacing is laid out for the four slots from registers, so that the
  // issued command only selects among finished values.

  stk_by_slot_t rc_by_slot;
  stk_by_slot_t rp_by_slot;
  stk_by_slot_t ras_by_slot;
  stk_by_slot_t rcd_rd_by_slot;
  stk_by_slot_t rcd_wr_by_slot;
  stk_by_slot_t rfc_pb_by_slot;
  stk_by_slot_t rrefd_by_slot;
  stk_by_slot_t rrd_s_by_slot;
  stk_by_slot_t rrd_l_by_slot;
  stk_by_slot_t faw_by_slot;
  stk_by_slot_t rfc_ab_by_slot;
  stk_by_slot_t xp_by_slot;
  stk_by_slot_t xs_by_slot;
  stk_by_slot_t mod_by_slot;
  stk_by_slot_t cke_by_slot;
  stk_by_slot_t srx_by_slot;
  stk_by_slot_t rd2pre_by_slot;
  stk_by_slot_t wr2pre_by_slot;
  stk_by_slot_t rd_auto_by_slot;
  stk_by_slot_t wr_auto_by_slot;
  stk_by_slot_t rd_after_rd_s_by_slot;
  stk_by_slot_t rd_after_rd_l_by_slot;
  stk_by_slot_t rd_after_wr_s_by_slot;
  stk_by_slot_t rd_after_wr_l_by_slot;
  stk_by_slot_t wr_after_wr_s_by_slot;
  stk_by_slot_t wr_after_wr_l_by_slot;
  stk_by_slot_t wr_after_rd_s_by_slot;
  stk_by_slot_t wr_after_rd_l_by_slot;

  always_comb begin
    rc_by_slot            = stk_by_slot(stk_widen(spacing_q.rc));
    rp_by_slot            = stk_by_slot(stk_widen(spacing_q.rp));
    ras_by_slot           = stk_by_slot(stk_widen(spacing_q.ras));
    rcd_rd_by_slot        = stk_by_slot(stk_widen(spacing_q.rcd_rd));
    rcd_wr_by_slot        = stk_by_slot(stk_widen(spacing_q.rcd_wr));
    rfc_pb_by_slot        = stk_by_slot(stk_widen(spacing_q.rfc_pb));
    rrefd_by_slot         = stk_by_slot(stk_widen(spacing_q.rrefd));
    rrd_s_by_slot         = stk_by_slot(stk_widen(spacing_q.rrd_s));
    rrd_l_by_slot         = stk_by_slot(stk_widen(spacing_q.rrd_l));
    faw_by_slot           = stk_by_slot(stk_widen(spacing_q.faw));
    rfc_ab_by_slot        = stk_by_slot(stk_widen(spacing_q.rfc_ab));
    xp_by_slot            = stk_by_slot(stk_widen(spacing_q.xp));
    xs_by_slot            = stk_by_slot(stk_widen(spacing_q.xs));
    mod_by_slot           = stk_by_slot(stk_widen(spacing_q.mod));
    cke_by_slot           = stk_by_slot(stk_widen(spacing_q.cke));
    srx_by_slot           = stk_by_slot(stk_widen(spacing_q.srx));
    rd2pre_by_slot        = stk_by_slot(stk_widen(spacing_q.rd2pre));
    wr2pre_by_slot        = stk_by_slot(stk_widen(spacing_q.wr2pre));
    rd_auto_by_slot       = stk_by_slot(stk_widen(spacing_q.rd2pre) + stk_widen(spacing_q.rp));
    wr_auto_by_slot       = stk_by_slot(stk_widen(spacing_q.wr2pre) + stk_widen(spacing_q.rp));
    rd_after_rd_s_by_slot = stk_by_slot(stk_widen(spacing_q.rd_after_rd_s));
    rd_after_rd_l_by_slot = stk_by_slot(stk_widen(spacing_q.rd_after_rd_l));
    rd_after_wr_s_by_slot = stk_by_slot(stk_widen(spacing_q.rd_after_wr_s));
    rd_after_wr_l_by_slot = stk_by_slot(stk_widen(spacing_q.rd_after_wr_l));
    wr_after_wr_s_by_slot = stk_by_slot(stk_widen(spacing_q.wr_after_wr_s));
    wr_after_wr_l_by_slot = stk_by_slot(stk_widen(spacing_q.wr_after_wr_l));
    wr_after_rd_s_by_slot = stk_by_slot(stk_widen(spacing_q.wr_after_rd_s));
    wr_after_rd_l_by_slot = stk_by_slot(stk_widen(spacing_q.wr_after_rd_l));
  end

  // ---- Timer bypass ------------------------------------------------------------
  // The spacings of each issued command are picked for its slot as it
  // issues and held for one cycle beside the command.

  typedef struct packed {
    stk_timer_t rc;
    stk_timer_t rp;
    stk_timer_t ras;
    stk_timer_t rcd_rd;
    stk_timer_t rcd_wr;
    stk_timer_t rfc_pb;
    stk_timer_t rrefd;
    stk_timer_t rrd_s;
    stk_timer_t rrd_l;
    stk_timer_t chan;
    stk_timer_t mod;
    stk_timer_t cke;
    stk_timer_t srx;
  } row_spacing_t;

  typedef struct packed {
    stk_timer_t to_pre;
    stk_timer_t auto_pre;
    stk_timer_t rd_same;
    stk_timer_t rd_other;
    stk_timer_t wr_same;
    stk_timer_t wr_other;
  } col_spacing_t;

  row_spacing_t row_spacing;
  row_spacing_t last_row_spacing_q;
  col_spacing_t col_spacing;
  col_spacing_t last_col_spacing_q;

  always_comb begin
    row_spacing.rc     = rc_by_slot[row_slot];
    row_spacing.rp     = rp_by_slot[row_slot];
    row_spacing.ras    = ras_by_slot[row_slot];
    row_spacing.rcd_rd = rcd_rd_by_slot[row_slot];
    row_spacing.rcd_wr = rcd_wr_by_slot[row_slot];
    row_spacing.rfc_pb = rfc_pb_by_slot[row_slot];
    row_spacing.rrefd  = rrefd_by_slot[row_slot];
    row_spacing.rrd_s  = rrd_s_by_slot[row_slot];
    row_spacing.rrd_l  = rrd_l_by_slot[row_slot];
    row_spacing.chan   = '0;
    if (row_refab) begin
      row_spacing.chan = rfc_ab_by_slot[row_slot];
    end else if (row_pdx) begin
      row_spacing.chan = xp_by_slot[row_slot];
    end else if (row_srx) begin
      row_spacing.chan = xs_by_slot[row_slot];
    end
    row_spacing.mod = row_mrs ? mod_by_slot[row_slot] : '0;
    row_spacing.cke = row_pde ? cke_by_slot[row_slot] : '0;
    row_spacing.srx = row_sre ? srx_by_slot[row_slot] : '0;

    col_spacing.to_pre = col_read ? rd2pre_by_slot[col_slot] : wr2pre_by_slot[col_slot];
    col_spacing.auto_pre = col_read ? rd_auto_by_slot[col_slot] : wr_auto_by_slot[col_slot];
    col_spacing.rd_same = col_read ? rd_after_rd_l_by_slot[col_slot] :
        rd_after_wr_l_by_slot[col_slot];
    col_spacing.rd_other = col_read ? rd_after_rd_s_by_slot[col_slot] :
        rd_after_wr_s_by_slot[col_slot];
    col_spacing.wr_same = col_read ? wr_after_rd_l_by_slot[col_slot] :
        wr_after_wr_l_by_slot[col_slot];
    col_spacing.wr_other = col_read ? wr_after_rd_s_by_slot[col_slot] :
        wr_after_wr_s_by_slot[col_slot];
  end

  stk_timer_t row_rc;
  stk_timer_t row_rp;
  stk_timer_t row_ras;
  stk_timer_t row_rcd_rd;
  stk_timer_t row_rcd_wr;
  stk_timer_t row_rfc_pb;
  stk_timer_t row_rrefd;
  stk_timer_t row_rrd_s;
  stk_timer_t row_rrd_l;
  stk_timer_t row_chan;
  stk_timer_t col_to_pre;
  stk_timer_t col_auto;
  stk_timer_t col_rd_same;
  stk_timer_t col_rd_other;
  stk_timer_t col_wr_same;
  stk_timer_t col_wr_other;

  assign row_rc       = last_row_spacing_q.rc;
  assign row_rp       = last_row_spacing_q.rp;
  assign row_ras      = last_row_spacing_q.ras;
  assign row_rcd_rd   = last_row_spacing_q.rcd_rd;
  assign row_rcd_wr   = last_row_spacing_q.rcd_wr;
  assign row_rfc_pb   = last_row_spacing_q.rfc_pb;
  assign row_rrefd    = last_row_spacing_q.rrefd;
  assign row_rrd_s    = last_row_spacing_q.rrd_s;
  assign row_rrd_l    = last_row_spacing_q.rrd_l;
  assign row_chan     = last_row_spacing_q.chan;
  assign col_to_pre   = last_col_spacing_q.to_pre;
  assign col_auto     = last_col_spacing_q.auto_pre;
  assign col_rd_same  = last_col_spacing_q.rd_same;
  assign col_rd_other = last_col_spacing_q.rd_other;
  assign col_wr_same  = last_col_spacing_q.wr_same;
  assign col_wr_other = last_col_spacing_q.wr_other;

  // Candidates of the previous cycle's commands at each timer
  stk_timer_t rc_bypass       [ NUM_BANKS];
  stk_timer_t precharge_bypass[ NUM_BANKS];
  stk_timer_t wait_bypass     [ NUM_BANKS];
  stk_timer_t auto_bypass     [ NUM_BANKS];
  stk_timer_t ras_bypass      [ NUM_BANKS];
  stk_timer_t col_pre_bypass  [ NUM_BANKS];
  stk_timer_t rcd_rd_bypass   [ NUM_BANKS];
  stk_timer_t rcd_wr_bypass   [ NUM_BANKS];
  stk_timer_t group_act_bypass[NUM_GROUPS];
  stk_timer_t group_rd_bypass [NUM_GROUPS];
  stk_timer_t group_wr_bypass [NUM_GROUPS];
  stk_timer_t mod_bypass;
  stk_timer_t pdx_bypass;
  stk_timer_t srx_bypass;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      logic row_here;
      logic act_here;
      logic col_here;
      logic auto_here;

      row_here = (last_row_bank == BANK_ID_W'(b));
      act_here = last_act && row_here;
      col_here = last_col_valid && (last_col_bank == BANK_ID_W'(b));
      auto_here = col_here && last_col_auto;

      // PRE or REFPB to ACT and REFPB. The hidden PRE of an auto-precharge
      // sits at the later of the bank's PRE timer and the column-to-PRE
      // spacing, and both are carried forward by tRP.
      precharge_bypass[b] = '0;
      if ((last_pre && row_here) || last_prea) begin
        precharge_bypass[b] = row_rp;
      end else if (last_refpb) begin
        precharge_bypass[b] = row_here ? row_rfc_pb : row_rrefd;
      end
      rc_bypass[b]      = act_here ? row_rc : '0;
      wait_bypass[b]    = auto_here ? auto_wait_q : '0;
      auto_bypass[b]    = auto_here ? col_auto : '0;
      ras_bypass[b]     = act_here ? row_ras : '0;
      col_pre_bypass[b] = col_here ? col_to_pre : '0;
      rcd_rd_bypass[b]  = act_here ? row_rcd_rd : '0;
      rcd_wr_bypass[b]  = act_here ? row_rcd_wr : '0;
    end

    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      logic row_same;
      logic col_same;
      row_same = (last_row_group == BG_W'(g));
      col_same = (last_col_group == BG_W'(g));
      group_act_bypass[g] = last_act ? (row_same ? row_rrd_l : row_rrd_s) : '0;
      group_rd_bypass[g] = last_col_valid ? (col_same ? col_rd_same : col_rd_other) : '0;
      group_wr_bypass[g] = last_col_valid ? (col_same ? col_wr_same : col_wr_other) : '0;
    end

    mod_bypass = last_row_spacing_q.mod;
    pdx_bypass = last_row_spacing_q.cke;
    srx_bypass = last_row_spacing_q.srx;
  end

  // Timers with the bypass folded in, for the update and the drain
  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bank_rc[b] = stk_timer_max(bank_rc_q[b], rc_bypass[b]);
      bank_rp[b] =
          stk_timer_max4(bank_rp_q[b], precharge_bypass[b], wait_bypass[b], auto_bypass[b]);
      bank_pre[b] = stk_timer_max3(bank_pre_q[b], ras_bypass[b], col_pre_bypass[b]);
      bank_rd[b] = stk_timer_max(bank_rd_q[b], rcd_rd_bypass[b]);
      bank_wr[b] = stk_timer_max(bank_wr_q[b], rcd_wr_bypass[b]);
    end
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_act[g] = stk_timer_max(group_act_q[g], group_act_bypass[g]);
      group_rd[g]  = stk_timer_max(group_rd_q[g], group_rd_bypass[g]);
      group_wr[g]  = stk_timer_max(group_wr_q[g], group_wr_bypass[g]);
    end
    chan_base = stk_timer_max(chan_base_q, row_chan);
    chan_mod  = stk_timer_max(chan_mod_q, mod_bypass);
    pdx       = stk_timer_max(pdx_q, pdx_bypass);
    srx       = stk_timer_max(srx_q, srx_bypass);
  end

  // ---- Timer update ------------------------------------------------------------

  // Wait of a hidden PRE placed by the bank's PRE timer, picked by the bank
  // of this cycle's column command
  (* keep *) stk_timer_t pre_wait[NUM_BANKS];

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      pre_wait[b] = stk_after_slot('0, stk_widen(bank_pre[b]) + stk_widen(spacing_q.rp));
    end
    auto_wait_d = pre_wait[col_bank];
  end

  // Four-activate window, newest first. The window takes the ACT of this
  // cycle directly, because the shift is only a select.
  always_comb begin
    faw_d[0] = row_act ? faw_by_slot[row_slot] : stk_count_down(faw_q[0]);
    for (int unsigned i = 1; i < FAW_ACTS; i++) begin
      faw_d[i] = stk_count_down(row_act ? faw_q[i-1] : faw_q[i]);
    end
  end

  // ---- Commit drain ------------------------------------------------------------
  // The shadow is copied in a held cycle in which every timer has run out by
  // its end, and in which and before which nothing was issued. The drain
  // flag is registered, so that the wide reduction does not reach the copy
  // select of every timer. Every timer then restarts as if every command had
  // been issued to every bank at slot 0 of the following cycle.

  // Kept as a net, so that synthesis does not fold the late command valids
  // into the wide reduction
  (* keep *)logic         drained_d;
  logic         drained_q;
  logic         copy;
  stk_spacing_t restart;

  // Every timer runs out by the end of the next cycle
  always_comb begin
    drained_d = (chan_base <= TIMER_W'(2 * SLOTS)) && (chan_mod <= TIMER_W'(2 * SLOTS)) &&
        (pdx <= TIMER_W'(2 * SLOTS)) && (srx <= TIMER_W'(2 * SLOTS));
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      drained_d = drained_d && (bank_rc[b] <= TIMER_W'(2 * SLOTS)) &&
          (bank_rp[b] <= TIMER_W'(2 * SLOTS)) && (bank_pre[b] <= TIMER_W'(2 * SLOTS)) &&
          (bank_rd[b] <= TIMER_W'(2 * SLOTS)) && (bank_wr[b] <= TIMER_W'(2 * SLOTS));
    end
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      drained_d = drained_d && (group_act[g] <= TIMER_W'(2 * SLOTS)) &&
          (group_rd[g] <= TIMER_W'(2 * SLOTS)) && (group_wr[g] <= TIMER_W'(2 * SLOTS));
    end
    for (int unsigned i = 0; i < FAW_ACTS; i++) begin
      drained_d = drained_d && (faw_q[i] <= TIMER_W'(2 * SLOTS));
    end
  end

  assign copy    = pending_q && drained_q && !row_cmd_i.valid && !col_cmd_i.valid;
  assign restart = stk_spacing(timing_shadow_i);

  // A command issued in this cycle restarts its own timers, so the flag
  // waits for a cycle without one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= 1'b0;
    end else begin
      drained_q <= drained_d && !row_cmd_i.valid && !col_cmd_i.valid && !copy;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      timing_q  <= STK_TIMING_REF;
      spacing_q <= stk_spacing(STK_TIMING_REF);
    end else begin
      pending_q <= commit_req_i || (pending_q && !copy);
      if (copy) begin
        timing_q  <= timing_shadow_i;
        spacing_q <= restart;
      end
    end
  end

  // ---- Timer registers ---------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        bank_rc_q[b]  <= '0;
        bank_rp_q[b]  <= '0;
        bank_pre_q[b] <= '0;
        bank_rd_q[b]  <= '0;
        bank_wr_q[b]  <= '0;
      end
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        group_act_q[g] <= '0;
        group_rd_q[g]  <= '0;
        group_wr_q[g]  <= '0;
      end
      for (int unsigned i = 0; i < FAW_ACTS; i++) begin
        faw_q[i] <= '0;
      end
      chan_base_q        <= '0;
      chan_mod_q         <= '0;
      pdx_q              <= '0;
      srx_q              <= '0;
      last_row_q         <= '0;
      last_col_q         <= '0;
      auto_wait_q        <= '0;
      last_row_spacing_q <= '0;
      last_col_spacing_q <= '0;
    end else if (copy) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        bank_rc_q[b]  <= restart.rc;
        bank_rp_q[b]  <= stk_timer_max(restart.rp, stk_timer_max(restart.rfc_pb, restart.rrefd));
        bank_pre_q[b] <= stk_timer_max(restart.ras, stk_timer_max(restart.rd2pre, restart.wr2pre));
        bank_rd_q[b]  <= restart.rcd_rd;
        bank_wr_q[b]  <= restart.rcd_wr;
      end
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        group_act_q[g] <= stk_timer_max(restart.rrd_s, restart.rrd_l);
        group_rd_q[g]  <= stk_timer_max(restart.rd_after_wr_s, restart.rd_after_wr_l);
        group_wr_q[g]  <= stk_timer_max(restart.wr_after_rd_s, restart.wr_after_rd_l);
      end
      for (int unsigned i = 0; i < FAW_ACTS; i++) begin
        faw_q[i] <= restart.faw;
      end
      chan_base_q        <= stk_timer_max(restart.rfc_ab, stk_timer_max(restart.xp, restart.xs));
      chan_mod_q         <= restart.mod;
      pdx_q              <= restart.cke;
      srx_q              <= restart.srx;
      last_row_q         <= '0;
      last_col_q         <= '0;
      auto_wait_q        <= '0;
      last_row_spacing_q <= '0;
      last_col_spacing_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        bank_rc_q[b]  <= stk_count_down(bank_rc[b]);
        bank_rp_q[b]  <= stk_count_down(bank_rp[b]);
        bank_pre_q[b] <= stk_count_down(bank_pre[b]);
        bank_rd_q[b]  <= stk_count_down(bank_rd[b]);
        bank_wr_q[b]  <= stk_count_down(bank_wr[b]);
      end
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        group_act_q[g] <= stk_count_down(group_act[g]);
        group_rd_q[g]  <= stk_count_down(group_rd[g]);
        group_wr_q[g]  <= stk_count_down(group_wr[g]);
      end
      faw_q              <= faw_d;
      chan_base_q        <= stk_count_down(chan_base);
      chan_mod_q         <= stk_count_down(chan_mod);
      pdx_q              <= stk_count_down(pdx);
      srx_q              <= stk_count_down(srx);
      last_row_q         <= row_cmd_i;
      last_col_q         <= col_cmd_i;
      auto_wait_q        <= auto_wait_d;
      last_row_spacing_q <= row_spacing;
      last_col_spacing_q <= col_spacing;
    end
  end

  // ---- Bank and power state ----------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= '0;
      power_q <= PWR_ACTIVE;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        row_q[b] <= '0;
      end
    end else begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (row_act && (row_bank == BANK_ID_W'(b))) begin
          open_q[b] <= 1'b1;
          row_q[b]  <= row_cmd_i.addr[ROW_W-1:0];
        end else if ((row_pre && (row_bank == BANK_ID_W'(b))) || row_prea ||
                     (col_valid && col_auto_pre && (col_bank == BANK_ID_W'(b)))) begin
          open_q[b] <= 1'b0;
        end
      end

      if (row_pde) begin
        power_q <= PWR_DOWN;
      end else if (row_sre) begin
        power_q <= PWR_SELF;
      end else if (row_pdx || row_srx) begin
        power_q <= PWR_ACTIVE;
      end
    end
  end

  // ---- Readiness ---------------------------------------------------------------
  // Stored timers and bypass candidates enter the merge as separate views,
  // so that no maximum sits in front of the compare.

  localparam logic [VIEW_W-1:0] VIEW_BASE = VIEW_W'(NUM_BANKS);
  localparam logic [VIEW_W-1:0] VIEW_BASE_BYPASS = VIEW_W'(NUM_BANKS + 1);
  localparam logic [VIEW_W-1:0] VIEW_MOD = VIEW_W'(NUM_BANKS + 2);
  localparam logic [VIEW_W-1:0] VIEW_MOD_BYPASS = VIEW_W'(NUM_BANKS + 3);
  localparam logic [VIEW_W-1:0] VIEW_OWN = VIEW_W'(NUM_BANKS + 4);
  localparam logic [VIEW_W-1:0] VIEW_OWN_BYPASS = VIEW_W'(NUM_BANKS + 5);
  localparam logic [VIEW_W-1:0] VIEW_REFRESH = VIEW_W'(NUM_BANKS + 6);
  localparam logic [VIEW_W-1:0] VIEW_REFRESH_BYPASS = VIEW_W'(NUM_BANKS + 7);
  localparam logic [VIEW_W-1:0] VIEW_WAIT = VIEW_W'(NUM_BANKS + 8);
  localparam logic [VIEW_W-1:0] VIEW_AUTO = VIEW_W'(NUM_BANKS + 9);
  localparam logic [VIEW_W-1:0] VIEW_GROUP = VIEW_W'(NUM_BANKS + 10);
  localparam logic [VIEW_W-1:0] VIEW_GROUP_BYPASS = VIEW_W'(NUM_BANKS + 11);
  localparam logic [VIEW_W-1:0] VIEW_FAW = VIEW_W'(NUM_BANKS + 12);

  logic       active;
  logic       all_closed;
  stk_timer_t any_ras;
  stk_timer_t any_col_pre;
  stk_timer_t any_precharge;
  stk_timer_t any_rrefd;
  stk_timer_t any_wait;
  stk_timer_t any_auto;
  stk_views_t cmd_now;
  stk_views_t cmd_next;
  stk_views_t all_pre_now;
  stk_views_t all_pre_next;
  stk_views_t all_rp_now;
  stk_views_t all_rp_next;

  assign active     = (power_q == PWR_ACTIVE) && !pending_q;
  assign all_closed = (open_q == '0);

  // Bypass candidates seen by every bank at once
  always_comb begin
    any_ras       = last_act ? row_ras : '0;
    any_col_pre   = last_col_valid ? col_to_pre : '0;
    any_precharge = '0;
    if (last_pre || last_prea) begin
      any_precharge = row_rp;
    end else if (last_refpb) begin
      any_precharge = row_rfc_pb;
    end
    any_rrefd = last_refpb ? row_rrefd : '0;
    any_wait  = (last_col_valid && last_col_auto) ? auto_wait_q : '0;
    any_auto  = (last_col_valid && last_col_auto) ? col_auto : '0;
  end

  // Channel timers, and every bank's precharge and refresh timers
  always_comb begin
    cmd_now = stk_add_now(stk_add_now(STK_VIEWS_NONE, VIEW_BASE, chan_base_q), VIEW_BASE_BYPASS,
                          row_chan);
    cmd_now = stk_add_now(stk_add_now(cmd_now, VIEW_MOD, chan_mod_q), VIEW_MOD_BYPASS, mod_bypass);
    cmd_next = stk_add_next(stk_add_next(STK_VIEWS_NONE, VIEW_BASE, chan_base_q), VIEW_BASE_BYPASS,
                            row_chan);
    cmd_next =
        stk_add_next(stk_add_next(cmd_next, VIEW_MOD, chan_mod_q), VIEW_MOD_BYPASS, mod_bypass);

    all_pre_now = stk_add_now(stk_add_now(cmd_now, VIEW_OWN_BYPASS, any_ras), VIEW_REFRESH_BYPASS,
                              any_col_pre);
    all_pre_next = stk_add_next(stk_add_next(cmd_next, VIEW_OWN_BYPASS, any_ras),
                                VIEW_REFRESH_BYPASS, any_col_pre);
    all_rp_now = stk_add_now(stk_add_now(cmd_now, VIEW_REFRESH_BYPASS, any_precharge),
                             VIEW_OWN_BYPASS, any_rrefd);
    all_rp_now = stk_add_now(stk_add_now(all_rp_now, VIEW_WAIT, any_wait), VIEW_AUTO, any_auto);
    all_rp_next = stk_add_next(stk_add_next(cmd_next, VIEW_REFRESH_BYPASS, any_precharge),
                               VIEW_OWN_BYPASS, any_rrefd);
    all_rp_next = stk_add_next(stk_add_next(all_rp_next, VIEW_WAIT, any_wait), VIEW_AUTO, any_auto);
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      all_pre_now  = stk_add_now(all_pre_now, VIEW_W'(b), bank_pre_q[b]);
      all_pre_next = stk_add_next(all_pre_next, VIEW_W'(b), bank_pre_q[b]);
      all_rp_now   = stk_add_now(all_rp_now, VIEW_W'(b), bank_rp_q[b]);
      all_rp_next  = stk_add_next(all_rp_next, VIEW_W'(b), bank_rp_q[b]);
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      logic [BG_W-1:0] g;
      stk_views_t refresh_now;
      stk_views_t refresh_next;
      stk_views_t act_now;
      stk_views_t act_next;
      stk_views_t pre_now;
      stk_views_t pre_next;
      stk_views_t rd_now;
      stk_views_t rd_next;
      stk_views_t wr_now;
      stk_views_t wr_next;
      g = BG_W'(b >> BA_W);

      // Precharge and refresh timer of this bank
      refresh_now = stk_add_now(stk_add_now(cmd_now, VIEW_REFRESH, bank_rp_q[b]),
                                VIEW_REFRESH_BYPASS, precharge_bypass[b]);
      refresh_now = stk_add_now(stk_add_now(refresh_now, VIEW_WAIT, wait_bypass[b]), VIEW_AUTO,
                                auto_bypass[b]);
      refresh_next = stk_add_next(stk_add_next(cmd_next, VIEW_REFRESH, bank_rp_q[b]),
                                  VIEW_REFRESH_BYPASS, precharge_bypass[b]);
      refresh_next = stk_add_next(stk_add_next(refresh_next, VIEW_WAIT, wait_bypass[b]), VIEW_AUTO,
                                  auto_bypass[b]);

      act_now = stk_add_now(stk_add_now(refresh_now, VIEW_OWN, bank_rc_q[b]), VIEW_OWN_BYPASS,
                            rc_bypass[b]);
      act_now = stk_add_now(stk_add_now(act_now, VIEW_GROUP, group_act_q[g]), VIEW_GROUP_BYPASS,
                            group_act_bypass[g]);
      act_now = stk_add_now(act_now, VIEW_FAW, faw_q[FAW_ACTS-1]);
      act_next = stk_add_next(stk_add_next(refresh_next, VIEW_OWN, bank_rc_q[b]), VIEW_OWN_BYPASS,
                              rc_bypass[b]);
      act_next = stk_add_next(stk_add_next(act_next, VIEW_GROUP, group_act_q[g]), VIEW_GROUP_BYPASS,
                              group_act_bypass[g]);
      act_next = stk_add_next(act_next, VIEW_FAW, faw_q[FAW_ACTS-1]);

      pre_now = stk_add_now(stk_add_now(cmd_now, VIEW_OWN, bank_pre_q[b]), VIEW_OWN_BYPASS,
                            ras_bypass[b]);
      pre_now = stk_add_now(pre_now, VIEW_REFRESH_BYPASS, col_pre_bypass[b]);
      pre_next = stk_add_next(stk_add_next(cmd_next, VIEW_OWN, bank_pre_q[b]), VIEW_OWN_BYPASS,
                              ras_bypass[b]);
      pre_next = stk_add_next(pre_next, VIEW_REFRESH_BYPASS, col_pre_bypass[b]);

      rd_now = stk_add_now(stk_add_now(cmd_now, VIEW_OWN, bank_rd_q[b]), VIEW_OWN_BYPASS,
                           rcd_rd_bypass[b]);
      rd_now = stk_add_now(stk_add_now(rd_now, VIEW_GROUP, group_rd_q[g]), VIEW_GROUP_BYPASS,
                           group_rd_bypass[g]);
      rd_next = stk_add_next(stk_add_next(cmd_next, VIEW_OWN, bank_rd_q[b]), VIEW_OWN_BYPASS,
                             rcd_rd_bypass[b]);
      rd_next = stk_add_next(stk_add_next(rd_next, VIEW_GROUP, group_rd_q[g]), VIEW_GROUP_BYPASS,
                             group_rd_bypass[g]);

      wr_now = stk_add_now(stk_add_now(cmd_now, VIEW_OWN, bank_wr_q[b]), VIEW_OWN_BYPASS,
                           rcd_wr_bypass[b]);
      wr_now = stk_add_now(stk_add_now(wr_now, VIEW_GROUP, group_wr_q[g]), VIEW_GROUP_BYPASS,
                           group_wr_bypass[g]);
      wr_next = stk_add_next(stk_add_next(cmd_next, VIEW_OWN, bank_wr_q[b]), VIEW_OWN_BYPASS,
                             rcd_wr_bypass[b]);
      wr_next = stk_add_next(stk_add_next(wr_next, VIEW_GROUP, group_wr_q[g]), VIEW_GROUP_BYPASS,
                             group_wr_bypass[g]);

      ready_now_o[b].act = stk_merge(act_now, active && !open_q[b]);
      ready_now_o[b].pre = stk_merge(pre_now, active && open_q[b]);
      ready_now_o[b].rd = stk_merge(rd_now, active && open_q[b]);
      ready_now_o[b].wr = stk_merge(wr_now, active && open_q[b]);
      ready_now_o[b].refpb = stk_merge(refresh_now, active && !open_q[b]);

      ready_next_o[b].act = stk_merge(act_next, active && !open_q[b]);
      ready_next_o[b].pre = stk_merge(pre_next, active && open_q[b]);
      ready_next_o[b].rd = stk_merge(rd_next, active && open_q[b]);
      ready_next_o[b].wr = stk_merge(wr_next, active && open_q[b]);
      ready_next_o[b].refpb = stk_merge(refresh_next, active && !open_q[b]);

      bank_state_o[b].open = open_q[b];
      bank_state_o[b].row = row_q[b];
    end
  end

  // REFAB, MRS, PDE and SRE need every bank idle, so they wait on every
  // bank's precharge and refresh timer. MRS does not wait for tMOD.
  always_comb begin
    stk_views_t mrs_now;
    stk_views_t mrs_next;
    mrs_now = stk_add_now(stk_add_now(all_rp_now, VIEW_MOD, '0), VIEW_MOD_BYPASS, '0);
    mrs_next = stk_add_next(stk_add_next(all_rp_next, VIEW_MOD, '0), VIEW_MOD_BYPASS, '0);

    chan_now_o.prea = stk_merge(all_pre_now, active);
    chan_now_o.refab = stk_merge(all_rp_now, active && all_closed);
    chan_now_o.mrs = stk_merge(mrs_now, active && all_closed);
    chan_now_o.pde = stk_merge(all_rp_now, active && all_closed);
    chan_now_o.sre = stk_merge(all_rp_now, active && all_closed);
    chan_now_o.pdx = stk_merge(
      stk_add_now(
        stk_add_now(cmd_now, VIEW_OWN, pdx_q), VIEW_OWN_BYPASS, pdx_bypass
      ),
      (power_q == PWR_DOWN) && !pending_q
    );
    chan_now_o.srx = stk_merge(
      stk_add_now(
        stk_add_now(cmd_now, VIEW_OWN, srx_q), VIEW_OWN_BYPASS, srx_bypass
      ),
      (power_q == PWR_SELF) && !pending_q
    );

    chan_next_o.prea = stk_merge(all_pre_next, active);
    chan_next_o.refab = stk_merge(all_rp_next, active && all_closed);
    chan_next_o.mrs = stk_merge(mrs_next, active && all_closed);
    chan_next_o.pde = stk_merge(all_rp_next, active && all_closed);
    chan_next_o.sre = stk_merge(all_rp_next, active && all_closed);
    chan_next_o.pdx = stk_merge(
      stk_add_next(
        stk_add_next(cmd_next, VIEW_OWN, pdx_q), VIEW_OWN_BYPASS, pdx_bypass
      ),
      (power_q == PWR_DOWN) && !pending_q
    );
    chan_next_o.srx = stk_merge(
      stk_add_next(
        stk_add_next(cmd_next, VIEW_OWN, srx_q), VIEW_OWN_BYPASS, srx_bypass
      ),
      (power_q == PWR_SELF) && !pending_q
    );
  end

  assign commit_pending_o = pending_q;
  assign hold_o           = pending_q;
  assign timing_o         = timing_q;

  // MRS payload and column address are for the PHY only
  logic unused_fields;
  assign unused_fields = ^{row_cmd_i.addr[CMD_ADDR_W-1:ROW_W], last_row_q.addr, last_row_q.slot,
                           last_col_q.column, last_col_q.slot};

  // ---- Assertions --------------------------------------------------------------
`ifndef SYNTHESIS
  stk_slot_t row_ready;
  stk_slot_t col_ready;
  logic      row_exclusive;

  always_comb begin
    unique case (row_cmd_i.op)
      ROW_ACT:   row_ready = ready_now_o[row_bank].act;
      ROW_PRE:   row_ready = ready_now_o[row_bank].pre;
      ROW_REFPB: row_ready = ready_now_o[row_bank].refpb;
      ROW_PREA:  row_ready = chan_now_o.prea;
      ROW_REFAB: row_ready = chan_now_o.refab;
      ROW_MRS:   row_ready = chan_now_o.mrs;
      ROW_PDE:   row_ready = chan_now_o.pde;
      ROW_PDX:   row_ready = chan_now_o.pdx;
      ROW_SRE:   row_ready = chan_now_o.sre;
      ROW_SRX:   row_ready = chan_now_o.srx;
      default:   row_ready = '{ok: 1'b0, slot: '0};
    endcase
    col_ready = col_read ? ready_now_o[col_bank].rd : ready_now_o[col_bank].wr;
    row_exclusive = row_prea || row_refab || row_mrs || row_pde || row_pdx || row_sre || row_srx;
  end

  a_row_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_cmd_i.valid |-> row_ready.ok && (row_cmd_i.slot >= row_ready.slot));
  a_col_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      col_cmd_i.valid |-> col_ready.ok && (col_cmd_i.slot >= col_ready.slot));
  a_act_to_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_act |-> !open_q[row_bank]);
  a_col_to_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) col_valid |-> open_q[col_bank]);
  a_lane_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (col_valid && row_cmd_i.valid) |-> !row_exclusive);
  a_lane_same_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (col_valid && (row_pre || row_refpb)) |-> (row_bank != col_bank));
  a_no_issue_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_o |-> !row_cmd_i.valid && !col_cmd_i.valid);
  a_hold_after_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_req_i |=> hold_o);
  a_timing_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !copy |=> $stable(timing_q));
  a_geometry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (CFG.num_bank_groups * CFG.banks_per_group) == NUM_BANKS);
`endif

endmodule
