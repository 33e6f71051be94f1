// ============================================================================
// stk_sched_select.sv
// Row and column pickers and the picked entry
// ============================================================================

module stk_sched_select
  import stk_pkg::*;
  import stk_sched_pkg::*;
#(
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned IDX_W = stk_clog2(DEPTH)
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 issue_enable,
    // bank state and readiness
    input  stk_pkg::stk_bank_state_t                             bank_state_i   [NUM_BANKS],
    input  stk_pkg::stk_bank_ready_t                             ready_now_i    [NUM_BANKS],
    input  stk_pkg::stk_bank_ready_t                             ready_next_i   [NUM_BANKS],
    input  stk_pkg::stk_chan_ready_t                             chan_now_i,
    input  stk_pkg::stk_chan_ready_t                             chan_next_i,
    input  stk_pkg::stk_ref_req_t                                ref_req_i,
    input  logic                     [           7:0]            idle_close_i,
    // issued commands
    output stk_pkg::stk_row_cmd_t                                row_cmd_o,
    output stk_pkg::stk_col_cmd_t                                col_cmd_o,
    // enqueue
    input  logic                                                 enq_fire,
    input  logic                     [     IDX_W-1:0]            enq_index_q,
    // entry state
    input  logic                     [     DEPTH-1:0]            pend_q,
    input  logic                     [     DEPTH-1:0]            settled_q,
    input  logic                     [     DEPTH-1:0]            hit_q,
    input  logic                     [     DEPTH-1:0]            lc_q,
    input  logic                     [     DEPTH-1:0]            scrub_q,
    input  bank_id_t                                             bank_q         [    DEPTH],
    input  logic                     [     ROW_W-1:0]            row_q          [    DEPTH],
    input  logic                     [     COL_W-1:0]            column_q       [    DEPTH],
    input  logic                     [    PORT_W-1:0]            port_q         [    DEPTH],
    input  logic                     [RSP_SLOT_W-1:0]            slot_q         [    DEPTH],
    input  logic                     [RMW_SLOT_W-1:0]            rmw_slot_q     [    DEPTH],
    // per-entry views
    input  logic                     [     DEPTH-1:0]            entry_is_read,
    input  logic                     [     DEPTH-1:0]            entry_is_rmw,
    input  logic                     [     DEPTH-1:0]            phase_read,
    input  logic                     [     DEPTH-1:0]            phase_wait,
    input  logic                     [     DEPTH-1:0]            phase_write,
    input  logic                     [     DEPTH-1:0]            dep_clear,
    input  logic                     [     DEPTH-1:0]            entry_rd_ok,
    input  logic                     [     DEPTH-1:0]            entry_wr_ok,
    input  logic                     [     DEPTH-1:0]            entry_act_next,
    input  logic                     [     DEPTH-1:0]            entry_pre_next,
    input  logic                     [     DEPTH-1:0]            entry_bank_open,
    input  logic                     [    SLOT_W-1:0]            entry_rd_slot  [    DEPTH],
    input  logic                     [    SLOT_W-1:0]            entry_wr_slot  [    DEPTH],
    input  logic                                                 rmw_slot_avail,
    // bank summaries
    input  logic                                                 queue_pending,
    input  logic                     [ NUM_BANKS-1:0]            bank_pending,
    input  logic                     [ NUM_BANKS-1:0]            bank_hit,
    input  logic                     [ NUM_BANKS-1:0]            bank_keep,
    input  logic                     [ NUM_BANKS-1:0]            bank_two_hits,
    // policies and credits
    input  logic                     [     DEPTH-1:0]            aged,
    input  logic                                                 write_mode,
    input  logic                                                 act_hold,
    input  logic                     [     DEPTH-1:0]            resv_col_block,
    input  logic                     [     DEPTH-1:0]            resv_row_block,
    input  logic                     [     DEPTH-1:0]            resv_row_pass,
    input  logic                                                 credit_avail,
    // row command
    output logic                                                 act_fire,
    output bank_id_t                                             act_bank,
    output logic                     [     ROW_W-1:0]            act_row,
    output logic                     [ NUM_BANKS-1:0]            row_close,
    output logic                                                 row_pass_fire,
    output logic                                                 act_chosen,
    // grants and the age matrix
    output logic                     [     DEPTH-1:0]            col_grant,
    output logic                     [   SELECTS-1:0][DEPTH-1:0] age_grant,
    output logic                     [     DEPTH-1:0]            age_first      [    DEPTH],
    // picked entry
    output logic                                                 col_fire,
    output logic                                                 col_is_rd,
    output logic                                                 col_is_rmw,
    output logic                                                 col_ap,
    output logic                                                 col_scrub,
    output logic                     [     IDX_W-1:0]            col_index,
    output bank_id_t                                             col_bank,
    output logic                     [     COL_W-1:0]            col_column,
    output logic                     [    PORT_W-1:0]            col_port,
    output logic                     [RSP_SLOT_W-1:0]            col_rsp_slot,
    output logic                     [RMW_SLOT_W-1:0]            col_rmw_slot,
    output logic                     [     ROW_W-1:0]            col_row
);

  localparam int unsigned LEVEL_W = 2;
  localparam int unsigned ROW_LEVEL_W = 4;

  typedef logic [DEPTH-1:0] entry_vec_t;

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
  logic       [  NUM_BANKS-1:0]            col_block;
  logic       [  NUM_BANKS-1:0]            pick_block;
  logic       [    SELECTS-1:0][DEPTH-1:0] age_request;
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
      .queue_pending_i(queue_pending),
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

  entry_vec_t               col_request;
  logic       [LEVEL_W-1:0] col_level   [DEPTH];
  entry_vec_t               ap_allowed;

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

  logic [SLOT_W-1:0] col_slot;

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

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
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
`endif

endmodule
