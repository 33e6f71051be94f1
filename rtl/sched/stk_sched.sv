// ============================================================================
// stk_sched.sv
// Channel scheduler: queue, pickers and read return
// ============================================================================

module stk_sched
  import stk_pkg::*;
  import stk_sched_pkg::*;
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
    input  logic                     [    NUM_BANKS-1:0] close_i,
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
  // Parameters
  // ==========================================================================

  localparam int unsigned DEPTH = CFG.queue_depth;
  localparam int unsigned IDX_W = stk_clog2(DEPTH);
  localparam int unsigned RMW_DEPTH = CFG.rmw_depth;
  localparam int unsigned RMW_IDX_W = stk_clog2(RMW_DEPTH);
  localparam int unsigned RSP_CREDITS = CFG.chan_rsp_depth;

  typedef logic [DEPTH-1:0] entry_vec_t;

  // ==========================================================================
  // Signals between the parts
  // ==========================================================================

  // Entry state
  logic                                    enq_fire;
  entry_vec_t                              enq_onehot;
  logic        [     IDX_W-1:0]            enq_index_q;
  entry_vec_t                              alloc_q;
  entry_vec_t                              pend_q;
  entry_vec_t                              settled_q;
  entry_vec_t                              hit_q;
  entry_vec_t                              lc_q;
  entry_vec_t                              scrub_q;
  entry_vec_t                              dep_q           [DEPTH];
  kind_e                                   kind_q          [DEPTH];
  phase_e                                  phase_q         [DEPTH];
  bank_id_t                                bank_q          [DEPTH];
  logic        [     ROW_W-1:0]            row_q           [DEPTH];
  logic        [     COL_W-1:0]            column_q        [DEPTH];
  logic        [    PORT_W-1:0]            port_q          [DEPTH];
  logic        [RSP_SLOT_W-1:0]            slot_q          [DEPTH];
  logic        [RMW_SLOT_W-1:0]            rmw_slot_q      [DEPTH];
  stk_tenant_t                             tenant_q        [DEPTH];
  stage_t                                  stage_q;
  logic                                    stage_hit_q;

  // Views and bank summaries
  entry_vec_t                              entry_is_read;
  entry_vec_t                              entry_is_rmw;
  entry_vec_t                              phase_read;
  entry_vec_t                              phase_wait;
  entry_vec_t                              phase_write;
  entry_vec_t                              dep_clear;
  entry_vec_t                              entry_rd_ok;
  entry_vec_t                              entry_wr_ok;
  entry_vec_t                              entry_act_next;
  entry_vec_t                              entry_pre_next;
  entry_vec_t                              entry_bank_open;
  logic        [    SLOT_W-1:0]            entry_rd_slot   [DEPTH];
  logic        [    SLOT_W-1:0]            entry_wr_slot   [DEPTH];
  logic                                    rmw_slot_avail;
  logic        [ RMW_IDX_W-1:0]            rmw_free_index;
  logic        [ NUM_BANKS-1:0]            bank_pending;
  logic        [ NUM_BANKS-1:0]            bank_hit;
  logic        [ NUM_BANKS-1:0]            bank_keep;
  logic        [ NUM_BANKS-1:0]            bank_two_hits;

  // Picked entry and row command
  logic                                    act_fire;
  bank_id_t                                act_bank;
  logic        [     ROW_W-1:0]            act_row;
  logic        [ NUM_BANKS-1:0]            row_close;
  logic        [ NUM_BANKS-1:0]            bank_close;
  logic                                    row_pass_fire;
  logic                                    act_chosen;
  entry_vec_t                              col_grant;
  logic        [   SELECTS-1:0][DEPTH-1:0] age_grant;
  entry_vec_t                              age_first       [DEPTH];
  logic                                    col_fire;
  logic                                    col_is_rd;
  logic                                    col_is_rmw;
  logic                                    col_ap;
  logic                                    col_scrub;
  logic        [     IDX_W-1:0]            col_index;
  bank_id_t                                col_bank;
  logic        [     COL_W-1:0]            col_column;
  logic        [    PORT_W-1:0]            col_port;
  logic        [RSP_SLOT_W-1:0]            col_rsp_slot;
  logic        [RMW_SLOT_W-1:0]            col_rmw_slot;
  logic        [     ROW_W-1:0]            col_row;

  // Issue effects and credits
  entry_vec_t                              release_vec;
  entry_vec_t                              read_done_vec;
  entry_vec_t                              rmw_read_vec;
  logic                                    rd_plain_fire;
  logic                                    rmw_read_fire;
  logic                                    credit_avail;
  logic        [ RMW_DEPTH-1:0]            rmw_busy_q;
  logic                                    rdret_empty;

  // Policy state
  entry_vec_t                              aged;
  logic                                    write_mode;
  logic                                    act_hold;
  entry_vec_t                              resv_col_block;
  entry_vec_t                              resv_row_block;
  entry_vec_t                              resv_row_pass;

  // ==========================================================================
  // Entry state and enqueue
  // ==========================================================================

  // The row-hit bits follow every close of a bank, including the PREA that
  // the power unit issues while the scheduler is held.
  assign bank_close = row_close | close_i;

  stk_sched_entry #(
      .DEPTH    (DEPTH),
      .RMW_DEPTH(RMW_DEPTH),
      .req_t    (req_t)
  ) u_entry (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enq_valid_i   (enq_valid_i),
      .enq_req_i     (enq_req_i),
      .bank_state_i  (bank_state_i),
      .enq_ready_o   (enq_ready_o),
      .enq_entry_o   (enq_entry_o),
      .enq_fire      (enq_fire),
      .enq_onehot    (enq_onehot),
      .enq_index_q   (enq_index_q),
      .alloc_q       (alloc_q),
      .pend_q        (pend_q),
      .settled_q     (settled_q),
      .hit_q         (hit_q),
      .lc_q          (lc_q),
      .scrub_q       (scrub_q),
      .dep_q         (dep_q),
      .kind_q        (kind_q),
      .phase_q       (phase_q),
      .bank_q        (bank_q),
      .row_q         (row_q),
      .column_q      (column_q),
      .port_q        (port_q),
      .slot_q        (slot_q),
      .rmw_slot_q    (rmw_slot_q),
      .tenant_q      (tenant_q),
      .stage_q       (stage_q),
      .stage_hit_q   (stage_hit_q),
      .act_fire      (act_fire),
      .act_bank      (act_bank),
      .act_row       (act_row),
      .row_close     (bank_close),
      .col_fire      (col_fire),
      .col_ap        (col_ap),
      .col_bank      (col_bank),
      .release_vec   (release_vec),
      .read_done_vec (read_done_vec),
      .rmw_read_vec  (rmw_read_vec),
      .rmw_free_index(rmw_free_index),
      .rmw_done_i    (rmw_done_i),
      .wbuf_free_i   (wbuf_free_i)
  );

  // ==========================================================================
  // Per-entry views and bank summaries
  // ==========================================================================

  stk_sched_view #(
      .DEPTH    (DEPTH),
      .RMW_DEPTH(RMW_DEPTH)
  ) u_view (
      .bank_state_i   (bank_state_i),
      .ready_now_i    (ready_now_i),
      .ready_next_i   (ready_next_i),
      .pend_q         (pend_q),
      .settled_q      (settled_q),
      .hit_q          (hit_q),
      .dep_q          (dep_q),
      .kind_q         (kind_q),
      .phase_q        (phase_q),
      .bank_q         (bank_q),
      .stage_q        (stage_q),
      .stage_hit_q    (stage_hit_q),
      .rmw_busy_q     (rmw_busy_q),
      .resv_col_block (resv_col_block),
      .entry_is_read  (entry_is_read),
      .entry_is_rmw   (entry_is_rmw),
      .phase_read     (phase_read),
      .phase_wait     (phase_wait),
      .phase_write    (phase_write),
      .dep_clear      (dep_clear),
      .entry_rd_ok    (entry_rd_ok),
      .entry_wr_ok    (entry_wr_ok),
      .entry_act_next (entry_act_next),
      .entry_pre_next (entry_pre_next),
      .entry_bank_open(entry_bank_open),
      .entry_rd_slot  (entry_rd_slot),
      .entry_wr_slot  (entry_wr_slot),
      .rmw_slot_avail (rmw_slot_avail),
      .rmw_free_index (rmw_free_index),
      .bank_pending   (bank_pending),
      .bank_hit       (bank_hit),
      .bank_keep      (bank_keep),
      .bank_two_hits  (bank_two_hits)
  );

  // ==========================================================================
  // Pickers and the picked entry
  // ==========================================================================

  logic issue_enable;

  assign issue_enable = enable_i && !hold_i;

  stk_sched_select #(
      .DEPTH(DEPTH)
  ) u_select (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_enable   (issue_enable),
      .bank_state_i   (bank_state_i),
      .ready_now_i    (ready_now_i),
      .ready_next_i   (ready_next_i),
      .chan_now_i     (chan_now_i),
      .chan_next_i    (chan_next_i),
      .ref_req_i      (ref_req_i),
      .idle_close_i   (idle_close_i),
      .row_cmd_o      (row_cmd_o),
      .col_cmd_o      (col_cmd_o),
      .enq_fire       (enq_fire),
      .enq_index_q    (enq_index_q),
      .pend_q         (pend_q),
      .settled_q      (settled_q),
      .hit_q          (hit_q),
      .lc_q           (lc_q),
      .scrub_q        (scrub_q),
      .bank_q         (bank_q),
      .row_q          (row_q),
      .column_q       (column_q),
      .port_q         (port_q),
      .slot_q         (slot_q),
      .rmw_slot_q     (rmw_slot_q),
      .entry_is_read  (entry_is_read),
      .entry_is_rmw   (entry_is_rmw),
      .phase_read     (phase_read),
      .phase_wait     (phase_wait),
      .phase_write    (phase_write),
      .dep_clear      (dep_clear),
      .entry_rd_ok    (entry_rd_ok),
      .entry_wr_ok    (entry_wr_ok),
      .entry_act_next (entry_act_next),
      .entry_pre_next (entry_pre_next),
      .entry_bank_open(entry_bank_open),
      .entry_rd_slot  (entry_rd_slot),
      .entry_wr_slot  (entry_wr_slot),
      .rmw_slot_avail (rmw_slot_avail),
      .queue_pending  (busy_o),
      .bank_pending   (bank_pending),
      .bank_hit       (bank_hit),
      .bank_keep      (bank_keep),
      .bank_two_hits  (bank_two_hits),
      .aged           (aged),
      .write_mode     (write_mode),
      .act_hold       (act_hold),
      .resv_col_block (resv_col_block),
      .resv_row_block (resv_row_block),
      .resv_row_pass  (resv_row_pass),
      .credit_avail   (credit_avail),
      .act_fire       (act_fire),
      .act_bank       (act_bank),
      .act_row        (act_row),
      .row_close      (row_close),
      .row_pass_fire  (row_pass_fire),
      .act_chosen     (act_chosen),
      .col_grant      (col_grant),
      .age_grant      (age_grant),
      .age_first      (age_first),
      .col_fire       (col_fire),
      .col_is_rd      (col_is_rd),
      .col_is_rmw     (col_is_rmw),
      .col_ap         (col_ap),
      .col_scrub      (col_scrub),
      .col_index      (col_index),
      .col_bank       (col_bank),
      .col_column     (col_column),
      .col_port       (col_port),
      .col_rsp_slot   (col_rsp_slot),
      .col_rmw_slot   (col_rmw_slot),
      .col_row        (col_row)
  );

  // ==========================================================================
  // Issue effects, credits and read return
  // ==========================================================================

  stk_sched_issue #(
      .DEPTH      (DEPTH),
      .RMW_DEPTH  (RMW_DEPTH),
      .RSP_CREDITS(RSP_CREDITS),
      .tag_t      (tag_t)
  ) u_issue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .rl_i               (rl_i),
      .entry_is_read      (entry_is_read),
      .entry_is_rmw       (entry_is_rmw),
      .phase_read         (phase_read),
      .phase_write        (phase_write),
      .rmw_free_index     (rmw_free_index),
      .col_grant          (col_grant),
      .col_fire           (col_fire),
      .col_is_rd          (col_is_rd),
      .col_is_rmw         (col_is_rmw),
      .col_scrub          (col_scrub),
      .col_index          (col_index),
      .col_bank           (col_bank),
      .col_column         (col_column),
      .col_port           (col_port),
      .col_rsp_slot       (col_rsp_slot),
      .col_rmw_slot       (col_rmw_slot),
      .col_row            (col_row),
      .release_vec        (release_vec),
      .read_done_vec      (read_done_vec),
      .rmw_read_vec       (rmw_read_vec),
      .rd_plain_fire      (rd_plain_fire),
      .rmw_read_fire      (rmw_read_fire),
      .rsp_credit_return_i(rsp_credit_return_i),
      .rmw_free_i         (rmw_free_i),
      .credit_avail       (credit_avail),
      .rmw_busy_q         (rmw_busy_q),
      .wr_issue_o         (wr_issue_o),
      .rmw_done_i         (rmw_done_i),
      .rd_return_valid_o  (rd_return_valid_o),
      .rd_return_tag_o    (rd_return_tag_o),
      .rdret_empty        (rdret_empty)
  );

  // ==========================================================================
  // Policies
  // ==========================================================================

  stk_sched_policies #(
      .DEPTH(DEPTH)
  ) u_policies (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sched_cfg_i    (sched_cfg_i),
      .t_faw_i        (t_faw_i),
      .enq_onehot     (enq_onehot),
      .pend_q         (pend_q),
      .settled_q      (settled_q),
      .hit_q          (hit_q),
      .lc_q           (lc_q),
      .bank_q         (bank_q),
      .entry_is_read  (entry_is_read),
      .entry_is_rmw   (entry_is_rmw),
      .phase_read     (phase_read),
      .phase_wait     (phase_wait),
      .phase_write    (phase_write),
      .dep_clear      (dep_clear),
      .entry_bank_open(entry_bank_open),
      .rmw_slot_avail (rmw_slot_avail),
      .age_grant      (age_grant),
      .age_first      (age_first),
      .col_grant      (col_grant),
      .col_fire       (col_fire),
      .col_is_rd      (col_is_rd),
      .act_fire       (act_fire),
      .act_chosen     (act_chosen),
      .row_pass_fire  (row_pass_fire),
      .aged           (aged),
      .write_mode     (write_mode),
      .act_hold       (act_hold),
      .resv_col_block (resv_col_block),
      .resv_row_block (resv_row_block),
      .resv_row_pass  (resv_row_pass)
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

  // ---- Events ----------------------------------------------------------------
  a_rmw_done_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rmw_done_i.valid |-> pend_q[rmw_done_index] && phase_wait[rmw_done_index]);
  a_wbuf_free_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wbuf_free_i.valid |-> alloc_q[wbuf_free_index] && !pend_q[wbuf_free_index] &&
      !entry_is_read[wbuf_free_index]);

  // ---- Issue -----------------------------------------------------------------
  a_no_issue_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (row_cmd_o.valid || col_cmd_o.valid) |-> (enable_i && !hold_i));
  a_tenant_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free_count_q) <= DEPTH);

  // ---- Credits ---------------------------------------------------------------
  a_rd_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_plain_fire |-> credit_avail);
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
  a_hit_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_wrong == '0);
`endif

endmodule
