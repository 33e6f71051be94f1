// ============================================================================
// stk_cov_ref.sv
// Refresh cover points
// ============================================================================

module stk_cov_ref (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         issued,
    input logic                         per_bank,
    input logic                         flush_i,
    input logic signed           [15:0] owed,
    input stk_pkg::stk_ref_req_t        ref_req_o
);
  c_ref_all_bank :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued && !per_bank);
  c_ref_per_bank :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued && per_bank);
  c_ref_urgent :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued && ref_req_o.urgent);
  c_ref_postponed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued && (owed >= 16'sd2));
  c_ref_pulled_in :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued && (owed <= 16'sd0));
  c_ref_before_power_state :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issued && flush_i);
endmodule

bind stk_ref stk_cov_ref u_cov_ref (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .issued   (issued),
    .per_bank (per_bank),
    .flush_i  (flush_i),
    .owed     (16'(owed_q)),
    .ref_req_o(ref_req_o)
);
