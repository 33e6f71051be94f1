// ============================================================================
// stk_sched_fv.sv
// Formal harness: order, loss and duplication checks
// ============================================================================

module stk_sched_fv
  import stk_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  enable_i,
    input logic                  hold_i,
    input logic                  enq_valid_i,
    input stk_chan_req_t         enq_req_i,
    input stk_bank_state_t       bank_state_i       [NUM_BANKS],
    input stk_bank_ready_t       ready_now_i        [NUM_BANKS],
    input stk_bank_ready_t       ready_next_i       [NUM_BANKS],
    input stk_chan_ready_t       chan_now_i,
    input stk_chan_ready_t       chan_next_i,
    input stk_ref_req_t          ref_req_i,
    input logic                  rsp_credit_return_i,
    input stk_entry_evt_t        wbuf_free_i,
    input stk_rmw_done_t         rmw_done_i,
    input stk_sched_cfg_t        sched_cfg_i,
    input logic            [7:0] t_faw_i
);

  // Four entries, two RMW slots and two response credits. Bank state,
  // readiness, refresh, hold and enable are left free, so the checks hold
  // for every behaviour of the timing checker and refresh unit.
  localparam stk_cfg_t CFG = stk_fv_pkg::fv_cfg(.queue_depth(4), .chan_rsp_depth(2), .rmw_depth(2));

  localparam int unsigned DEPTH = CFG.queue_depth;
  localparam int unsigned IDX_W = 2;

  typedef enum logic [1:0] {
    SH_READ  = 2'd0,
    SH_WRITE = 2'd1,
    SH_RMW   = 2'd2
  } sh_kind_e;

  logic                              enq_ready;
  logic          [      ENTRY_W-1:0] enq_entry;
  stk_row_cmd_t                      row_cmd;
  stk_col_cmd_t                      col_cmd;
  stk_wr_issue_t                     wr_issue;
  stk_rmw_evt_t                      rmw_free;
  logic                              rd_return_valid;
  stk_rd_tag_t                       rd_return_tag;
  logic                              idle;
  logic                              busy;
  logic          [    NUM_BANKS-1:0] bank_pending;
  logic          [ENTRY_COUNT_W-1:0] tenant_count    [NUM_TENANTS];
  logic          [ENTRY_COUNT_W-1:0] free_count;

  stk_sched #(
      .CFG  (CFG),
      .req_t(stk_chan_req_t),
      .tag_t(stk_rd_tag_t)
  ) dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable_i),
      .hold_i             (hold_i),
      .enq_valid_i        (enq_valid_i),
      .enq_req_i          (enq_req_i),
      .enq_ready_o        (enq_ready),
      .enq_entry_o        (enq_entry),
      .bank_state_i       (bank_state_i),
      .ready_now_i        (ready_now_i),
      .ready_next_i       (ready_next_i),
      .chan_now_i         (chan_now_i),
      .chan_next_i        (chan_next_i),
      .ref_req_i          (ref_req_i),
      .close_i            ('0),
      .row_cmd_o          (row_cmd),
      .col_cmd_o          (col_cmd),
      .idle_close_i       (8'd0),
      .rl_i               (6'd2),
      .sched_cfg_i        (sched_cfg_i),
      .t_faw_i            (t_faw_i),
      .rsp_credit_return_i(rsp_credit_return_i),
      .rmw_free_i         (rmw_free),
      .wbuf_free_i        (wbuf_free_i),
      .wr_issue_o         (wr_issue),
      .rmw_done_i         (rmw_done_i),
      .rd_return_valid_o  (rd_return_valid),
      .rd_return_tag_o    (rd_return_tag),
      .idle_o             (idle),
      .busy_o             (busy),
      .bank_pending_o     (bank_pending),
      .tenant_count_o     (tenant_count),
      .free_count_o       (free_count)
  );

  // ==========================================================================
  // Shadow queue
  // ==========================================================================
  // Written from the ports with the ordering rule applied in the enqueue
  // cycle. The issued entry is the column picker's grant, and its address is
  // checked against the column command.

  logic     [     DEPTH-1:0] sh_pend_q;
  logic     [     DEPTH-1:0] sh_held_q;
  logic     [     DEPTH-1:0] sh_rmw_read_q;
  logic     [     DEPTH-1:0] sh_merged_q;
  logic     [     DEPTH-1:0] sh_scrub_q;
  logic                      skip;
  logic     [     DEPTH-1:0] sh_block_q    [DEPTH];
  sh_kind_e                  sh_kind_q     [DEPTH];
  logic     [ BANK_ID_W-1:0] sh_bank_q     [DEPTH];
  logic     [     ROW_W-1:0] sh_row_q      [DEPTH];
  logic     [     COL_W-1:0] sh_column_q   [DEPTH];
  logic     [RMW_SLOT_W-1:0] sh_rmw_slot_q [DEPTH];
  logic     [           2:0] sh_reads_q;
  logic     [     DEPTH-1:0] sh_waited_q;

  logic                      enq_fire;
  logic     [     IDX_W-1:0] enq_index;
  sh_kind_e                  enq_kind;
  logic     [ BANK_ID_W-1:0] enq_bank;
  logic                      col_fire;
  logic     [     IDX_W-1:0] col_index;
  logic                      col_rd;
  logic                      col_final;
  logic     [     DEPTH-1:0] final_vec;
  logic     [     IDX_W-1:0] free_index;
  logic     [     IDX_W-1:0] done_index;

  assign enq_fire   = enq_valid_i && enq_ready;
  assign enq_index  = enq_entry[IDX_W-1:0];
  assign enq_kind   = !enq_req_i.write ? SH_READ : (enq_req_i.partial ? SH_RMW : SH_WRITE);
  assign enq_bank   = {enq_req_i.bank_group, enq_req_i.bank};
  assign col_fire   = col_cmd.valid;
  assign col_index  = dut.col_index;
  assign col_rd     = (col_cmd.op == COL_RD) || (col_cmd.op == COL_RDA);
  assign col_final  = col_fire && (!col_rd || (sh_kind_q[col_index] == SH_READ));
  assign free_index = wbuf_free_i.entry[IDX_W-1:0];
  assign done_index = rmw_done_i.entry[IDX_W-1:0];
  assign skip       = rmw_done_i.valid && rmw_done_i.skip;

  always_comb begin
    final_vec = '0;
    final_vec[col_index] = col_final;
    if (skip) begin
      final_vec[done_index] = 1'b1;
    end
  end

  // stk_rmw frees the old-data slot together with the write-buffer line, or
  // at the skip of a scrub
  always_comb begin
    rmw_free       = '0;
    rmw_free.valid = (wbuf_free_i.valid && (sh_kind_q[free_index] == SH_RMW)) || skip;
    rmw_free.slot  = skip ? dut.rmw_slot_q[done_index] : sh_rmw_slot_q[free_index];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_pend_q     <= '0;
      sh_held_q     <= '0;
      sh_rmw_read_q <= '0;
      sh_merged_q   <= '0;
      sh_scrub_q    <= '0;
      sh_reads_q    <= '0;
      sh_waited_q   <= '0;
      for (int unsigned e = 0; e < DEPTH; e++) begin
        sh_block_q[e]    <= '0;
        sh_kind_q[e]     <= SH_READ;
        sh_bank_q[e]     <= '0;
        sh_row_q[e]      <= '0;
        sh_column_q[e]   <= '0;
        sh_rmw_slot_q[e] <= '0;
      end
    end else begin
      sh_reads_q <= sh_reads_q + 3'(col_fire && col_rd && (sh_kind_q[col_index] == SH_READ)) -
          3'(rsp_credit_return_i);
      for (int unsigned e = 0; e < DEPTH; e++) begin
        sh_block_q[e] <= sh_block_q[e] & ~final_vec;
      end
      if (col_final) begin
        sh_pend_q[col_index] <= 1'b0;
        if (sh_kind_q[col_index] == SH_READ) begin
          sh_held_q[col_index] <= 1'b0;
        end
      end
      if (col_fire && col_rd && (sh_kind_q[col_index] == SH_RMW)) begin
        sh_rmw_read_q[col_index] <= 1'b1;
      end
      if (wr_issue.valid) begin
        sh_rmw_slot_q[col_index] <= wr_issue.rmw_slot;
      end
      if (rmw_done_i.valid) begin
        sh_merged_q[done_index] <= 1'b1;
      end
      if (skip) begin
        sh_pend_q[done_index] <= 1'b0;
        sh_held_q[done_index] <= 1'b0;
      end
      for (int unsigned e = 0; e < DEPTH; e++) begin
        if (sh_block_q[e] != '0) begin
          sh_waited_q[e] <= 1'b1;
        end
      end
      if (wbuf_free_i.valid) begin
        sh_held_q[free_index] <= 1'b0;
      end
      if (enq_fire) begin
        sh_pend_q[enq_index]     <= 1'b1;
        sh_held_q[enq_index]     <= 1'b1;
        sh_rmw_read_q[enq_index] <= 1'b0;
        sh_merged_q[enq_index]   <= 1'b0;
        sh_scrub_q[enq_index]    <= enq_req_i.scrub;
        sh_kind_q[enq_index]     <= enq_kind;
        sh_bank_q[enq_index]     <= enq_bank;
        sh_row_q[enq_index]      <= enq_req_i.row;
        sh_column_q[enq_index]   <= enq_req_i.column;
        sh_waited_q[enq_index]   <= 1'b0;
        for (int unsigned k = 0; k < DEPTH; k++) begin
          sh_block_q[enq_index][k] <= (k != 32'(enq_index)) && sh_pend_q[k] && !final_vec[k] &&
              (sh_bank_q[k] == enq_bank) && (sh_row_q[k] == enq_req_i.row) &&
              (sh_column_q[k] == enq_req_i.column) &&
              !((enq_kind == SH_READ) && (sh_kind_q[k] == SH_READ));
        end
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  always_comb begin
    if (rst_ni) begin
      // two banks, two rows and two columns, so lines collide often
      assume (enq_req_i.bank_group == '0 && enq_req_i.bank[BA_W-1:1] == '0 &&
              enq_req_i.row[ROW_W-1:1] == '0 && enq_req_i.column[COL_W-1:1] == '0);
      // admission grants only while a free entry is shown
      assume (!enq_valid_i || enq_ready);
      // the old line of an RMW comes back once, after its read
      assume (!rmw_done_i.valid || (32'(rmw_done_i.entry) < DEPTH && sh_pend_q[done_index] &&
              sh_kind_q[done_index] == SH_RMW && sh_rmw_read_q[done_index] &&
              !sh_merged_q[done_index]));
      // a write-buffer line is freed once, after its write
      assume (!wbuf_free_i.valid || (32'(wbuf_free_i.entry) < DEPTH && sh_held_q[free_index] &&
              !sh_pend_q[free_index] && sh_kind_q[free_index] != SH_READ));
      // a response credit comes back only for a read that took one
      assume (!rsp_credit_return_i || sh_reads_q != '0);
      // a scrub is a partial write, and only a scrub is skipped, never in the
      // cycle its old-data slot would also be freed by a write
      assume (!enq_req_i.scrub || (enq_req_i.write && enq_req_i.partial));
      assume (!skip || sh_scrub_q[done_index]);
      assume (!(skip && wbuf_free_i.valid && (sh_kind_q[free_index] == SH_RMW)));
    end
  end

  // The run starts in reset
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The same properties run in simulation as concurrent assertions in the
  // scheduler (a_col_no_dependency, a_dep_complete, a_col_pending,
  // a_enq_entry_free) and as scoreboard checks in the unit testbench.

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // same-address order
      if (col_fire) begin
        a_order : assert (sh_block_q[col_index] == '0);
      end

      // no duplicate: every command belongs to a queued entry in the right phase
      if (col_fire) begin
        a_issue_pending : assert (sh_pend_q[col_index]);
        a_issue_phase :
        assert (col_rd ? ((sh_kind_q[col_index] == SH_READ) ||
                          (sh_kind_q[col_index] == SH_RMW && !sh_rmw_read_q[col_index])) :
                         ((sh_kind_q[col_index] == SH_WRITE) ||
                          (sh_kind_q[col_index] == SH_RMW && sh_merged_q[col_index])));
        a_issue_address :
        assert ({col_cmd.bank_group, col_cmd.bank} == sh_bank_q[col_index] &&
                col_cmd.column == sh_column_q[col_index]);
      end
      a_wr_issue : assert (wr_issue.valid == (col_fire && !col_rd));
      if (wr_issue.valid) begin
        a_wr_entry : assert (32'(wr_issue.entry) == 32'(col_index));
        a_wr_rmw : assert (wr_issue.rmw == (sh_kind_q[col_index] == SH_RMW));
      end

      // no loss: a free entry is never one still held, and every queued
      // entry is still in the queue with its own address
      if (enq_ready) begin
        a_enq_range : assert (32'(enq_entry) < DEPTH);
        a_enq_free : assert (!sh_held_q[enq_index]);
      end
      a_busy : assert (busy == (sh_pend_q != '0));

      // a registered row command issues only in the bank state it needs
      if (row_cmd.valid && (row_cmd.op == ROW_PRE)) begin
        a_row_pre_open : assert (bank_state_i[{row_cmd.bank_group, row_cmd.bank}].open);
      end
      if (row_cmd.valid && (row_cmd.op inside {ROW_ACT, ROW_REFPB})) begin
        a_row_act_closed : assert (!bank_state_i[{row_cmd.bank_group, row_cmd.bank}].open);
      end
    end
  end

  // ---- Reachability ----------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      c_read_after_wait : cover (col_final && col_rd && sh_waited_q[col_index]);
      c_write_after_wait :
      cover (col_final && !col_rd && sh_waited_q[col_index] && sh_kind_q[col_index] == SH_WRITE);
      c_rmw_write_after_wait : cover (wr_issue.valid && wr_issue.rmw && sh_waited_q[col_index]);
      c_queue_full : cover (sh_pend_q == '1);
      c_row_pre_dropped :
      cover (dut.u_select.u_row.cmd_q.valid && (dut.u_select.u_row.cmd_q.op == ROW_PRE) &&
             enable_i && !hold_i && ready_now_i[dut.u_select.u_row.cmd_q.bank].pre.ok &&
             !bank_state_i[dut.u_select.u_row.cmd_q.bank].open);
    end
  end

  for (genvar e = 0; e < DEPTH; e++) begin : g_kept
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        a_kept : assert (sh_pend_q[e] == dut.pend_q[e]);
        if (sh_pend_q[e]) begin
          a_kept_address :
          assert (dut.bank_q[e] == sh_bank_q[e] && dut.row_q[e] == sh_row_q[e] &&
                  dut.column_q[e] == sh_column_q[e]);
        end
      end
    end
  end

endmodule
