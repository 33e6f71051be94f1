// ============================================================================
// stk_cov_row.sv
// Row picker choice cover points
// ============================================================================

module stk_cov_row (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  issue_enable_i,
    input logic                  ref_valid,
    input logic                  ref_urgent,
    input logic                  ref_per_bank,
    input logic                  ref_go,
    input logic                  entry_valid_i,
    input logic                  entry_open,
    input logic                  idle_choose,
    input stk_pkg::stk_row_cmd_t row_cmd_o
);
  import stk_pkg::*;

  logic entry_branch;
  logic idle_branch;

  assign entry_branch = issue_enable_i && !ref_valid && !(ref_go && !ref_per_bank) && entry_valid_i;
  assign idle_branch = issue_enable_i && !ref_valid && !(ref_go && !ref_per_bank) &&
      !entry_valid_i && idle_choose;

  c_row_urgent_refresh :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue_enable_i && ref_valid && ref_urgent);
  c_row_refresh :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      issue_enable_i && ref_valid && !ref_urgent);
  c_row_entry_act :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entry_branch && !entry_open);
  c_row_entry_pre :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entry_branch && entry_open);
  c_row_idle_close :
  cover property (@(posedge clk_i) disable iff (!rst_ni) idle_branch);
  c_row_prea_issued :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      row_cmd_o.valid && (row_cmd_o.op == ROW_PREA));
endmodule

bind stk_sched_row stk_cov_row u_cov_row (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .issue_enable_i(issue_enable_i),
    .ref_valid     (ref_choice.valid),
    .ref_urgent    (ref_req_i.urgent),
    .ref_per_bank  (ref_req_i.per_bank),
    .ref_go        (ref_go),
    .entry_valid_i (entry_valid_i),
    .entry_open    (bank_open[entry_bank_i]),
    .idle_choose   (idle_choose),
    .row_cmd_o     (row_cmd_o)
);
