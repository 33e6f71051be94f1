// ============================================================================
// stk_sched_policies.sv
// Age, write-mode and bank reservation policies
// ============================================================================

module stk_sched_policies
  import stk_pkg::*;
  import stk_sched_pkg::*;
#(
    parameter int unsigned DEPTH = 64
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  stk_pkg::stk_sched_cfg_t                          sched_cfg_i,
    input  logic                    [        7:0]            t_faw_i,
    // entry state and views
    input  logic                    [  DEPTH-1:0]            enq_onehot,
    input  logic                    [  DEPTH-1:0]            pend_q,
    input  logic                    [  DEPTH-1:0]            settled_q,
    input  logic                    [  DEPTH-1:0]            hit_q,
    input  logic                    [  DEPTH-1:0]            lc_q,
    input  bank_id_t                                         bank_q         [DEPTH],
    input  logic                    [  DEPTH-1:0]            entry_is_read,
    input  logic                    [  DEPTH-1:0]            entry_is_rmw,
    input  logic                    [  DEPTH-1:0]            phase_read,
    input  logic                    [  DEPTH-1:0]            phase_wait,
    input  logic                    [  DEPTH-1:0]            phase_write,
    input  logic                    [  DEPTH-1:0]            dep_clear,
    input  logic                    [  DEPTH-1:0]            entry_bank_open,
    input  logic                                             rmw_slot_avail,
    // age matrix and grants
    input  logic                    [SELECTS-1:0][DEPTH-1:0] age_grant,
    input  logic                    [  DEPTH-1:0]            age_first      [DEPTH],
    input  logic                    [  DEPTH-1:0]            col_grant,
    input  logic                                             col_fire,
    input  logic                                             col_is_rd,
    input  logic                                             act_fire,
    input  logic                                             act_chosen,
    input  logic                                             row_pass_fire,
    // policy state
    output logic                    [  DEPTH-1:0]            aged,
    output logic                                             write_mode,
    output logic                                             act_hold,
    output logic                    [  DEPTH-1:0]            resv_col_block,
    output logic                    [  DEPTH-1:0]            resv_row_block,
    output logic                    [  DEPTH-1:0]            resv_row_pass
);

  typedef logic [DEPTH-1:0] entry_vec_t;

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

endmodule
