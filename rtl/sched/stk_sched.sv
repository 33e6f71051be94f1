// ============================================================================
// stk_sched.sv
// Channel scheduler: queue, pickers and read return
// ============================================================================

module stk_sched
  import stk_pkg::*;
#(
    parameter stk_pkg::stk_cfg_t CFG   = stk_pkg::STK_CFG_AXI,
    parameter type               req_t = stk_pkg::stk_chan_req_t,
    parameter type               tag_t = stk_pkg::stk_rd_tag_t
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         enable_i,
    input  logic                                         hold_i,
    // enqueue
    input  logic                                         enq_valid_i,
    input  req_t                                         enq_req_i,
    output logic                                         enq_ready_o,
    output logic                     [      ENTRY_W-1:0] enq_entry_o,
    // bank state and readiness
    input  stk_pkg::stk_bank_state_t                     bank_state_i       [  NUM_BANKS],
    input  stk_pkg::stk_bank_ready_t                     ready_now_i        [  NUM_BANKS],
    input  stk_pkg::stk_bank_ready_t                     ready_next_i       [  NUM_BANKS],
    input  stk_pkg::stk_chan_ready_t                     chan_now_i,
    input  stk_pkg::stk_chan_ready_t                     chan_next_i,
    // refresh
    input  stk_pkg::stk_ref_req_t                        ref_req_i,
    // issued commands
    output stk_pkg::stk_row_cmd_t                        row_cmd_o,
    output stk_pkg::stk_col_cmd_t                        col_cmd_o,
    // policy
    input  logic                     [              7:0] idle_close_i,
    input  logic                     [              5:0] rl_i,
    input  stk_pkg::stk_sched_cfg_t                      sched_cfg_i,
    input  logic                     [              7:0] t_faw_i,
    // credits
    input  logic                                         rsp_credit_return_i,
    input  stk_pkg::stk_rmw_evt_t                        rmw_free_i,
    input  stk_pkg::stk_entry_evt_t                      wbuf_free_i,
    // write issue and RMW
    output stk_pkg::stk_wr_issue_t                       wr_issue_o,
    input  stk_pkg::stk_rmw_done_t                       rmw_done_i,
    // read return
    output logic                                         rd_return_valid_o,
    output tag_t                                         rd_return_tag_o,
    // status
    output logic                                         idle_o,
    output logic                                         busy_o,
    output logic                     [    NUM_BANKS-1:0] bank_pending_o,
    output logic                     [ENTRY_COUNT_W-1:0] tenant_count_o     [NUM_TENANTS],
    output logic                     [ENTRY_COUNT_W-1:0] free_count_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned DEPTH = CFG.queue_depth;
  localparam int unsigned IDX_W = stk_clog2(DEPTH);
  localparam int unsigned RMW_DEPTH = CFG.rmw_depth;
  localparam int unsigned RMW_IDX_W = stk_clog2(RMW_DEPTH);
  localparam int unsigned RSP_CREDITS = CFG.chan_rsp_depth;
  localparam int unsigned CREDIT_W = $clog2(RSP_CREDITS + 1);
  localparam int unsigned MAX_RL = 33;
  localparam int unsigned SEL_RESV = 0;
  localparam int unsigned SELECTS = 1;
  localparam int unsigned LEVEL_W = 2;
  localparam int unsigned ROW_LEVEL_W = 4;

  typedef logic [BANK_ID_W-1:0] bank_id_t;
  typedef logic [DEPTH-1:0] entry_vec_t;

  typedef enum logic [1:0] {
    KIND_READ  = 2'd0,
    KIND_WRITE = 2'd1,
    KIND_RMW   = 2'd2
  } kind_e;

  // PHASE_READ waits for the RD of a read or RMW, PHASE_WAIT for the old line
  // of an RMW and PHASE_WRITE for the WR of a write or merged RMW.
  typedef enum logic [1:0] {
    PHASE_READ  = 2'd0,
    PHASE_WAIT  = 2'd1,
    PHASE_WRITE = 2'd2
  } phase_e;

  typedef struct packed {
    kind_e            kind;
    bank_id_t         bank;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] column;
  } stage_t;

  // ==========================================================================
  // Entry state
  // ==========================================================================

  // alloc_q holds the storage (and write-buffer line) of an entry, pend_q is
  // set until its final command issues, settled_q once its dependency vector
  // and row-hit bit have been computed.
  entry_vec_t                   alloc_q;
  entry_vec_t                   pend_q;
  entry_vec_t                   settled_q;
  entry_vec_t                   hit_q;
  entry_vec_t                   lc_q;
  entry_vec_t                   scrub_q;
  entry_vec_t                   dep_q         [DEPTH];
  kind_e                        kind_q        [DEPTH];
  phase_e                       phase_q       [DEPTH];
  bank_id_t                     bank_q        [DEPTH];
  logic        [     ROW_W-1:0] row_q         [DEPTH];
  logic        [     COL_W-1:0] column_q      [DEPTH];
  logic        [    PORT_W-1:0] port_q        [DEPTH];
  logic        [RSP_SLOT_W-1:0] slot_q        [DEPTH];
  logic        [RMW_SLOT_W-1:0] rmw_slot_q    [DEPTH];
  stk_tenant_t                  tenant_q      [DEPTH];

  logic                         enq_ready_q;
  logic        [     IDX_W-1:0] enq_index_q;

  logic                         stage_valid_q;
  logic        [     IDX_W-1:0] stage_index_q;
  stage_t                       stage_q;

  logic        [  CREDIT_W-1:0] credit_q;
  logic        [ RMW_DEPTH-1:0] rmw_busy_q;

  logic                         issue_enable;

  assign issue_enable = enable_i && !hold_i;

  // ==========================================================================
  // Enqueue
  // ==========================================================================

  logic       enq_fire;
  entry_vec_t enq_onehot;
  kind_e      enq_kind;

  assign enq_fire = enq_valid_i && enq_ready_q;
  assign enq_kind = !enq_req_i.write ? KIND_READ : (enq_req_i.partial ? KIND_RMW : KIND_WRITE);

  always_comb begin
    enq_onehot = '0;
    enq_onehot[enq_index_q] = enq_fire;
  end

  // ---- Free entry select -----------------------------------------------------
  // Two candidates come from registered state, one for a cycle without an
  // enqueue and one that skips the entry taken now. An entry freed in this
  // cycle becomes selectable one cycle later.

  entry_vec_t             free_now;
  entry_vec_t             free_after;
  logic                   free_now_any;
  logic                   free_after_any;
  logic       [IDX_W-1:0] free_now_index;
  logic       [IDX_W-1:0] free_after_index;

  assign free_now   = ~alloc_q;
  assign free_after = free_now & ~(entry_vec_t'(1) << enq_index_q);

  always_comb begin
    free_now_any     = 1'b0;
    free_after_any   = 1'b0;
    free_now_index   = '0;
    free_after_index = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (free_now[i]) begin
        free_now_any   = 1'b1;
        free_now_index = IDX_W'(i);
      end
      if (free_after[i]) begin
        free_after_any   = 1'b1;
        free_after_index = IDX_W'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_ready_q <= 1'b1;
      enq_index_q <= '0;
    end else if (enq_fire) begin
      enq_ready_q <= free_after_any;
      enq_index_q <= free_after_index;
    end else begin
      enq_ready_q <= free_now_any;
      enq_index_q <= free_now_index;
    end
  end

  assign enq_ready_o = enq_ready_q;
  assign enq_entry_o = ENTRY_W'(enq_index_q);

  // ---- Enqueue stage ---------------------------------------------------------
  // The request is written into its entry at the enqueue edge. Its dependency
  // vector and row-hit bit are computed in the next cycle against registered
  // entries, and the entry can be picked from the cycle after that.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_index_q <= '0;
      stage_q       <= '0;
    end else begin
      stage_valid_q <= enq_fire;
      if (enq_fire) begin
        stage_index_q  <= enq_index_q;
        stage_q.kind   <= enq_kind;
        stage_q.bank   <= {enq_req_i.bank_group, enq_req_i.bank};
        stage_q.row    <= enq_req_i.row;
        stage_q.column <= enq_req_i.column;
      end
    end
  end

  // ==========================================================================
  // Per-entry views
  // ==========================================================================

  entry_vec_t entry_is_read;
  entry_vec_t entry_is_rmw;
  entry_vec_t phase_read;
  entry_vec_t phase_wait;
  entry_vec_t phase_write;
  entry_vec_t dep_clear;
  entry_vec_t entry_rd_ok;
  entry_vec_t entry_wr_ok;
  entry_vec_t entry_act_next;
  entry_vec_t entry_pre_next;
  entry_vec_t entry_bank_open;
  logic [SLOT_W-1:0] entry_rd_slot[DEPTH];
  logic [SLOT_W-1:0] entry_wr_slot[DEPTH];

  logic [NUM_BANKS-1:0] bank_rd_ok;
  logic [NUM_BANKS-1:0] bank_wr_ok;
  logic [NUM_BANKS-1:0] bank_act_next;
  logic [NUM_BANKS-1:0] bank_pre_next;
  logic [NUM_BANKS-1:0] bank_open;
  logic [NUM_BANKS-1:0][SLOT_W-1:0] bank_rd_slot;
  logic [NUM_BANKS-1:0][SLOT_W-1:0] bank_wr_slot;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bank_rd_ok[b]    = ready_now_i[b].rd.ok;
      bank_wr_ok[b]    = ready_now_i[b].wr.ok;
      bank_rd_slot[b]  = ready_now_i[b].rd.slot;
      bank_wr_slot[b]  = ready_now_i[b].wr.slot;
      bank_act_next[b] = ready_next_i[b].act.ok;
      bank_pre_next[b] = ready_next_i[b].pre.ok;
      bank_open[b]     = bank_state_i[b].open;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      entry_is_read[i]   = (kind_q[i] == KIND_READ);
      entry_is_rmw[i]    = (kind_q[i] == KIND_RMW);
      phase_read[i]      = (phase_q[i] == PHASE_READ);
      phase_wait[i]      = (phase_q[i] == PHASE_WAIT);
      phase_write[i]     = (phase_q[i] == PHASE_WRITE);
      dep_clear[i]       = (dep_q[i] == '0);
      entry_rd_ok[i]     = bank_rd_ok[bank_q[i]];
      entry_wr_ok[i]     = bank_wr_ok[bank_q[i]];
      entry_rd_slot[i]   = bank_rd_slot[bank_q[i]];
      entry_wr_slot[i]   = bank_wr_slot[bank_q[i]];
      entry_act_next[i]  = bank_act_next[bank_q[i]];
      entry_pre_next[i]  = bank_pre_next[bank_q[i]];
      entry_bank_open[i] = bank_open[bank_q[i]];
    end
  end

  // ---- Old-data slots -------------------------------------------------------

  logic                 rmw_slot_avail;
  logic [RMW_IDX_W-1:0] rmw_free_index;

  always_comb begin
    rmw_slot_avail = 1'b0;
    rmw_free_index = '0;
    for (int i = RMW_DEPTH - 1; i >= 0; i--) begin
      if (!rmw_busy_q[i]) begin
        rmw_slot_avail = 1'b1;
        rmw_free_index = RMW_IDX_W'(i);
      end
    end
  end

  // ---- Policy state ------------------------------------------------------------

  entry_vec_t                 aged;
  logic                       write_mode;
  logic                       act_hold;
  entry_vec_t                 resv_col_block;
  entry_vec_t                 resv_row_block;
  entry_vec_t                 resv_row_pass;
  logic                       row_pass_fire;
  logic                       act_chosen;

  // ---- Bank summaries --------------------------------------------------------
  // bank_two_hits counts the entry in the enqueue stage as a hit when the
  // bank is open on its row, so a stream to one row keeps the row open.

  logic       [NUM_BANKS-1:0] bank_pending;
  logic       [NUM_BANKS-1:0] bank_hit;
  logic       [NUM_BANKS-1:0] bank_keep;
  logic       [NUM_BANKS-1:0] bank_two_hits;
  logic                       stage_state_hit;
  entry_vec_t                 hit_can_issue;

  assign stage_state_hit = stage_valid_q && bank_state_i[stage_q.bank].open &&
      (bank_state_i[stage_q.bank].row == stage_q.row);

  // A row hit holds its row against older entries only while it can issue.
  // A hit with a dependency, or an RMW read with no free old-data slot, may be
  // waiting for an entry that needs another row of the same bank. A hit that
  // the bank reservation blocks does not hold the row either.
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      hit_can_issue[i] = dep_clear[i] && !(entry_is_rmw[i] && phase_read[i] && !rmw_slot_avail) &&
          !resv_col_block[i];
    end
  end

  always_comb begin
    logic [NUM_BANKS-1:0] seen_one;
    bank_pending  = '0;
    bank_hit      = '0;
    bank_keep     = '0;
    seen_one      = '0;
    bank_two_hits = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (pend_q[i]) begin
        bank_pending[bank_q[i]] = 1'b1;
      end
      if (pend_q[i] && settled_q[i] && hit_q[i] && hit_can_issue[i]) begin
        bank_keep[bank_q[i]] = 1'b1;
      end
      if (pend_q[i] && settled_q[i] && hit_q[i]) begin
        bank_hit[bank_q[i]] = 1'b1;
        bank_two_hits[bank_q[i]] = bank_two_hits[bank_q[i]] || seen_one[bank_q[i]];
        seen_one[bank_q[i]] = 1'b1;
      end
    end
    if (stage_state_hit) begin
      bank_two_hits[stage_q.bank] = bank_two_hits[stage_q.bank] || seen_one[stage_q.bank];
    end
  end

  // ==========================================================================
  // Row picker
  // ==========================================================================

  entry_vec_t                              row_request;
  entry_vec_t                              row_grant;
  logic       [ROW_LEVEL_W-1:0]            row_level        [DEPTH];
  entry_vec_t                              entry_group_busy;
  logic       [       BG_W-1:0]            act_group;
  logic                                    row_entry_valid;
  bank_id_t                                row_entry_bank;
  logic       [      ROW_W-1:0]            row_entry_row;
  logic                                    row_entry_pass;
  logic                                    act_fire;
  bank_id_t                                act_bank;
  logic       [      ROW_W-1:0]            act_row;
  logic       [  NUM_BANKS-1:0]            row_close;
  logic       [  NUM_BANKS-1:0]            col_block;
  logic       [  NUM_BANKS-1:0]            pick_block;
  logic       [    SELECTS-1:0][DEPTH-1:0] age_request;
  logic       [    SELECTS-1:0][DEPTH-1:0] age_grant;
  entry_vec_t                              age_first        [DEPTH];
  entry_vec_t                              entry_col_masked;
  entry_vec_t                              entry_row_masked;
  entry_vec_t                              entry_keep;

  // Bank group of the registered ACT, for the row levels
  assign act_group = act_bank[BANK_ID_W-1:BA_W];

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      entry_col_masked[i] = col_block[bank_q[i]];
      entry_row_masked[i] = pick_block[bank_q[i]];
      entry_keep[i]       = bank_keep[bank_q[i]];
      entry_group_busy[i] = act_chosen && (bank_q[i][BANK_ID_W-1:BA_W] == act_group);
    end
  end

  always_comb begin
    row_entry_valid = |row_grant;
    row_entry_bank  = '0;
    row_entry_row   = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (row_grant[i]) begin
        row_entry_bank = row_entry_bank | bank_q[i];
        row_entry_row  = row_entry_row | row_q[i];
      end
    end
  end

  assign row_entry_pass = |(row_grant & resv_row_pass);

  stk_sched_row u_row (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_enable_i (issue_enable),
      .bank_state_i   (bank_state_i),
      .ready_now_i    (ready_now_i),
      .ready_next_i   (ready_next_i),
      .chan_now_i     (chan_now_i),
      .chan_next_i    (chan_next_i),
      .ref_req_i      (ref_req_i),
      .idle_close_i   (idle_close_i),
      .queue_pending_i(busy_o),
      .bank_pending_i (bank_pending),
      .bank_hit_i     (bank_hit),
      .entry_valid_i  (row_entry_valid),
      .entry_bank_i   (row_entry_bank),
      .entry_row_i    (row_entry_row),
      .entry_pass_i   (row_entry_pass),
      .row_cmd_o      (row_cmd_o),
      .act_fire_o     (act_fire),
      .act_bank_o     (act_bank),
      .act_row_o      (act_row),
      .close_o        (row_close),
      .pass_fire_o    (row_pass_fire),
      .act_chosen_o   (act_chosen),
      .col_block_o    (col_block),
      .pick_block_o   (pick_block)
  );

  // ==========================================================================
  // Column picker
  // ==========================================================================

  logic                     credit_avail;
  entry_vec_t               col_request;
  entry_vec_t               col_grant;
  logic       [LEVEL_W-1:0] col_level    [DEPTH];
  entry_vec_t               ap_allowed;

  assign credit_avail = (credit_q != '0);

  stk_sched_cand #(
      .DEPTH(DEPTH)
  ) u_cand (
      .issue_enable_i  (issue_enable),
      .pend_i          (pend_q),
      .settled_i       (settled_q),
      .dep_clear_i     (dep_clear),
      .hit_i           (hit_q),
      .read_i          (entry_is_read),
      .rmw_i           (entry_is_rmw),
      .lc_i            (lc_q),
      .phase_read_i    (phase_read),
      .phase_wait_i    (phase_wait),
      .phase_write_i   (phase_write),
      .aged_i          (aged),
      .write_mode_i    (write_mode),
      .act_hold_i      (act_hold),
      .resv_col_block_i(resv_col_block),
      .resv_row_block_i(resv_row_block),
      .credit_avail_i  (credit_avail),
      .rmw_slot_avail_i(rmw_slot_avail),
      .rd_ok_i         (entry_rd_ok),
      .wr_ok_i         (entry_wr_ok),
      .col_masked_i    (entry_col_masked),
      .row_masked_i    (entry_row_masked),
      .bank_open_i     (entry_bank_open),
      .bank_keep_i     (entry_keep),
      .act_next_i      (entry_act_next),
      .pre_next_i      (entry_pre_next),
      .group_busy_i    (entry_group_busy),
      .col_request_o   (col_request),
      .col_level_o     (col_level),
      .row_request_o   (row_request),
      .row_level_o     (row_level)
  );

  // An RMW read keeps its row open for its own write.
  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      ap_allowed[i] = !bank_two_hits[bank_q[i]] && !(entry_is_rmw[i] && phase_read[i]);
    end
  end

  assign age_request[SEL_RESV] = aged & pend_q & settled_q;

  stk_sched_age #(
      .DEPTH  (DEPTH),
      .SELECTS(SELECTS)
  ) u_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_i      (enq_fire),
      .alloc_index_i(enq_index_q),
      .request_i    (age_request),
      .grant_o      (age_grant),
      .first_o      (age_first)
  );

  stk_sched_pick #(
      .DEPTH  (DEPTH),
      .LEVEL_W(LEVEL_W)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(col_request),
      .level_i  (col_level),
      .first_i  (age_first),
      .grant_o  (col_grant)
  );

  stk_sched_pick #(
      .DEPTH  (DEPTH),
      .LEVEL_W(ROW_LEVEL_W)
  ) u_row_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(row_request),
      .level_i  (row_level),
      .first_i  (age_first),
      .grant_o  (row_grant)
  );

  // ---- Picked entry ----------------------------------------------------------

  logic                      col_fire;
  logic                      col_is_rd;
  logic                      col_is_rmw;
  logic                      col_ap;
  logic                      col_scrub;
  logic     [     IDX_W-1:0] col_index;
  bank_id_t                  col_bank;
  logic     [     COL_W-1:0] col_column;
  logic     [    SLOT_W-1:0] col_slot;
  logic     [    PORT_W-1:0] col_port;
  logic     [RSP_SLOT_W-1:0] col_rsp_slot;
  logic     [RMW_SLOT_W-1:0] col_rmw_slot;
  logic     [     ROW_W-1:0] col_row;

  always_comb begin
    col_row      = '0;
    col_index    = '0;
    col_bank     = '0;
    col_column   = '0;
    col_slot     = '0;
    col_port     = '0;
    col_rsp_slot = '0;
    col_rmw_slot = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (col_grant[i]) begin
        col_index    = col_index | IDX_W'(i);
        col_bank     = col_bank | bank_q[i];
        col_column   = col_column | column_q[i];
        col_slot     = col_slot | (phase_read[i] ? entry_rd_slot[i] : entry_wr_slot[i]);
        col_port     = col_port | port_q[i];
        col_rsp_slot = col_rsp_slot | slot_q[i];
        col_rmw_slot = col_rmw_slot | rmw_slot_q[i];
        col_row      = col_row | row_q[i];
      end
    end
  end

  assign col_fire   = |col_grant;
  assign col_is_rd  = |(col_grant & phase_read);
  assign col_is_rmw = |(col_grant & entry_is_rmw);
  assign col_scrub  = |(col_grant & scrub_q);
  assign col_ap     = |(col_grant & ap_allowed);

  always_comb begin
    col_cmd_o            = '0;
    col_cmd_o.valid      = col_fire;
    col_cmd_o.op         = col_is_rd ? (col_ap ? COL_RDA : COL_RD) : (col_ap ? COL_WRA : COL_WR);
    col_cmd_o.bank_group = col_bank[BANK_ID_W-1:BA_W];
    col_cmd_o.bank       = col_bank[BA_W-1:0];
    col_cmd_o.column     = col_column;
    col_cmd_o.slot       = col_slot;
  end

  // ---- Issue effects ---------------------------------------------------------

  entry_vec_t release_vec;
  entry_vec_t read_done_vec;
  entry_vec_t rmw_read_vec;
  entry_vec_t skip_vec;
  logic       rd_plain_fire;
  logic       rmw_read_fire;

  // A skipped scrub retires at its merge result, which frees the entry and
  // releases its dependents in the same way as a final command.
  always_comb begin
    skip_vec = '0;
    skip_vec[rmw_done_i.entry[IDX_W-1:0]] = rmw_done_i.valid && rmw_done_i.skip;
  end

  assign release_vec   = (col_grant & (entry_is_read | phase_write)) | skip_vec;
  assign read_done_vec = (col_grant & entry_is_read) | skip_vec;
  assign rmw_read_vec  = col_grant & entry_is_rmw & phase_read;
  assign rd_plain_fire = |(col_grant & entry_is_read);
  assign rmw_read_fire = |rmw_read_vec;

  always_comb begin
    wr_issue_o          = '0;
    wr_issue_o.valid    = col_fire && !col_is_rd;
    wr_issue_o.entry    = ENTRY_W'(col_index);
    wr_issue_o.rmw      = col_is_rmw;
    wr_issue_o.rmw_slot = col_rmw_slot;
  end

  // ==========================================================================
  // Policies
  // ==========================================================================

  entry_vec_t lc_miss;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      lc_miss[i] = lc_q[i] && settled_q[i] && dep_clear[i] && !hit_q[i] && !phase_wait[i];
    end
  end

  stk_sched_policy #(
      .DEPTH(DEPTH)
  ) u_policy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (sched_cfg_i),
      .t_faw_i     (t_faw_i),
      .enq_onehot_i(enq_onehot),
      .pend_i      (pend_q),
      .lc_i        (lc_q),
      .read_i      (entry_is_read),
      .lc_miss_i   (lc_miss),
      .wr_fire_i   (col_fire && !col_is_rd),
      .act_fire_i  (act_fire),
      .act_chosen_i(act_chosen),
      .aged_o      (aged),
      .write_mode_o(write_mode),
      .act_hold_o  (act_hold)
  );

  stk_sched_resv #(
      .DEPTH(DEPTH)
  ) u_resv (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lc_pass_max_i   (sched_cfg_i.lc_pass_max),
      .oldest_aged_i   (age_grant[SEL_RESV]),
      .first_i         (age_first),
      .enq_onehot_i    (enq_onehot),
      .pend_i          (pend_q),
      .bank_i          (bank_q),
      .lc_i            (lc_q),
      .hit_i           (hit_q),
      .rmw_i           (entry_is_rmw),
      .phase_read_i    (phase_read),
      .phase_wait_i    (phase_wait),
      .phase_write_i   (phase_write),
      .bank_open_i     (entry_bank_open),
      .rmw_slot_avail_i(rmw_slot_avail),
      .col_grant_i     (col_grant),
      .row_pass_fire_i (row_pass_fire),
      .col_block_o     (resv_col_block),
      .row_block_o     (resv_row_block),
      .row_pass_o      (resv_row_pass)
  );

  // ==========================================================================
  // Entry updates
  // ==========================================================================

  // ---- Dependency compare ----------------------------------------------------
  // Every pending entry other than the staged one is older than it. Entries
  // whose final command issues in this cycle are left out.

  entry_vec_t stage_match;
  entry_vec_t stage_dep;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      stage_match[i] = pend_q[i] && (32'(stage_index_q) != i) &&
          (bank_q[i] == stage_q.bank) && (row_q[i] == stage_q.row) &&
          (column_q[i] == stage_q.column) &&
          !((stage_q.kind == KIND_READ) && (kind_q[i] == KIND_READ));
    end
  end

  assign stage_dep = stage_match & ~release_vec;

  // ---- Row-hit update --------------------------------------------------------
  // The staged entry starts from the bank state, which holds every command
  // before this cycle, and takes this cycle's commands like every other entry.

  logic       [NUM_BANKS-1:0] bank_close;
  entry_vec_t                 hit_next;

  always_comb begin
    bank_close = row_close;
    if (col_fire && col_ap) begin
      bank_close[col_bank] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      logic hit_base;
      hit_base = (stage_valid_q && (32'(stage_index_q) == i)) ? stage_state_hit : hit_q[i];
      if (act_fire && (bank_q[i] == act_bank)) begin
        hit_next[i] = (row_q[i] == act_row);
      end else if (bank_close[bank_q[i]]) begin
        hit_next[i] = 1'b0;
      end else begin
        hit_next[i] = hit_base;
      end
    end
  end

  // ---- Control state ---------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q   <= '0;
      pend_q    <= '0;
      settled_q <= '0;
      hit_q     <= '0;
      lc_q      <= '0;
      scrub_q   <= '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        dep_q[i]   <= '0;
        kind_q[i]  <= KIND_READ;
        phase_q[i] <= PHASE_READ;
      end
    end else begin
      alloc_q <= (alloc_q & ~read_done_vec) | enq_onehot;
      if (wbuf_free_i.valid) begin
        alloc_q[wbuf_free_i.entry[IDX_W-1:0]] <= 1'b0;
      end
      pend_q <= (pend_q & ~release_vec) | enq_onehot;
      hit_q  <= hit_next & ~enq_onehot;
      if (enq_fire) begin
        lc_q[enq_index_q]    <= enq_req_i.lc;
        scrub_q[enq_index_q] <= enq_req_i.scrub;
      end
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (enq_onehot[i]) begin
          settled_q[i] <= 1'b0;
          dep_q[i]     <= '0;
          kind_q[i]    <= enq_kind;
          phase_q[i]   <= enq_req_i.write && !enq_req_i.partial ? PHASE_WRITE : PHASE_READ;
        end else if (stage_valid_q && (32'(stage_index_q) == i)) begin
          settled_q[i] <= 1'b1;
          dep_q[i]     <= stage_dep;
        end else begin
          dep_q[i] <= dep_q[i] & ~release_vec;
        end
        if (rmw_read_vec[i]) begin
          phase_q[i] <= PHASE_WAIT;
        end
        if (rmw_done_i.valid && !rmw_done_i.skip && (32'(rmw_done_i.entry) == i)) begin
          phase_q[i] <= PHASE_WRITE;
        end
      end
    end
  end

  // ---- Entry fields ----------------------------------------------------------
  // Address and tag fields are data and carry no reset, because they are
  // only read while the entry is allocated.

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (enq_onehot[i]) begin
        bank_q[i]   <= {enq_req_i.bank_group, enq_req_i.bank};
        row_q[i]    <= enq_req_i.row;
        column_q[i] <= enq_req_i.column;
        port_q[i]   <= enq_req_i.port;
        slot_q[i]   <= enq_req_i.slot;
        tenant_q[i] <= enq_req_i.tenant;
      end
      if (rmw_read_vec[i]) begin
        rmw_slot_q[i] <= RMW_SLOT_W'(rmw_free_index);
      end
    end
  end

  // ==========================================================================
  // Credits
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q   <= CREDIT_W'(RSP_CREDITS);
      rmw_busy_q <= '0;
    end else begin
      credit_q <= credit_q - CREDIT_W'(rd_plain_fire) + CREDIT_W'(rsp_credit_return_i);
      if (rmw_free_i.valid) begin
        rmw_busy_q[rmw_free_i.slot[RMW_IDX_W-1:0]] <= 1'b0;
      end
      if (rmw_read_fire) begin
        rmw_busy_q[rmw_free_index] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Read return
  // ==========================================================================

  tag_t push_tag;
  logic rdret_empty;

  always_comb begin
    push_tag = '0;
    push_tag.rmw = col_is_rmw;
    push_tag.port = col_port;
    push_tag.slot = col_rsp_slot;
    push_tag.entry = ENTRY_W'(col_index);
    push_tag.rmw_slot = col_is_rmw ? RMW_SLOT_W'(rmw_free_index) : '0;
    push_tag.scrub = col_scrub;
    push_tag.loc = '{
        bank_group: col_bank[BANK_ID_W-1:BA_W],
        bank: col_bank[BA_W-1:0],
        row: col_row,
        column: col_column
    };
  end

  stk_sched_rdret #(
      .tag_t (tag_t),
      .MAX_RL(MAX_RL)
  ) u_rdret (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (col_fire && col_is_rd),
      .push_tag_i(push_tag),
      .rl_i      (rl_i),
      .valid_o   (rd_return_valid_o),
      .tag_o     (rd_return_tag_o),
      .empty_o   (rdret_empty)
  );

  // ==========================================================================
  // Status
  // ==========================================================================

  assign busy_o = |pend_q;
  assign idle_o = (alloc_q == '0) && rdret_empty;

  // ---- Occupancy -------------------------------------------------------------
  // Counted from alloc_q and this cycle's enqueue, so a count can trail a
  // release by one cycle but never an enqueue. Scrub entries belong to no
  // tenant and count only as used entries.

  logic [    NUM_BANKS-1:0] bank_pending_q;
  logic [ENTRY_COUNT_W-1:0] tenant_count_q [NUM_TENANTS];
  logic [ENTRY_COUNT_W-1:0] free_count_q;
  logic [ENTRY_COUNT_W-1:0] tenant_count   [NUM_TENANTS];
  logic [ENTRY_COUNT_W-1:0] used_count;

  always_comb begin
    used_count = ENTRY_COUNT_W'(enq_fire);
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      tenant_count[t] = ENTRY_COUNT_W'(enq_fire && !enq_req_i.scrub &&
                                       (32'(enq_req_i.tenant) == t));
    end
    for (int unsigned i = 0; i < DEPTH; i++) begin
      used_count = used_count + ENTRY_COUNT_W'(alloc_q[i]);
      for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
        tenant_count[t] = tenant_count[t] +
            ENTRY_COUNT_W'(alloc_q[i] && !scrub_q[i] && (32'(tenant_q[i]) == t));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_pending_q <= '0;
      free_count_q   <= ENTRY_COUNT_W'(DEPTH);
      for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
        tenant_count_q[t] <= '0;
      end
    end else begin
      bank_pending_q <= bank_pending;
      free_count_q   <= ENTRY_COUNT_W'(DEPTH) - used_count;
      tenant_count_q <= tenant_count;
    end
  end

  assign bank_pending_o = bank_pending_q;
  assign tenant_count_o = tenant_count_q;
  assign free_count_o   = free_count_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [IDX_W-1:0] rmw_done_index;
  logic [IDX_W-1:0] wbuf_free_index;

  assign rmw_done_index  = rmw_done_i.entry[IDX_W-1:0];
  assign wbuf_free_index = wbuf_free_i.entry[IDX_W-1:0];

  // ---- Handshakes and events -------------------------------------------------
  a_enq_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_valid_i |-> enq_ready_o);
  a_enq_entry_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_ready_o |-> !alloc_q[enq_index_q]);
  a_rmw_done_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rmw_done_i.valid |-> pend_q[rmw_done_index] && phase_wait[rmw_done_index]);
  a_skip_scrub :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rmw_done_i.valid && rmw_done_i.skip) |-> scrub_q[rmw_done_index]);
  a_wbuf_free_not_skip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wbuf_free_i.valid && rmw_done_i.valid && rmw_done_i.skip) |->
      (wbuf_free_index != rmw_done_index));
  a_wbuf_free_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wbuf_free_i.valid |-> alloc_q[wbuf_free_index] && !pend_q[wbuf_free_index] &&
      !entry_is_read[wbuf_free_index]);
  a_rmw_free_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rmw_free_i.valid |-> rmw_busy_q[rmw_free_i.slot[RMW_IDX_W-1:0]]);

  // ---- Picks -----------------------------------------------------------------
  a_col_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(col_grant));
  a_row_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(row_grant));
  a_col_pick_when_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|col_request) |-> col_fire);
  a_col_not_masked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) col_fire |-> !col_block[col_bank]);
  a_col_no_dependency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (col_grant & ~dep_clear) == '0);
  a_col_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (col_grant & ~(pend_q & settled_q)) == '0);
  a_col_open_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) col_fire |-> bank_state_i[col_bank].open);
  a_no_issue_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (row_cmd_o.valid || col_cmd_o.valid) |-> (enable_i && !hold_i));
  a_col_row_same_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (col_fire && row_cmd_o.valid && (row_cmd_o.op inside {ROW_PRE, ROW_REFPB})) |->
      ({row_cmd_o.bank_group, row_cmd_o.bank} != col_bank));
  a_col_row_all_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (row_cmd_o.valid && (row_cmd_o.op inside {ROW_PREA, ROW_REFAB})) |-> !col_fire);

  // ---- Policies --------------------------------------------------------------
  a_col_aged_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((col_request & aged) != '0) |-> ((col_grant & aged) != '0));
  a_col_resv_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (col_grant & resv_col_block) == '0);
  a_row_resv_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (row_grant & resv_row_block) == '0);
  a_resv_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (age_request[SEL_RESV] != '0) |-> (age_grant[SEL_RESV] != '0));
  a_tenant_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free_count_q) <= DEPTH);

  // ---- Credits ---------------------------------------------------------------
  a_rd_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_plain_fire |-> credit_avail);
  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credit_q) <= RSP_CREDITS);
  a_credit_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_credit_return_i |-> (32'(credit_q) < RSP_CREDITS) || rd_plain_fire);
  a_rmw_read_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rmw_read_fire |-> rmw_slot_avail);

  // ---- Same-address order ----------------------------------------------------
  // A settled entry depends on every older pending entry of its line unless
  // both are plain reads. A dependency only names an older pending entry.
  entry_vec_t dep_missing;
  entry_vec_t dep_stray;
  entry_vec_t hit_wrong;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      entry_vec_t older_i;
      entry_vec_t same_line_i;
      for (int unsigned j = 0; j < DEPTH; j++) begin
        older_i[j] = (j < i) ? age_first[j][i] : ((j > i) && !age_first[i][j]);
        same_line_i[j] = pend_q[j] && (bank_q[j] == bank_q[i]) && (row_q[j] == row_q[i]) &&
            (column_q[j] == column_q[i]) && !(entry_is_read[i] && entry_is_read[j]);
      end
      dep_missing[i] = pend_q[i] && settled_q[i] && ((same_line_i & older_i & ~dep_q[i]) != '0);
      dep_stray[i] = pend_q[i] && ((dep_q[i] & ~(pend_q & older_i)) != '0);
      hit_wrong[i]   = pend_q[i] && settled_q[i] && (hit_q[i] != (bank_state_i[bank_q[i]].open &&
          (bank_state_i[bank_q[i]].row == row_q[i])));
    end
  end

  a_dep_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dep_missing == '0);
  a_dep_older_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dep_stray == '0);
  a_pend_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pend_q & ~alloc_q) == '0);
  a_hit_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_wrong == '0);
`endif

endmodule
