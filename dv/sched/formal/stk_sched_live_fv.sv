// ============================================================================
// stk_sched_live_fv.sv
// Formal harness: bounded wait of every scheduler entry
// ============================================================================

module stk_sched_live_fv
  import stk_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 3,
    parameter int unsigned RMW_SLOTS   = 1,
    parameter int unsigned RSP_CREDITS = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enq_valid_i,
    input logic enq_write_i,
    input logic enq_partial_i,
    input logic enq_scrub_i,
    input logic enq_lc_i,
    input logic enq_bank_i,
    input logic enq_row_i,
    input logic enq_column_i,
    input logic rmw_done_valid_i,
    input logic [stk_clog2(QUEUE_DEPTH)-1:0] rmw_done_entry_i,
    input logic rmw_done_skip_i,
    input logic wbuf_free_valid_i,
    input logic [stk_clog2(QUEUE_DEPTH)-1:0] wbuf_free_entry_i,
    input logic track_i
);

  localparam stk_cfg_t CFG = stk_fv_pkg::fv_cfg(.queue_depth(QUEUE_DEPTH),
                                                .chan_rsp_depth(RSP_CREDITS),
                                                .rmw_depth(RMW_SLOTS));

  localparam int unsigned DEPTH = QUEUE_DEPTH;
  localparam int unsigned IDX_W = stk_clog2(DEPTH);
  localparam int unsigned MODEL_BANKS = 2;

  // ---- Policy and timing ------------------------------------------------------

  localparam stk_sched_cfg_t POLICY = '{
      age_cap_lc   : 12'd2,
      age_cap_rd   : 12'd4,
      age_cap_wr   : 12'd6,
      wr_high      : 7'd3,
      wr_low       : 7'd1,
      wr_min_batch : 7'd2,
      lc_wait      : 12'd3,
      lc_pass_max  : 4'd1
  };

  localparam int unsigned T_FAW = 8;
  localparam int unsigned RL = 2;
  localparam int unsigned RETURN_DELAY = 2;

  // ---- Bound ------------------------------------------------------------------
  // Channel Scheduler datasheet, section 8.4, with every command ready
  // (G = R = D = 0) and M = RL + RETURN_DELAY + 1.

  // AGE_CAP_WR is the largest cap
  localparam int unsigned CAP_MAX = int'(POLICY.age_cap_wr);
  localparam int unsigned PASS_MAX = int'(POLICY.lc_pass_max);
  localparam int unsigned TERM_F = (T_FAW + 2) / 4;
  localparam int unsigned TERM_M = RL + RETURN_DELAY + 1;
  localparam int unsigned SERVICE = (PASS_MAX + 1) + TERM_F + TERM_M + 3;
  localparam int unsigned WAIT_BOUND = CAP_MAX + 3 + DEPTH * SERVICE;
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2);
  localparam logic [AGE_CAP_W-1:0] WAIT_MAX = '1;

  // ---- Reservation limits at two entries -----------------------------------------
  // A reservation lasts at most RESV_LIMIT cycles, one more than S, because a
  // reserved RMW read can wait for the old-data slot of the other entry.
  // After RESV_FRESH cycles every other pending entry is newer than the
  // reservation. The reserved entry has waited at most RESV_LOAD cycles when
  // the reservation starts.

  localparam int unsigned RESV_LIMIT = SERVICE + 1;
  localparam int unsigned RESV_FRESH = SERVICE;
  localparam int unsigned RESV_LOAD = CAP_MAX + 2 + SERVICE;

  typedef enum logic [1:0] {
    SH_READ  = 2'd0,
    SH_WRITE = 2'd1,
    SH_RMW   = 2'd2
  } sh_kind_e;

  // ==========================================================================
  // Scheduler
  // ==========================================================================

  stk_chan_req_t                       enq_req;
  stk_bank_state_t                     bank_state      [  NUM_BANKS];
  stk_bank_ready_t                     ready_all       [  NUM_BANKS];
  stk_chan_ready_t                     chan_ready;
  stk_ref_req_t                        ref_req;
  stk_rmw_done_t                       rmw_done;
  stk_entry_evt_t                      wbuf_free;
  stk_rmw_evt_t                        rmw_free;
  logic                                credit_return;

  logic                                enq_ready;
  logic            [      ENTRY_W-1:0] enq_entry;
  stk_row_cmd_t                        row_cmd;
  stk_col_cmd_t                        col_cmd;
  stk_wr_issue_t                       wr_issue;
  logic                                rd_return_valid;
  stk_rd_tag_t                         rd_return_tag;
  logic                                idle;
  logic                                busy;
  logic            [    NUM_BANKS-1:0] bank_pending;
  logic            [ENTRY_COUNT_W-1:0] tenant_count    [NUM_TENANTS];
  logic            [ENTRY_COUNT_W-1:0] free_count;

  always_comb begin
    enq_req           = '0;
    enq_req.write     = enq_write_i;
    enq_req.partial   = enq_write_i && enq_partial_i;
    enq_req.scrub     = enq_write_i && enq_partial_i && enq_scrub_i;
    enq_req.lc        = enq_lc_i;
    enq_req.bank[0]   = enq_bank_i;
    enq_req.row[0]    = enq_row_i;
    enq_req.column[0] = enq_column_i;
  end

  always_comb begin
    ready_all  = '{default: '0};
    chan_ready = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      ready_all[b].act.ok   = 1'b1;
      ready_all[b].pre.ok   = 1'b1;
      ready_all[b].rd.ok    = 1'b1;
      ready_all[b].wr.ok    = 1'b1;
      ready_all[b].refpb.ok = 1'b1;
    end
    chan_ready.prea.ok  = 1'b1;
    chan_ready.refab.ok = 1'b1;
    ref_req             = '0;
  end

  stk_sched #(
      .CFG  (CFG),
      .req_t(stk_chan_req_t),
      .tag_t(stk_rd_tag_t)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (1'b1),
      .hold_i             (1'b0),
      .enq_valid_i        (enq_valid_i),
      .enq_req_i          (enq_req),
      .enq_ready_o        (enq_ready),
      .enq_entry_o        (enq_entry),
      .bank_state_i       (bank_state),
      .ready_now_i        (ready_all),
      .ready_next_i       (ready_all),
      .chan_now_i         (chan_ready),
      .chan_next_i        (chan_ready),
      .ref_req_i          (ref_req),
      .close_i            ('0),
      .row_cmd_o          (row_cmd),
      .col_cmd_o          (col_cmd),
      .idle_close_i       (8'd0),
      .rl_i               (6'(RL)),
      .sched_cfg_i        (POLICY),
      .t_faw_i            (8'(T_FAW)),
      .rsp_credit_return_i(credit_return),
      .rmw_free_i         (rmw_free),
      .wbuf_free_i        (wbuf_free),
      .wr_issue_o         (wr_issue),
      .rmw_done_i         (rmw_done),
      .rd_return_valid_o  (rd_return_valid),
      .rd_return_tag_o    (rd_return_tag),
      .idle_o             (idle),
      .busy_o             (busy),
      .bank_pending_o     (bank_pending),
      .tenant_count_o     (tenant_count),
      .free_count_o       (free_count)
  );

  // ==========================================================================
  // Entry shadow
  // ==========================================================================

  logic     [DEPTH-1:0] sh_pend_q;
  logic     [DEPTH-1:0] sh_held_q;
  logic     [DEPTH-1:0] sh_rmw_read_q;
  logic     [DEPTH-1:0] sh_merged_q;
  logic     [DEPTH-1:0] sh_scrub_q;
  sh_kind_e             sh_kind_q     [DEPTH];
  logic     [      1:0] sh_reads_q;

  logic                 enq_fire;
  logic     [IDX_W-1:0] enq_index;
  sh_kind_e             enq_kind;
  logic                 col_fire;
  logic     [IDX_W-1:0] col_index;
  logic                 col_rd;
  logic                 col_final;
  logic                 skip;

  assign enq_fire  = enq_valid_i && enq_ready;
  assign enq_index = enq_entry[IDX_W-1:0];
  assign enq_kind  = !enq_req.write ? SH_READ : (enq_req.partial ? SH_RMW : SH_WRITE);
  assign col_fire  = col_cmd.valid;
  assign col_index = dut.col_index;
  assign col_rd    = (col_cmd.op == COL_RD) || (col_cmd.op == COL_RDA);
  assign col_final = col_fire && (!col_rd || (sh_kind_q[col_index] == SH_READ));
  assign skip      = rmw_done_valid_i && rmw_done_skip_i;

  always_comb begin
    rmw_done        = '0;
    rmw_done.valid  = rmw_done_valid_i;
    rmw_done.entry  = ENTRY_W'(rmw_done_entry_i);
    rmw_done.skip   = rmw_done_skip_i;
    wbuf_free       = '0;
    wbuf_free.valid = wbuf_free_valid_i;
    wbuf_free.entry = ENTRY_W'(wbuf_free_entry_i);
  end

  // stk_rmw frees the old-data slot with the write-buffer line, or at a skip
  always_comb begin
    rmw_free       = '0;
    rmw_free.valid = (wbuf_free_valid_i && (sh_kind_q[wbuf_free_entry_i] == SH_RMW)) || skip;
    rmw_free.slot  = dut.rmw_slot_q[skip?rmw_done_entry_i : wbuf_free_entry_i];
  end

  // a response credit comes back in the cycle after its read
  assign credit_return = (sh_reads_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_pend_q     <= '0;
      sh_held_q     <= '0;
      sh_rmw_read_q <= '0;
      sh_merged_q   <= '0;
      sh_scrub_q    <= '0;
      sh_reads_q    <= '0;
      for (int unsigned e = 0; e < DEPTH; e++) begin
        sh_kind_q[e] <= SH_READ;
      end
    end else begin
      sh_reads_q <= sh_reads_q + 2'(col_fire && col_rd && (sh_kind_q[col_index] == SH_READ)) -
          2'(credit_return);
      if (col_final) begin
        sh_pend_q[col_index] <= 1'b0;
        if (sh_kind_q[col_index] == SH_READ) begin
          sh_held_q[col_index] <= 1'b0;
        end
      end
      if (col_fire && col_rd && (sh_kind_q[col_index] == SH_RMW)) begin
        sh_rmw_read_q[col_index] <= 1'b1;
      end
      if (rmw_done_valid_i) begin
        sh_merged_q[rmw_done_entry_i] <= 1'b1;
      end
      if (skip) begin
        sh_pend_q[rmw_done_entry_i] <= 1'b0;
        sh_held_q[rmw_done_entry_i] <= 1'b0;
      end
      if (wbuf_free_valid_i) begin
        sh_held_q[wbuf_free_entry_i] <= 1'b0;
      end
      if (enq_fire) begin
        sh_pend_q[enq_index]     <= 1'b1;
        sh_held_q[enq_index]     <= 1'b1;
        sh_rmw_read_q[enq_index] <= 1'b0;
        sh_merged_q[enq_index]   <= 1'b0;
        sh_scrub_q[enq_index]    <= enq_req.scrub;
        sh_kind_q[enq_index]     <= enq_kind;
      end
    end
  end

  // ==========================================================================
  // Bank model
  // ==========================================================================
  // Banks 0 and 1 follow the issued commands. The others stay closed, and
  // a_model_row_bank and a_model_col_bank check that no command reaches them.

  logic [MODEL_BANKS-1:0] open_q;
  logic [MODEL_BANKS-1:0] row_q;
  logic [  BANK_ID_W-1:0] row_bank;
  logic [  BANK_ID_W-1:0] col_bank;

  assign row_bank = {row_cmd.bank_group, row_cmd.bank};
  assign col_bank = {col_cmd.bank_group, col_cmd.bank};

  always_comb begin
    bank_state = '{default: '0};
    for (int unsigned b = 0; b < MODEL_BANKS; b++) begin
      bank_state[b].open   = open_q[b];
      bank_state[b].row[0] = row_q[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      row_q  <= '0;
    end else begin
      if (row_cmd.valid && (row_cmd.op == ROW_ACT)) begin
        open_q[row_bank[0]] <= 1'b1;
        row_q[row_bank[0]]  <= row_cmd.addr[0];
      end
      if (row_cmd.valid && (row_cmd.op == ROW_PRE)) begin
        open_q[row_bank[0]] <= 1'b0;
      end
      if (row_cmd.valid && (row_cmd.op == ROW_PREA)) begin
        open_q <= '0;
      end
      if (col_fire && ((col_cmd.op == COL_RDA) || (col_cmd.op == COL_WRA))) begin
        open_q[col_bank[0]] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // An old line comes back once, after its read and within RETURN_DELAY
  // cycles of being owed. A written write-buffer line is freed once, within
  // RETURN_DELAY cycles of its write.

  logic [1:0] owed_done_q  [DEPTH];
  logic [1:0] owed_free_q  [DEPTH];
  logic       done_overdue;
  logic       free_overdue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < DEPTH; e++) begin
        owed_done_q[e] <= '0;
        owed_free_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < DEPTH; e++) begin
        owed_done_q[e] <= (sh_pend_q[e] && sh_rmw_read_q[e] && !sh_merged_q[e] &&
                           !(rmw_done_valid_i && (32'(rmw_done_entry_i) == e)) &&
                           (owed_done_q[e] != '1)) ? owed_done_q[e] + 1'b1 : '0;
        owed_free_q[e] <= (sh_held_q[e] && !sh_pend_q[e] && (sh_kind_q[e] != SH_READ) &&
                           !(wbuf_free_valid_i && (32'(wbuf_free_entry_i) == e)) &&
                           (owed_free_q[e] != '1)) ? owed_free_q[e] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    done_overdue = 1'b0;
    free_overdue = 1'b0;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      done_overdue = done_overdue || (32'(owed_done_q[e]) >= RETURN_DELAY);
      free_overdue = free_overdue || (32'(owed_free_q[e]) >= RETURN_DELAY);
    end
  end

  logic [6:0] env_legal;

  always_comb begin
    env_legal[0] = !enq_valid_i || enq_ready;
    env_legal[1] = !rmw_done_valid_i || (32'(rmw_done_entry_i) < DEPTH &&
        sh_pend_q[rmw_done_entry_i] && (sh_kind_q[rmw_done_entry_i] == SH_RMW) &&
        sh_rmw_read_q[rmw_done_entry_i] && !sh_merged_q[rmw_done_entry_i]);
    env_legal[2] = !skip || sh_scrub_q[rmw_done_entry_i];
    env_legal[3] = !wbuf_free_valid_i || (32'(wbuf_free_entry_i) < DEPTH &&
        sh_held_q[wbuf_free_entry_i] && !sh_pend_q[wbuf_free_entry_i] &&
        (sh_kind_q[wbuf_free_entry_i] != SH_READ));
    env_legal[4] = !(skip && wbuf_free_valid_i && (sh_kind_q[wbuf_free_entry_i] == SH_RMW));
    env_legal[5] = !done_overdue || rmw_done_valid_i;
    env_legal[6] = !free_overdue || wbuf_free_valid_i;
  end

  stk_fv_env #(
      .WIDTH($bits(env_legal))
  ) u_env (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .legal_i(env_legal)
  );

  // ==========================================================================
  // Bounded wait
  // ==========================================================================
  // track_i chooses any one request at its enqueue, and its own counter runs
  // while it is pending, including the cycle of its final command or skip.
  // The counter is as wide as the scheduler's age counter and saturates at
  // the same value, so the two can be compared by an invariant.

  logic                 track_start;
  logic                 track_end;
  logic                 track_pend_q;
  logic [    IDX_W-1:0] track_index_q;
  logic [AGE_CAP_W-1:0] track_wait_q;

  assign track_start = enq_fire && track_i && !track_pend_q;
  assign track_end = track_pend_q && ((col_final && (col_index == track_index_q)) ||
      (skip && (rmw_done_entry_i == track_index_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_pend_q  <= 1'b0;
      track_index_q <= '0;
      track_wait_q  <= '0;
    end else if (track_start) begin
      track_pend_q  <= 1'b1;
      track_index_q <= enq_index;
      track_wait_q  <= '0;
    end else if (track_pend_q) begin
      track_pend_q <= !track_end;
      if (track_wait_q != WAIT_MAX) begin
        track_wait_q <= track_wait_q + 1'b1;
      end
    end
  end

  // The invariants take the wait of every entry from its age counter
  logic [AGE_CAP_W-1:0] entry_wait[DEPTH];

  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      entry_wait[e] = dut.u_policies.u_policy.age_q[e];
    end
  end

  a_model_row_bank :
  assert property (@(posedge clk_i) !rst_ni || !row_cmd.valid ||
      ((32'(row_bank) < MODEL_BANKS) && (row_cmd.addr[CMD_ADDR_W-1:1] == '0)));
  a_model_col_bank :
  assert property (@(posedge clk_i) !rst_ni || !col_fire || (32'(col_bank) < MODEL_BANKS));

  // ==========================================================================
  // Strengthening invariants
  // ==========================================================================
  // They tie the scheduler state to the shadow and the wait counters, so
  // that the bounded wait is k-inductive. Each is proved with it.

  localparam logic [63:0] WINDOW_MASK = 64'((64'd1 << (((T_FAW + 2) / 4) - 1)) - 64'd1);

  logic [     DEPTH-1:0] older        [    DEPTH];
  logic [     DEPTH-1:0] elder        [    DEPTH];
  logic [     DEPTH-1:0] same_line    [    DEPTH];
  logic [     DEPTH-1:0] aged_expect;
  logic [ AGE_CAP_W-1:0] entry_cap    [    DEPTH];
  logic [     DEPTH-1:0] slot_owner   [RMW_SLOTS];
  logic [     DEPTH-1:0] slot_holder;
  logic                  resv_active;
  logic [ BANK_ID_W-1:0] entry_bank   [    DEPTH];
  logic [     ROW_W-1:0] entry_row    [    DEPTH];
  logic [     COL_W-1:0] entry_column [    DEPTH];
  logic [RMW_SLOT_W-1:0] entry_slot   [    DEPTH];
  logic [ BANK_ID_W-1:0] stage_bank;
  logic [     ROW_W-1:0] stage_row;
  logic [     COL_W-1:0] stage_column;
  logic [     IDX_W-1:0] resv_index;

  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      entry_bank[e]   = dut.bank_q[e];
      entry_row[e]    = dut.row_q[e];
      entry_column[e] = dut.column_q[e];
      entry_slot[e]   = dut.rmw_slot_q[e];
    end
    stage_bank   = entry_bank[dut.u_entry.stage_index_q];
    stage_row    = entry_row[dut.u_entry.stage_index_q];
    stage_column = entry_column[dut.u_entry.stage_index_q];
  end

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      for (int unsigned j = 0; j < DEPTH; j++) begin
        older[i][j] = (i < j) ? dut.u_select.u_age.first_q[i][j] :
            ((i > j) && !dut.u_select.u_age.first_q[j][i]);
        elder[j][i] = older[i][j];
        same_line[i][j] = (i != j) && (entry_bank[i] == entry_bank[j]) &&
            (entry_row[i] == entry_row[j]) && (entry_column[i] == entry_column[j]) &&
            !((sh_kind_q[i] == SH_READ) && (sh_kind_q[j] == SH_READ));
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      logic [AGE_CAP_W-1:0] cap;
      cap = dut.lc_q[e] ? POLICY.age_cap_lc :
          ((sh_kind_q[e] == SH_READ) ? POLICY.age_cap_rd : POLICY.age_cap_wr);
      entry_cap[e] = cap;
      aged_expect[e] = (32'(entry_wait[e]) > 32'(cap));
      slot_holder[e] = sh_held_q[e] && (sh_kind_q[e] == SH_RMW) && sh_rmw_read_q[e];
    end
    for (int unsigned s = 0; s < RMW_SLOTS; s++) begin
      for (int unsigned e = 0; e < DEPTH; e++) begin
        slot_owner[s][e] = slot_holder[e] && (32'(entry_slot[e]) == s);
      end
    end
  end

  always_comb begin
    resv_index = '0;
    for (int unsigned e = 0; e < DEPTH; e++) begin
      if (dut.u_policies.u_resv.onehot_q[e]) begin
        resv_index = resv_index | IDX_W'(e);
      end
    end
  end

  assign resv_active = dut.u_policies.u_resv.valid_q &&
      ((dut.u_policies.u_resv.onehot_q & sh_pend_q) != '0);

  // ---- Registered row command owner ---------------------------------------------
  // The entry that chose the registered command cannot have issued a column
  // command since, so it is still pending and still misses.

  logic [DEPTH-1:0] row_owner;

  always_comb begin
    for (int unsigned e = 0; e < DEPTH; e++) begin
      row_owner[e] = sh_pend_q[e] && dut.settled_q[e] && !dut.hit_q[e] &&
          (entry_bank[e] == dut.u_select.u_row.cmd_q.bank) &&
          ((dut.u_select.u_row.cmd_q.op != ROW_ACT) ||
           (entry_row[e] == dut.u_select.u_row.cmd_q.row));
    end
  end

  // ---- Reservation timer -----------------------------------------------------------
  // Cycles since the reservation in force was loaded, 0 in its first cycle

  logic [   WAIT_W-1:0] resv_time_q;
  logic [AGE_CAP_W-1:0] resv_wait;
  logic [AGE_CAP_W-1:0] resv_cap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_time_q <= '0;
    end else if (dut.u_policies.u_resv.load) begin
      resv_time_q <= '0;
    end else if (resv_active && (resv_time_q != '1)) begin
      resv_time_q <= resv_time_q + 1'b1;
    end
  end

  assign resv_wait = entry_wait[resv_index];
  assign resv_cap  = entry_cap[resv_index];

  // ---- Queue-wide state -------------------------------------------------------
  h_credit :
  assert property (@(posedge clk_i) !rst_ni ||
      (32'(dut.u_issue.credit_q) + 32'(sh_reads_q) == RSP_CREDITS));
  h_window :
  assert property (@(posedge clk_i) !rst_ni ||
      ((dut.u_policies.u_policy.window_mask_q & ~WINDOW_MASK) == '0));
  h_no_urgent :
  assert property (@(posedge clk_i) !rst_ni || (dut.u_select.u_row.urgent_col_q == '0));
  h_row_choice :
  assert property (@(posedge clk_i) !rst_ni || !dut.u_select.u_row.cmd_q.valid ||
      ((dut.u_select.u_row.cmd_q.op inside {ROW_ACT, ROW_PRE}) &&
       (32'(dut.u_select.u_row.cmd_q.bank) < MODEL_BANKS) &&
       (dut.u_select.u_row.cmd_q.row[ROW_W-1:1] == '0)));
  h_row_act_closed :
  assert property (@(posedge clk_i) !rst_ni || !dut.u_select.u_row.cmd_q.valid ||
      (dut.u_select.u_row.cmd_q.op != ROW_ACT) || !open_q[dut.u_select.u_row.cmd_q.bank[0]]);
  h_row_owner :
  assert property (@(posedge clk_i) !rst_ni || !dut.u_select.u_row.cmd_q.valid ||
      (row_owner != '0));
  h_pass_ok :
  assert property (@(posedge clk_i) !rst_ni ||
      !dut.u_policies.u_resv.pass_ok_q || (dut.u_policies.u_resv.passes_q < POLICY.lc_pass_max));
  h_pass_exact :
  assert property (@(posedge clk_i) !rst_ni || !dut.u_policies.u_resv.valid_q ||
      (dut.u_policies.u_resv.pass_ok_q == (dut.u_policies.u_resv.passes_q < POLICY.lc_pass_max)));
  h_resv_passes :
  assert property (@(posedge clk_i) !rst_ni || !resv_active ||
      ((dut.u_policies.u_resv.passes_q <= POLICY.lc_pass_max + 1'b1) &&
       (32'(dut.u_policies.u_resv.passes_q) <= 32'(resv_time_q))));
  h_resv_wait_low :
  assert property (@(posedge clk_i) !rst_ni || !resv_active ||
      (32'(resv_wait) >= 32'(resv_cap) + 2 + 32'(resv_time_q)));
  h_resv_onehot :
  assert property (@(posedge clk_i) !rst_ni || !dut.u_policies.u_resv.valid_q ||
      ((dut.u_policies.u_resv.onehot_q != '0) &&
       ((dut.u_policies.u_resv.onehot_q & (dut.u_policies.u_resv.onehot_q - 1'b1)) == '0)));
  h_resv_self :
  assert property (@(posedge clk_i) !rst_ni || !dut.u_policies.u_resv.valid_q ||
      ((dut.u_policies.u_resv.younger_q & dut.u_policies.u_resv.onehot_q) == '0));
  h_resv_aged :
  assert property (@(posedge clk_i) !rst_ni || !resv_active || aged_expect[resv_index]);
  h_resv_bank :
  assert property (@(posedge clk_i) !rst_ni || !resv_active ||
      (dut.u_policies.u_resv.bank_q == entry_bank[resv_index]));
  h_stage :
  assert property (@(posedge clk_i) !rst_ni || !dut.u_entry.stage_valid_q ||
      (sh_pend_q[dut.u_entry.stage_index_q] && (entry_wait[dut.u_entry.stage_index_q] == '0) &&
       (dut.stage_q.bank == stage_bank) && (dut.stage_q.row == stage_row) &&
       (dut.stage_q.column == stage_column) &&
       (32'(dut.stage_q.kind) == 32'(sh_kind_q[dut.u_entry.stage_index_q]))));
  h_stage_hit :
  assert property (@(posedge clk_i) !rst_ni ||
      (dut.u_entry.stage_hit_q == (dut.u_entry.stage_valid_q && open_q[stage_bank[0]] &&
       (row_q[stage_bank[0]] == stage_row[0]))));
  h_enq_free :
  assert property (@(posedge clk_i) !rst_ni || !dut.u_entry.enq_ready_q ||
      !sh_held_q[dut.enq_index_q]);

  for (genvar s = 0; s < RMW_SLOTS; s++) begin : g_slot
    h_slot_busy :
    assert property (@(posedge clk_i) !rst_ni || (dut.rmw_busy_q[s] == (slot_owner[s] != '0)));
    h_slot_single :
    assert property (@(posedge clk_i) !rst_ni || ((slot_owner[s] & (slot_owner[s] - 1'b1)) == '0));
  end

  // ---- Per entry --------------------------------------------------------------
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    h_pend :
    assert property (@(posedge clk_i) !rst_ni || (dut.pend_q[e] == sh_pend_q[e]));
    h_alloc :
    assert property (@(posedge clk_i) !rst_ni || (dut.alloc_q[e] == sh_held_q[e]));
    h_pend_held :
    assert property (@(posedge clk_i) !rst_ni || !sh_pend_q[e] || sh_held_q[e]);
    h_kind :
    assert property (@(posedge clk_i) !rst_ni || !sh_held_q[e] ||
        ((32'(dut.kind_q[e]) == 32'(sh_kind_q[e])) && (sh_kind_q[e] != 2'd3) &&
         (dut.scrub_q[e] == sh_scrub_q[e]) && (!sh_scrub_q[e] || (sh_kind_q[e] == SH_RMW))));
    h_phase :
    assert property (@(posedge clk_i) !rst_ni || !sh_pend_q[e] ||
        (dut.phase_q[e] == ((sh_kind_q[e] == SH_READ) ? 2'd0 : (sh_kind_q[e] == SH_WRITE) ? 2'd2 :
                            sh_merged_q[e] ? 2'd2 : sh_rmw_read_q[e] ? 2'd1 : 2'd0)));
    h_rmw_flags :
    assert property (@(posedge clk_i) !rst_ni || !sh_held_q[e] ||
        ((!sh_rmw_read_q[e] || (sh_kind_q[e] == SH_RMW)) && (!sh_merged_q[e] || sh_rmw_read_q[e])));
    h_written :
    assert property (@(posedge clk_i) !rst_ni || !sh_held_q[e] || sh_pend_q[e] ||
        ((sh_kind_q[e] == SH_WRITE) || sh_merged_q[e]));
    h_fields :
    assert property (@(posedge clk_i) !rst_ni || !sh_held_q[e] ||
        ((entry_bank[e][BANK_ID_W-1:1] == '0) && (entry_row[e][ROW_W-1:1] == '0) &&
         (entry_column[e][COL_W-1:1] == '0)));
    h_slot_range :
    assert property (@(posedge clk_i) !rst_ni || !slot_holder[e] ||
        (32'(entry_slot[e]) < RMW_SLOTS));
    h_aged :
    assert property (@(posedge clk_i) !rst_ni || !sh_pend_q[e] ||
        (dut.u_policies.u_policy.aged_q[e] == aged_expect[e]));
    h_settled :
    assert property (@(posedge clk_i) !rst_ni || !sh_pend_q[e] ||
        (dut.settled_q[e] == !(dut.u_entry.stage_valid_q && (32'(dut.u_entry.stage_index_q) == e))));
    h_new_staged :
    assert property (@(posedge clk_i) !rst_ni || !sh_pend_q[e] || (entry_wait[e] != '0) ||
        (dut.u_entry.stage_valid_q && (32'(dut.u_entry.stage_index_q) == e)));
    h_read_wait :
    assert property (@(posedge clk_i) !rst_ni || !sh_pend_q[e] ||
        ((!sh_rmw_read_q[e] || (entry_wait[e] >= 2)) && (!sh_merged_q[e] || (entry_wait[e] >= 3))));
    h_dep_issued :
    assert property (@(posedge clk_i) !rst_ni || !sh_rmw_read_q[e] || !sh_pend_q[e] ||
        (dut.dep_q[e] == '0));
    h_dep_unsettled :
    assert property (@(posedge clk_i) !rst_ni || dut.settled_q[e] || (dut.dep_q[e] == '0));
    h_dep_exact :
    assert property (@(posedge clk_i) !rst_ni || !sh_pend_q[e] || !dut.settled_q[e] ||
        (dut.dep_q[e] == (sh_pend_q & elder[e] & same_line[e])));
    h_hit :
    assert property (@(posedge clk_i) !rst_ni || !sh_pend_q[e] || !dut.settled_q[e] ||
        (dut.hit_q[e] == (open_q[entry_bank[e][0]] && (row_q[entry_bank[e][0]] == entry_row[e][0]))));
    h_owed :
    assert property (@(posedge clk_i) !rst_ni ||
        (((owed_done_q[e] == '0) || (sh_pend_q[e] && sh_rmw_read_q[e] && !sh_merged_q[e])) &&
         ((owed_free_q[e] == '0) || (sh_held_q[e] && !sh_pend_q[e]))));
    h_resv_younger :
    assert property (@(posedge clk_i) !rst_ni || !resv_active || !sh_pend_q[e] ||
        (32'(resv_index) == e) || (dut.u_policies.u_resv.younger_q[e] == older[resv_index][e]));
    // an older entry was not age-capped when the reservation was loaded
    h_other_older :
    assert property (@(posedge clk_i) !rst_ni || !resv_active || !sh_pend_q[e] ||
        (32'(resv_index) == e) || dut.u_policies.u_resv.younger_q[e] ||
        (32'(entry_wait[e]) <= 32'(entry_cap[e]) + 1 + 32'(resv_time_q)));
    // With two entries a younger entry either came after the reserved entry
    // reached its cap, or it took the place of the entry whose reservation
    // held the reserved entry back and is newer than the reservation.
    if (DEPTH == 2) begin : g_two
      h_other_younger :
      assert property (@(posedge clk_i) !rst_ni || !resv_active || !sh_pend_q[e] ||
          (32'(resv_index) == e) || !dut.u_policies.u_resv.younger_q[e] ||
          (32'(entry_wait[e]) <= 32'(resv_cap) + 1 + 32'(resv_time_q)));
      // A younger entry that was past its own cap before the load would
      // have been reserved first.
      h_other_aged :
      assert property (@(posedge clk_i) !rst_ni || !resv_active || !sh_pend_q[e] ||
          (32'(resv_index) == e) || (32'(entry_wait[e]) <= 32'(entry_cap[e]) + 2 + 32'(resv_time_q)));
      h_other_fresh :
      assert property (@(posedge clk_i) !rst_ni || !resv_active || !sh_pend_q[e] ||
          (32'(resv_index) == e) || !dut.u_policies.u_resv.younger_q[e] ||
          (32'(resv_wait) == 32'(resv_cap) + 2 + 32'(resv_time_q)) ||
          (32'(entry_wait[e]) < 32'(resv_time_q)));
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_pair
    h_age_upper :
    assert property (@(posedge clk_i) !rst_ni ||
        ((dut.u_select.u_age.first_q[i] & DEPTH'((1 << (i + 1)) - 1)) == '0));
    for (genvar j = 0; j < DEPTH; j++) begin : g_with
      if (i != j) begin : g_other
        h_age_order :
        assert property (@(posedge clk_i) !rst_ni || !sh_pend_q[i] || !sh_pend_q[j] ||
            (older[i][j] == (entry_wait[i] > entry_wait[j])));
      end
    end
  end

  // ---- Reservation length, at two entries ---------------------------------------
  if (DEPTH == 2) begin : g_two_resv
    h_resv_time :
    assert property (@(posedge clk_i) !rst_ni || !resv_active || (32'(resv_time_q) < RESV_LIMIT));
    h_resv_load :
    assert property (@(posedge clk_i) !rst_ni || !resv_active ||
        (32'(resv_wait) <= RESV_LOAD + 32'(resv_time_q)));
    for (genvar e = 0; e < DEPTH; e++) begin : g_entry
      h_resv_fresh :
      assert property (@(posedge clk_i) !rst_ni || !resv_active || !sh_pend_q[e] ||
          (32'(resv_index) == e) || (32'(resv_time_q) < RESV_FRESH) ||
          (32'(entry_wait[e]) < 32'(resv_time_q)));
    end
  end

  // ---- Wait ----------------------------------------------------------------------
  for (genvar e = 0; e < DEPTH; e++) begin : g_wait
    h_wait :
    assert property (@(posedge clk_i) !rst_ni || !sh_pend_q[e] || (32'(entry_wait[e]) < WAIT_BOUND));
  end

  h_track :
  assert property (@(posedge clk_i) !rst_ni || !track_pend_q ||
      (sh_pend_q[track_index_q] && (track_wait_q == entry_wait[track_index_q])));

  a_bounded_wait :
  assert property (@(posedge clk_i) !rst_ni || (32'(track_wait_q) <= WAIT_BOUND));

endmodule
