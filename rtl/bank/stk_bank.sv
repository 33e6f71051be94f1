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
    input  logic                     commit_allow_i,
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

  typedef enum logic [1:0] {
    PWR_ACTIVE = 2'd0,
    PWR_DOWN   = 2'd1,
    PWR_SELF   = 2'd2
  } power_e;

  // ---- State -------------------------------------------------------------------
  // The stored timers leave out the commands of the previous cycle, which
  // are registered with their spacings and folded in one cycle later. This
  // keeps the issued commands off every adder and comparator.

  stk_timing_t                  timing_q;
  stk_spacing_t                 spacing_q;
  logic                         pending_q;
  power_e                       power_q;
  logic         [NUM_BANKS-1:0] open_q;
  logic         [    ROW_W-1:0] row_q        [NUM_BANKS];
  stk_row_cmd_t                 last_row_q;
  stk_col_cmd_t                 last_col_q;
  stk_timer_t                   auto_wait_q;
  stk_timer_t                   auto_wait_d;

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

  // ---- Spacings of the issued commands -----------------------------------------

  stk_row_spacing_t row_spacing;
  stk_row_spacing_t last_row_spacing_q;
  stk_col_spacing_t col_spacing;
  stk_col_spacing_t last_col_spacing_q;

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

  // ---- Bypass into the stored timers -------------------------------------------

  stk_row_spacing_t row_last;
  stk_col_spacing_t col_last;

  assign row_last = last_row_spacing_q;
  assign col_last = last_col_spacing_q;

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

      precharge_bypass[b] = '0;
      if ((last_pre && row_here) || last_prea) begin
        precharge_bypass[b] = row_last.rp;
      end else if (last_refpb) begin
        precharge_bypass[b] = row_here ? row_last.rfc_pb : row_last.rrefd;
      end
      rc_bypass[b]      = act_here ? row_last.rc : '0;
      wait_bypass[b]    = auto_here ? auto_wait_q : '0;
      auto_bypass[b]    = auto_here ? col_last.auto_pre : '0;
      ras_bypass[b]     = act_here ? row_last.ras : '0;
      col_pre_bypass[b] = col_here ? col_last.to_pre : '0;
      rcd_rd_bypass[b]  = act_here ? row_last.rcd_rd : '0;
      rcd_wr_bypass[b]  = act_here ? row_last.rcd_wr : '0;
    end

    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      logic row_same;
      logic col_same;
      row_same = (last_row_group == BG_W'(g));
      col_same = (last_col_group == BG_W'(g));
      group_act_bypass[g] = last_act ? (row_same ? row_last.rrd_l : row_last.rrd_s) : '0;
      group_rd_bypass[g] = last_col_valid ? (col_same ? col_last.rd_same : col_last.rd_other) : '0;
      group_wr_bypass[g] = last_col_valid ? (col_same ? col_last.wr_same : col_last.wr_other) : '0;
    end
  end

  // ---- Timers --------------------------------------------------------------------

  logic                            copy;
  stk_spacing_t                    restart;
  logic            [NUM_BANKS-1:0] bank_drained;
  logic                            chan_drained;
  stk_timer_t                      bank_pre     [ NUM_BANKS];
  stk_bank_view_t                  bank_view    [ NUM_BANKS];
  stk_group_view_t                 group_view   [NUM_GROUPS];
  stk_chan_view_t                  chan_view;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    stk_bank_timers u_timers (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .copy_i            (copy),
        .restart_i         (restart),
        .rc_bypass_i       (rc_bypass[b]),
        .precharge_bypass_i(precharge_bypass[b]),
        .wait_bypass_i     (wait_bypass[b]),
        .auto_bypass_i     (auto_bypass[b]),
        .ras_bypass_i      (ras_bypass[b]),
        .col_pre_bypass_i  (col_pre_bypass[b]),
        .rcd_rd_bypass_i   (rcd_rd_bypass[b]),
        .rcd_wr_bypass_i   (rcd_wr_bypass[b]),
        .pre_o             (bank_pre[b]),
        .drained_o         (bank_drained[b]),
        .view_o            (bank_view[b])
    );
  end

  stk_bank_chan_timers #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_chan_timers (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .copy_i            (copy),
      .restart_i         (restart),
      .group_act_bypass_i(group_act_bypass),
      .group_rd_bypass_i (group_rd_bypass),
      .group_wr_bypass_i (group_wr_bypass),
      .base_bypass_i     (row_last.chan),
      .mod_bypass_i      (row_last.mod),
      .pdx_bypass_i      (row_last.cke),
      .srx_bypass_i      (row_last.srx),
      .act_i             (row_act),
      .act_faw_i         (faw_by_slot[row_slot]),
      .drained_o         (chan_drained),
      .group_view_o      (group_view),
      .chan_view_o       (chan_view)
  );

  // Wait of a hidden PRE placed by the bank's PRE timer, picked by the bank
  // of this cycle's column command
  (* keep *) stk_timer_t pre_wait[NUM_BANKS];

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      pre_wait[b] = stk_after_slot('0, stk_widen(bank_pre[b]) + stk_widen(spacing_q.rp));
    end
    auto_wait_d = pre_wait[col_bank];
  end

  // ---- Commit drain ------------------------------------------------------------
  // The shadow is copied in a held cycle in which every timer has run out by
  // its end, in which and before which nothing was issued, and in which the
  // channel allows it (no refresh owed). The drain flag is registered, so
  // that the wide reduction does not reach the copy select of every timer.
  // Every timer then restarts as if every command had been issued to every
  // bank at slot 0 of the following cycle.

  // Kept as a net, so that synthesis does not fold the late command valids
  // into the wide reduction
  (* keep *)logic drained_d;
  logic drained_q;

  assign drained_d = (&bank_drained) && chan_drained;
  assign copy = pending_q && drained_q && commit_allow_i && !row_cmd_i.valid && !col_cmd_i.valid;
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

  // ---- Previous cycle's commands -----------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_row_q         <= '0;
      last_col_q         <= '0;
      auto_wait_q        <= '0;
      last_row_spacing_q <= '0;
      last_col_spacing_q <= '0;
    end else if (copy) begin
      last_row_q         <= '0;
      last_col_q         <= '0;
      auto_wait_q        <= '0;
      last_row_spacing_q <= '0;
      last_col_spacing_q <= '0;
    end else begin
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

  logic awake;
  logic active;
  logic power_down;
  logic self_refresh;

  // The refresh drain of a commit issues PREA, REFAB, REFPB and PDX while
  // the scheduler is held, so these follow the power state alone.
  assign awake        = (power_q == PWR_ACTIVE);
  assign active       = awake && !pending_q;
  assign power_down   = (power_q == PWR_DOWN);
  assign self_refresh = (power_q == PWR_SELF);

  stk_bank_ready #(
      .NUM_GROUPS(NUM_GROUPS)
  ) u_ready (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bank_view_i   (bank_view),
      .group_view_i  (group_view),
      .chan_view_i   (chan_view),
      .row_cmd_i     (row_cmd_i),
      .col_cmd_i     (col_cmd_i),
      .row_spacing_i (row_spacing),
      .col_spacing_i (col_spacing),
      .auto_wait_i   (auto_wait_d),
      .active_i      (active),
      .awake_i       (awake),
      .power_down_i  (power_down),
      .self_refresh_i(self_refresh),
      .pending_i     (pending_q),
      .open_i        (open_q),
      .ready_now_o   (ready_now_o),
      .ready_next_o  (ready_next_o),
      .chan_now_o    (chan_now_o),
      .chan_next_o   (chan_next_o)
  );

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bank_state_o[b].open = open_q[b];
      bank_state_o[b].row  = row_q[b];
    end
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
  a_drain_only_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_o |-> !col_cmd_i.valid &&
      (!row_cmd_i.valid || (row_cmd_i.op inside {ROW_PREA, ROW_REFAB, ROW_REFPB, ROW_PDX})));
  a_hold_after_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_req_i |=> hold_o);
  a_timing_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !copy |=> $stable(timing_q));
  a_geometry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (CFG.num_bank_groups * CFG.banks_per_group) == NUM_BANKS);
`endif

endmodule
