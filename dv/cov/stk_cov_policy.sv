// ============================================================================
// stk_cov_policy.sv
// Write batching cover points
// ============================================================================

module stk_cov_policy (
    input logic clk_i,
    input logic rst_ni,
    input logic write_mode_q,
    input logic lc_force_q,
    input logic enter_high,
    input logic enter_no_read,
    input logic write_aged,
    input logic leave_empty,
    input logic leave_low,
    input logic act_hold_o
);
  logic entering;
  logic leaving;

  assign entering = !lc_force_q && !write_mode_q && (enter_high || enter_no_read || write_aged);
  assign leaving  = !lc_force_q && write_mode_q && (leave_empty || leave_low);

  c_batch_start_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entering && enter_high);
  c_batch_start_no_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entering && enter_no_read);
  c_batch_start_aged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entering && write_aged);
  c_batch_end_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) leaving && leave_empty);
  c_batch_end_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni) leaving && !leave_empty && leave_low);
  c_batch_end_lc_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lc_force_q && write_mode_q);
  c_act_held_for_lc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) act_hold_o);
endmodule

bind stk_sched_policy stk_cov_policy u_cov_policy (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .write_mode_q (write_mode_q),
    .lc_force_q   (lc_force_q),
    .enter_high   (32'(wr_count_q) >= 32'(cfg_i.wr_high)),
    .enter_no_read((rd_count_q == '0) && (wr_count_q != '0)),
    .write_aged   (write_aged),
    .leave_empty  (wr_count_q == '0),
    .leave_low    ((32'(wr_count_q) <= 32'(cfg_i.wr_low)) && (batch_q >= cfg_i.wr_min_batch)),
    .act_hold_o   (act_hold_o)
);
