// ============================================================================
// stk_rfm_chan_fv.sv
// Formal harness: refresh-management counts, hold and requests
// ============================================================================

module stk_rfm_chan_fv
  import stk_pkg::*;
  import stk_rfm_pkg::*;
#(
    parameter  int unsigned NUM_BANKS       = 2,
    parameter  int unsigned ENTRIES         = 2,
    // Largest RAA_MMT and TRACK_THRESHOLD + TRACK_SLACK the environment may
    // set, 0 for the register ranges
    parameter  int unsigned LEVEL_MAX       = 0,
    parameter  int unsigned WINDOW_LOG2_MAX = 15,
    // A channel that obeys the hold, keeps the ACTs of a bank three cycles
    // apart, issues mitigations only as asked and within SERVICE cycles of
    // the request, and leaves the registers alone
    parameter  bit          SERVE           = 1'b0,
    parameter  int unsigned SERVICE         = 3,
    parameter  int unsigned RAA_BOUND       = 2 * SERVICE,
    parameter  int unsigned HOLD_BOUND      = 3 * SERVICE + 2,
    localparam int unsigned BANK_W          = stk_clog2(NUM_BANKS)
) (
    input logic          clk_i,
    input logic          rst_ni,
    input stk_rfm_regs_t regs_i,
    input stk_rfm_obs_t  obs_i
);

  localparam stk_cfg_t CFG = stk_fv_pkg::fv_rfm_cfg(.num_bank_groups(1),
                                                    .banks_per_group(NUM_BANKS),
                                                    .rfm_track_entries(ENTRIES));

  localparam int unsigned IDX_W = stk_clog2(ENTRIES);
  localparam int unsigned RUN_W = 8;

  typedef logic [RAA_W-1:0] count_t;
  typedef logic [PROG_W-1:0] prog_t;
  typedef logic [EST_W-1:0] est_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [IDX_W-1:0] index_t;
  typedef logic [REF_COUNT_W-1:0] ref_count_t;
  typedef logic [RUN_W-1:0] run_t;

  // Same layout as the table word of stk_rfm_track
  typedef struct packed {
    logic  valid;
    row_t  row;
    est_t  est;
    prog_t prog;
  } entry_t;

  typedef entry_t [ENTRIES-1:0] word_t;

  typedef struct packed {
    prog_t  prog;
    index_t index;
    row_t   row;
  } summary_t;

  // ==========================================================================
  // Unit
  // ==========================================================================

  stk_rfm_req_t                            req        [NUM_BANKS];
  logic         [NUM_BANKS-1:0]            hold;
  logic         [NUM_BANKS-1:0][RAA_W-1:0] raa;
  stk_rfm_evt_t                            evt;

  stk_rfm_chan #(
      .CFG(CFG)
  ) dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs_i),
      .obs_i (obs_i),
      .req_o (req),
      .hold_o(hold),
      .raa_o (raa),
      .evt_o (evt)
  );

  // ==========================================================================
  // Observed command
  // ==========================================================================
  // Commands are ignored in the first cycle after reset

  logic                ready_q;
  logic                valid;
  logic                act;
  logic                refab;
  logic                refpb;
  logic                rfm;
  logic                drfm;
  logic                bank_op;
  logic   [BANK_W-1:0] bank;
  row_t                row;
  prog_t               track_level;
  prog_t               hold_level;
  ref_count_t          window_last;
  ref_count_t          window_last_q;
  stk_rfm_regs_t       regs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign valid       = ready_q && obs_i.cmd.valid;
  assign bank        = BANK_W'(obs_i.cmd.bank);
  assign row         = obs_i.cmd.addr[ROW_W-1:0];
  assign act         = valid && (obs_i.cmd.op == ROW_ACT);
  assign refab       = valid && (obs_i.cmd.op == ROW_REFAB);
  assign refpb       = valid && (obs_i.cmd.op == ROW_REFPB);
  assign rfm         = valid && (obs_i.cmd.op == ROW_RFM);
  assign drfm        = valid && (obs_i.cmd.op == ROW_DRFM);
  assign bank_op     = obs_i.cmd.op inside {ROW_ACT, ROW_REFPB, ROW_RFM, ROW_DRFM};

  assign track_level = prog_t'(regs_i.threshold);
  assign hold_level  = prog_t'(regs_i.threshold) + prog_t'(regs_i.slack);
  assign window_last = ref_count_t'((32'(1) << regs_i.window_log2) - 1);
  assign window_last_q = ref_count_t'((32'(1) << regs_q.window_log2) - 1);

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // ---- Table rules -------------------------------------------------------------

  function automatic word_t table_act(input word_t word, input row_t act_row);
    word_t  result;
    logic   hit;
    logic   found_free;
    index_t hit_index;
    index_t free_index;
    index_t evict_index;
    result      = word;
    hit         = 1'b0;
    found_free  = 1'b0;
    hit_index   = '0;
    free_index  = '0;
    evict_index = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (word[i].valid && (word[i].row == act_row)) begin
        hit       = 1'b1;
        hit_index = index_t'(i);
      end
    end
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (!word[i].valid) begin
        found_free = 1'b1;
        free_index = index_t'(i);
      end
    end
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (word[i].est <= word[evict_index].est) begin
        evict_index = index_t'(i);
      end
    end
    if (hit) begin
      result[hit_index].est  = (word[hit_index].est == EST_MAX) ? EST_MAX : word[hit_index].est + 1'b1;
      result[hit_index].prog = (word[hit_index].prog == PROG_MAX) ? PROG_MAX : word[hit_index].prog + 1'b1;
    end else if (found_free) begin
      result[free_index] = '{valid: 1'b1, row: act_row, est: est_t'(1), prog: prog_t'(1)};
    end else begin
      result[evict_index].row  = act_row;
      result[evict_index].est  = (word[evict_index].est == EST_MAX) ? EST_MAX
                               : word[evict_index].est + 1'b1;
      result[evict_index].prog = prog_t'(1);
    end
    return result;
  endfunction

  function automatic word_t table_drfm(input word_t word, input row_t drfm_row);
    word_t result;
    result = word;
    for (int i = 0; i < ENTRIES; i++) begin
      if (word[i].valid && (word[i].row == drfm_row)) begin
        result[i].prog = '0;
      end
    end
    return result;
  endfunction

  // Largest progress, and the lowest-numbered entry that holds it. With no
  // progress at all the index and row are those of entry 0, as in the unit.
  function automatic summary_t table_summary(input word_t word);
    summary_t result;
    result     = '0;
    result.row = word[0].row;
    for (int i = 0; i < ENTRIES; i++) begin
      if (word[i].valid && (word[i].prog > result.prog)) begin
        result.prog  = word[i].prog;
        result.index = index_t'(i);
        result.row   = word[i].row;
      end
    end
    return result;
  endfunction

  function automatic logic table_well_formed(input word_t word);
    for (int i = 0; i < ENTRIES; i++) begin
      if (!word[i].valid && (word[i] != '0)) begin
        return 1'b0;
      end
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (word[i].valid && word[j].valid && (word[i].row == word[j].row)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // ---- Per bank ------------------------------------------------------------------
  // raa_q and table_q hold RAA(t-1) and the table after the commands up to
  // t-1. raa_next and table_next include the command of cycle t.

  count_t       raa_q        [NUM_BANKS];
  count_t       raa_next     [NUM_BANKS];
  word_t        table_q      [NUM_BANKS];
  word_t        table_next   [NUM_BANKS];
  ref_count_t   ref_count_q  [NUM_BANKS];
  ref_count_t   ref_next     [NUM_BANKS];
  summary_t     summary_prev [NUM_BANKS];
  stk_rfm_req_t cand         [NUM_BANKS];
  stk_rfm_req_t req_next     [NUM_BANKS];
  logic         [NUM_BANKS-1:0] mine;
  logic         [NUM_BANKS-1:0] refresh;
  logic         [NUM_BANKS-1:0] clear;
  logic         [NUM_BANKS-1:0] named;
  logic         [NUM_BANKS-1:0] keep;
  logic         [NUM_BANKS-1:0] hold_next;
  logic         [NUM_BANKS-1:0] rfm_cause;
  logic         [NUM_BANKS-1:0] drfm_cause;
  word_t        unit_mem     [NUM_BANKS];

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      ref_count_t start;

      mine[b]    = (bank == BANK_W'(b));
      refresh[b] = refab || (refpb && mine[b]);

      // ---- RAA count
      raa_next[b] = raa_q[b];
      if (act && mine[b]) begin
        raa_next[b] = (raa_q[b] == RAA_MAX) ? RAA_MAX : raa_q[b] + 1'b1;
      end else if (refresh[b]) begin
        raa_next[b] = (raa_q[b] > regs_i.raa_ref_dec) ? raa_q[b] - regs_i.raa_ref_dec : '0;
      end else if (rfm && mine[b]) begin
        raa_next[b] = (raa_q[b] > regs_i.raa_rfm_dec) ? raa_q[b] - regs_i.raa_rfm_dec : '0;
      end

      // ---- Window and table
      start         = regs_i.window_restart ? '0 : ref_count_q[b];
      clear[b]      = regs_i.window_restart || (refresh[b] && (start == window_last));
      ref_next[b]   = start;
      if (refresh[b]) begin
        ref_next[b] = (start == window_last) ? '0 : start + 1'b1;
      end
      table_next[b] = clear[b] ? '0 : table_q[b];
      if (act && mine[b]) begin
        table_next[b] = table_act(table_next[b], row);
      end else if (drfm && mine[b]) begin
        table_next[b] = table_drfm(table_next[b], row);
      end
      summary_prev[b] = table_summary(table_q[b]);

      // ---- Candidate, the first rule that applies
      rfm_cause[b]  = (raa_next[b] >= regs_i.raa_imt);
      drfm_cause[b] = regs_i.enable && (summary_prev[b].prog >= track_level);
      cand[b]       = '0;
      if (drfm && mine[b]) begin
        cand[b].kind = RFM_REQ_NONE;
      end else if (raa_next[b] >= regs_i.raa_mmt) begin
        cand[b].kind = RFM_REQ_RFM;
      end else if (regs_i.enable && (summary_prev[b].prog >= hold_level)) begin
        cand[b].kind = RFM_REQ_DRFM;
        cand[b].row  = summary_prev[b].row;
      end else if (rfm_cause[b]) begin
        cand[b].kind = RFM_REQ_RFM;
      end else if (drfm_cause[b]) begin
        cand[b].kind = RFM_REQ_DRFM;
        cand[b].row  = summary_prev[b].row;
      end

      // ---- Shown request and hold of the next cycle
      named[b] = mine[b] && (((req[b].kind == RFM_REQ_RFM) && rfm) ||
                             ((req[b].kind == RFM_REQ_DRFM) && drfm && (req[b].row == row)));
      keep[b] = (req[b].kind != RFM_REQ_NONE) && !named[b] &&
                !((req[b].kind == RFM_REQ_DRFM) && !regs_i.enable);
      req_next[b] = keep[b] ? req[b] : cand[b];
      hold_next[b] = (raa_next[b] >= regs_i.raa_mmt) ||
                     (regs_i.enable && (summary_prev[b].prog >= hold_level));
    end
  end

  // ---- State of the model and of the checks ------------------------------------------

  stk_rfm_req_t req_expect_q    [NUM_BANKS];
  stk_rfm_req_t req_prev_q      [NUM_BANKS];
  row_t         cause_row_q     [NUM_BANKS];
  logic         [NUM_BANKS-1:0] hold_expect_q;
  logic         [NUM_BANKS-1:0] keep_q;
  logic         [NUM_BANKS-1:0] rfm_cause_q;
  logic         [NUM_BANKS-1:0] drfm_cause_q;
  logic         [NUM_BANKS-1:0] drfm_mine_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        raa_q[b]        <= '0;
        table_q[b]      <= '0;
        ref_count_q[b]  <= '0;
        req_expect_q[b] <= '0;
        req_prev_q[b]   <= '0;
        cause_row_q[b]  <= '0;
      end
      hold_expect_q <= '0;
      keep_q        <= '0;
      rfm_cause_q   <= '0;
      drfm_cause_q  <= '0;
      drfm_mine_q   <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        raa_q[b]        <= raa_next[b];
        table_q[b]      <= table_next[b];
        ref_count_q[b]  <= ref_next[b];
        req_expect_q[b] <= req_next[b];
        req_prev_q[b]   <= req[b];
        cause_row_q[b]  <= summary_prev[b].row;
      end
      hold_expect_q <= hold_next;
      keep_q        <= keep;
      rfm_cause_q   <= rfm_cause;
      drfm_cause_q  <= drfm_cause;
      drfm_mine_q   <= drfm ? mine : '0;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic [NUM_BANKS-1:0] hold_prev_q;
  logic [NUM_BANKS-1:0] act_prev_q;
  logic [NUM_BANKS-1:0] act_prev2_q;
  logic [NUM_BANKS-1:0] named_prev_q;
  run_t                 age_q       [NUM_BANKS];
  run_t                 age         [NUM_BANKS];

  // Registers as they stood in the last cycle, for the rules on changes
  always_ff @(posedge clk_i) begin
    regs_q <= regs_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_prev_q  <= '0;
      act_prev_q   <= '0;
      act_prev2_q  <= '0;
      named_prev_q <= '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        age_q[b] <= '0;
      end
    end else begin
      hold_prev_q  <= hold;
      act_prev_q   <= act ? mine : '0;
      act_prev2_q  <= act_prev_q;
      named_prev_q <= named;
      for (int b = 0; b < NUM_BANKS; b++) begin
        age_q[b] <= age[b];
      end
    end
  end

  // Cycles for which the shown request has stood before this one
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      age[b] = '0;
      if ((req[b] == req_prev_q[b]) && (req_prev_q[b].kind != RFM_REQ_NONE) && !named_prev_q[b]) begin
        age[b] = (age_q[b] == '1) ? age_q[b] : age_q[b] + 1'b1;
      end
    end
  end

  logic [8:0] env_legal;

  always_comb begin
    // Register values the register slave accepts
    env_legal[0] = (regs_i.raa_imt != '0) && (regs_i.raa_imt <= regs_i.raa_mmt) &&
                   (regs_i.raa_mmt <= RAA_STACK_LIMIT) && (regs_i.raa_rfm_dec != '0) &&
                   (regs_i.threshold != '0) && (regs_i.threshold_slack == hold_level) &&
                   (32'(regs_i.window_log2) <= CFG.row_bits);
    // TRACK_WINDOW is written only with ENABLE clear, and restarts the windows
    env_legal[1] = (!regs_i.window_restart || !regs_i.enable) &&
                   (!ready_q || regs_i.window_restart || (regs_i.window_log2 == regs_q.window_log2));
    // Bank commands name a bank of the channel
    env_legal[2] = !obs_i.cmd.valid || !bank_op ||
                   ((obs_i.cmd.bank_group == '0) && (32'(obs_i.cmd.bank) < NUM_BANKS));
    // Small levels and windows reach a hold and a clear within the depth
    env_legal[3] = ((LEVEL_MAX == 0) || ((32'(regs_i.raa_mmt) <= LEVEL_MAX) &&
                                         (32'(hold_level) <= LEVEL_MAX))) &&
                   (32'(regs_i.window_log2) <= WINDOW_LOG2_MAX);

    env_legal[4] = 1'b1;
    env_legal[5] = 1'b1;
    env_legal[6] = 1'b1;
    env_legal[7] = 1'b1;
    env_legal[8] = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      // No ACT after a held cycle, and ACTs of a bank three cycles apart
      env_legal[4] = env_legal[4] && !(act && mine[b] && hold_prev_q[b]);
      env_legal[5] = env_legal[5] && !(act && mine[b] && (act_prev_q[b] || act_prev2_q[b]));
      // Mitigations are issued as the unit asks for them, and in time
      env_legal[6] = env_legal[6] && !((rfm || drfm) && mine[b] && !named[b]);
      env_legal[7] = env_legal[7] &&
                     ((req[b].kind == RFM_REQ_NONE) || (32'(age[b]) < SERVICE - 1) || named[b]);
    end
    env_legal[8] = !ready_q || ((regs_i == regs_q) && !regs_i.window_restart);
    if (!SERVE) begin
      env_legal[8:4] = '1;
    end
  end

  stk_fv_env #(
      .WIDTH($bits(env_legal))
  ) u_env (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .legal_i(env_legal)
  );

  // ==========================================================================
  // Properties
  // ==========================================================================

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    stk_rfm_req_t shown;
    stk_rfm_req_t shown_prev;
    stk_rfm_req_t expected;
    run_t         raa_run_q;
    run_t         hold_run_q;

    assign shown      = req[b];
    assign shown_prev = req_prev_q[b];
    assign expected   = req_expect_q[b];

    // ---- Counts ----------------------------------------------------------------
    // Every ACT, refresh and RFM counts once, with the floor and saturation
    a_raa_count :
    assert property (@(posedge clk_i) !rst_ni || (raa[b] == raa_q[b]));

    // ---- Hold ------------------------------------------------------------------
    a_hold :
    assert property (@(posedge clk_i) !rst_ni || (hold[b] == hold_expect_q[b]));

    // ---- Requests --------------------------------------------------------------
    a_request_stable :
    assert property (@(posedge clk_i) !rst_ni || !keep_q[b] || (shown == shown_prev));
    a_held_shows_request :
    assert property (@(posedge clk_i) !rst_ni || !hold[b] || drfm_mine_q[b] ||
                     (shown.kind != RFM_REQ_NONE));
    a_rfm_cause :
    assert property (@(posedge clk_i) !rst_ni || keep_q[b] || (shown.kind != RFM_REQ_RFM) ||
                     rfm_cause_q[b]);
    a_drfm_cause :
    assert property (@(posedge clk_i) !rst_ni || keep_q[b] || (shown.kind != RFM_REQ_DRFM) ||
                     (drfm_cause_q[b] && (shown.row == cause_row_q[b])));
    a_request_form :
    assert property (@(posedge clk_i) !rst_ni ||
                     ((shown.kind inside {RFM_REQ_NONE, RFM_REQ_RFM, RFM_REQ_DRFM}) &&
                      ((shown.kind == RFM_REQ_DRFM) || (shown.row == '0))));
    a_request :
    assert property (@(posedge clk_i) !rst_ni || (shown == expected));

    // ---- Progress --------------------------------------------------------------
    // Cycles in a row with RAA at or above RAA_MMT, and with the hold shown

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        raa_run_q  <= '0;
        hold_run_q <= '0;
      end else begin
        raa_run_q  <= !(raa_next[b] >= regs_i.raa_mmt) ? '0 : (raa_run_q == '1) ? raa_run_q : raa_run_q + 1'b1;
        hold_run_q <= !hold[b] ? '0 : (hold_run_q == '1) ? hold_run_q : hold_run_q + 1'b1;
      end
    end

    if (SERVE) begin : g_progress
      a_raa_released :
      assert property (@(posedge clk_i) !rst_ni || (32'(raa_run_q) <= RAA_BOUND));
      a_hold_released :
      assert property (@(posedge clk_i) !rst_ni || (32'(hold_run_q) <= HOLD_BOUND));

      // ---- Strengthening invariants of the count bound
      // A count at RAA_MMT takes no further ACT, and the request shown in a
      // run of counts at RAA_MMT leaves cycles enough for the RFM: a DRFM
      // request older than the run, the cycle after its DRFM, or an RFM
      // request.
      h_age :
      assert property (@(posedge clk_i) !rst_ni || (32'(age_q[b]) < SERVICE));
      h_raa_level :
      assert property (@(posedge clk_i) !rst_ni || !ready_q || (raa_q[b] <= regs_i.raa_mmt));
      h_raa_no_act :
      assert property (@(posedge clk_i) !rst_ni || !ready_q || (raa_q[b] < regs_i.raa_mmt) ||
                       act_prev_q[b] || hold_prev_q[b]);
      h_raa_run :
      assert property (@(posedge clk_i) !rst_ni || !ready_q ||
                       ((raa_run_q != '0) == (raa_q[b] >= regs_i.raa_mmt)));
      h_drfm_enabled :
      assert property (@(posedge clk_i) !rst_ni || !ready_q || regs_i.enable ||
                       (shown.kind != RFM_REQ_DRFM));
      h_raa_budget :
      assert property (@(posedge clk_i) !rst_ni || (raa_run_q == '0) ||
                       ((shown.kind == RFM_REQ_RFM) && (32'(raa_run_q) <= SERVICE + 1 + 32'(age[b]))) ||
                       ((shown.kind == RFM_REQ_DRFM) && (raa_run_q <= age[b])) ||
                       ((shown.kind == RFM_REQ_NONE) && (32'(raa_run_q) <= SERVICE) && drfm_mine_q[b]));

      // ---- Strengthening invariants of the hold bound
      // remaining is the most cycles the hold can still last from this one:
      // the wait for the shown request, then the cycle after a DRFM, an RFM
      // for the count and a DRFM for the table as still needed, and the two
      // cycles by which the table part of the hold trails a DRFM. Only one
      // entry can be at the hold level, so one DRFM of the summary row ends
      // the table part.
      logic        count_need;
      logic        table_need;
      logic        top_row;
      logic        one_held;
      int unsigned wait_left;
      int unsigned remaining;

      always_comb begin
        count_need = (raa_q[b] >= regs_i.raa_mmt);
        table_need = regs_i.enable && (summary_prev[b].prog >= hold_level);
        top_row    = (shown.row == summary_prev[b].row);
        wait_left  = SERVICE - 1 - 32'(age[b]);
        one_held   = 1'b1;
        for (int i = 0; i < ENTRIES; i++) begin
          for (int j = i + 1; j < ENTRIES; j++) begin
            if ((table_q[b][i].prog >= hold_level) && (table_q[b][j].prog >= hold_level)) begin
              one_held = 1'b0;
            end
          end
        end
        if (!count_need && !table_need) begin
          remaining = 1;
        end else if (shown.kind == RFM_REQ_RFM) begin
          remaining = wait_left + (table_need ? SERVICE + 2 : 1);
        end else if (shown.kind == RFM_REQ_DRFM) begin
          if (table_need && !top_row) begin
            remaining = wait_left + (count_need ? 2 * SERVICE + 3 : SERVICE + 3);
          end else begin
            remaining = wait_left + (count_need ? SERVICE + 2 : 2);
          end
        end else begin
          remaining = (count_need && table_need) ? 2 * SERVICE + 2 : count_need ? SERVICE + 1 : SERVICE + 2;
        end
      end

      h_hold_budget :
      assert property (@(posedge clk_i) !rst_ni || !ready_q || !hold[b] ||
                       (32'(hold_run_q) + remaining <= HOLD_BOUND));
      h_one_held :
      assert property (@(posedge clk_i) !rst_ni || !regs_i.enable || one_held);
      h_table_no_act :
      assert property (@(posedge clk_i) !rst_ni || !ready_q || !table_need || act_prev_q[b] ||
                       act_prev2_q[b] || hold_prev_q[b]);
      h_none_after_drfm :
      assert property (@(posedge clk_i) !rst_ni || !drfm_mine_q[b] || (shown.kind == RFM_REQ_NONE));

      // ---- Reachability
      // A count run that waits for a DRFM request first, one as long as its
      // bound, a hold longer than any count run, and the end of a count run
      c_raa_run_drfm_first :
      cover property (@(posedge clk_i) rst_ni && (32'(raa_run_q) == SERVICE + 1));
      c_raa_run_bound :
      cover property (@(posedge clk_i) rst_ni && (32'(raa_run_q) == RAA_BOUND));
      c_hold_past_count :
      cover property (@(posedge clk_i) rst_ni && (32'(hold_run_q) == RAA_BOUND + 1));
      c_raa_released :
      cover property (@(posedge clk_i) rst_ni && (raa_run_q != '0) && (raa_next[b] < regs_i.raa_mmt));
    end

    // ---- Strengthening invariants --------------------------------------------------
    // The unit's ready flag, refresh counts and table state equal the model's,
    // so that an induction step starts from a reachable table. A bank with an
    // update in flight holds the table before that update.

    word_t    stored;
    summary_t unit_summary;
    logic     in_flight;

    assign unit_mem[b]  = word_t'(dut.u_track.u_table.g_flop.mem[b]);
    assign stored       = dut.u_track.table_valid_q[b] ? unit_mem[b] : '0;
    assign in_flight    = dut.u_track.upd_valid_q && (dut.u_track.upd_bank_q == BANK_W'(b));
    assign unit_summary = dut.u_track.summary_q[b];

    h_ref_count :
    assert property (@(posedge clk_i) !rst_ni || (dut.u_track.g_bank[b].ref_count_q == ref_count_q[b]));
    h_ref_range :
    assert property (@(posedge clk_i) !rst_ni ||
                     (ready_q ? (ref_count_q[b] <= window_last_q) : (ref_count_q[b] == '0)));
    h_table :
    assert property (@(posedge clk_i) !rst_ni ||
                     (in_flight ? (dut.u_track.wr_word == table_q[b]) : (stored == table_q[b])));
    h_summary :
    assert property (@(posedge clk_i) !rst_ni || in_flight ||
                     (unit_summary == table_summary(table_q[b])));
    h_summary_before :
    assert property (@(posedge clk_i) !rst_ni || !in_flight ||
                     (unit_summary == table_summary(dut.u_track.word)));
    h_well_formed :
    assert property (@(posedge clk_i) !rst_ni || table_well_formed(table_q[b]));
    h_empty :
    assert property (@(posedge clk_i) !rst_ni || dut.u_track.table_valid_q[b] || in_flight ||
                     (table_q[b] == '0));
  end

  // ---- Strengthening invariants of the update stage ----------------------------------

  logic              table_cmd_q;
  logic              upd_drfm_q;
  logic [BANK_W-1:0] upd_bank_q;
  row_t              upd_row_q;
  word_t             read_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_cmd_q <= 1'b0;
      upd_drfm_q  <= 1'b0;
      upd_bank_q  <= '0;
      upd_row_q   <= '0;
    end else begin
      table_cmd_q <= act || drfm;
      upd_drfm_q  <= drfm;
      upd_bank_q  <= bank;
      upd_row_q   <= row;
    end
  end

  assign read_word = dut.u_track.fwd_q ? dut.u_track.fwd_word_q : dut.u_track.ram_word;

  h_ready :
  assert property (@(posedge clk_i) !rst_ni || (dut.ready_q == ready_q));
  h_update :
  assert property (@(posedge clk_i) !rst_ni || (dut.u_track.upd_valid_q == table_cmd_q));
  h_update_command :
  assert property (@(posedge clk_i) !rst_ni || !table_cmd_q ||
                   ((dut.u_track.upd_drfm_q == upd_drfm_q) && (dut.u_track.upd_bank_q == upd_bank_q) &&
                    (dut.u_track.upd_row_q == upd_row_q)));
  h_read :
  assert property (@(posedge clk_i) !rst_ni || !table_cmd_q ||
                   !dut.u_track.table_valid_q[upd_bank_q] ||
                   (read_word ==
                    unit_mem[upd_bank_q]));

  // ==========================================================================
  // Reachability
  // ==========================================================================

  // The free harness only
  if (!SERVE) begin : g_cover
    c_act_every_cycle :
    cover property (@(posedge clk_i) rst_ni && act && act_prev_q[bank] && act_prev2_q[bank]);
    c_act_both_banks :
    cover property (@(posedge clk_i) rst_ni && act && (act_prev_q != '0) && !act_prev_q[bank]);
    c_raa_floor :
    cover property (@(posedge clk_i) rst_ni && rfm && (raa_q[bank] != '0) && (raa_next[bank] == '0));
    c_held_by_count :
    cover property (@(posedge clk_i) rst_ni && hold[0] && (raa_q[0] >= regs_q.raa_mmt));
    c_held_by_table :
    cover property (@(posedge clk_i) rst_ni && hold[0] && (raa_q[0] < regs_q.raa_mmt));
    c_drfm_request :
    cover property (@(posedge clk_i) rst_ni && (req[1].kind == RFM_REQ_DRFM) && named[1]);
    c_evict :
    cover property (@(posedge clk_i) rst_ni && table_q[0][ENTRIES-1].valid && act && mine[0] &&
                    (table_next[0][0].row != table_q[0][0].row) && (table_next[0][0].prog == prog_t'(1)));
    c_window_clear :
    cover property (@(posedge clk_i) rst_ni && clear[0] && !regs_i.window_restart && (table_q[0] != '0));
    c_restart :
    cover property (@(posedge clk_i) rst_ni && regs_i.window_restart && (table_q[1] != '0));
    c_disabled_held :
    cover property (@(posedge clk_i) rst_ni && !regs_q.enable && hold[1]);
    c_released :
    cover property (@(posedge clk_i) rst_ni && hold_prev_q[0] && !hold[0] && (raa_q[0] != '0));
  end

endmodule
