// ============================================================================
// stk_sched_view.sv
// Per-entry views, old-data slots and bank summaries
// ============================================================================

module stk_sched_view
  import stk_pkg::*;
  import stk_sched_pkg::*;
#(
    parameter  int unsigned DEPTH     = 64,
    parameter  int unsigned RMW_DEPTH = 16,
    localparam int unsigned RMW_IDX_W = stk_clog2(RMW_DEPTH)
) (
    // bank state and readiness
    input  stk_pkg::stk_bank_state_t                 bank_state_i   [NUM_BANKS],
    input  stk_pkg::stk_bank_ready_t                 ready_now_i    [NUM_BANKS],
    input  stk_pkg::stk_bank_ready_t                 ready_next_i   [NUM_BANKS],
    // entry state
    input  logic                     [    DEPTH-1:0] pend_q,
    input  logic                     [    DEPTH-1:0] settled_q,
    input  logic                     [    DEPTH-1:0] hit_q,
    input  logic                     [    DEPTH-1:0] dep_q          [    DEPTH],
    input  kind_e                                    kind_q         [    DEPTH],
    input  phase_e                                   phase_q        [    DEPTH],
    input  bank_id_t                                 bank_q         [    DEPTH],
    input  stage_t                                   stage_q,
    input  logic                                     stage_hit_q,
    input  logic                     [RMW_DEPTH-1:0] rmw_busy_q,
    input  logic                     [    DEPTH-1:0] resv_col_block,
    // per-entry views
    output logic                     [    DEPTH-1:0] entry_is_read,
    output logic                     [    DEPTH-1:0] entry_is_rmw,
    output logic                     [    DEPTH-1:0] phase_read,
    output logic                     [    DEPTH-1:0] phase_wait,
    output logic                     [    DEPTH-1:0] phase_write,
    output logic                     [    DEPTH-1:0] dep_clear,
    output logic                     [    DEPTH-1:0] entry_rd_ok,
    output logic                     [    DEPTH-1:0] entry_wr_ok,
    output logic                     [    DEPTH-1:0] entry_act_next,
    output logic                     [    DEPTH-1:0] entry_pre_next,
    output logic                     [    DEPTH-1:0] entry_bank_open,
    output logic                     [   SLOT_W-1:0] entry_rd_slot  [    DEPTH],
    output logic                     [   SLOT_W-1:0] entry_wr_slot  [    DEPTH],
    // old-data slots
    output logic                                     rmw_slot_avail,
    output logic                     [RMW_IDX_W-1:0] rmw_free_index,
    // bank summaries
    output logic                     [NUM_BANKS-1:0] bank_pending,
    output logic                     [NUM_BANKS-1:0] bank_hit,
    output logic                     [NUM_BANKS-1:0] bank_keep,
    output logic                     [NUM_BANKS-1:0] bank_two_hits
);

  typedef logic [DEPTH-1:0] entry_vec_t;

  logic unused_stage_fields;

  assign unused_stage_fields = ^{stage_q.kind, stage_q.row, stage_q.column};

  // ==========================================================================
  // Per-entry views
  // ==========================================================================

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

  // ---- Bank summaries --------------------------------------------------------
  // bank_two_hits counts the entry in the enqueue stage as a hit when the
  // bank is open on its row, so a stream to one row keeps the row open. The
  // stage's hit is the registered stage_hit_q, because the bank state compare
  // would put the bank state input on the column command path.

  entry_vec_t hit_can_issue;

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
    if (stage_hit_q) begin
      bank_two_hits[stage_q.bank] = bank_two_hits[stage_q.bank] || seen_one[stage_q.bank];
    end
  end

endmodule
