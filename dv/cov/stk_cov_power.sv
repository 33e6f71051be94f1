// ============================================================================
// stk_cov_power.sv
// Power-state cover points
// ============================================================================

module stk_cov_power (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                  [1:0] state_q,
    input logic                  [1:0] state_d,
    input logic                        by_request_q,
    input stk_pkg::stk_row_cmd_t       cmd_o
);
  import stk_pkg::*;

  localparam logic [1:0] ACTIVE = 2'd0;
  localparam logic [1:0] ENTER = 2'd1;

  logic issue_pde;
  logic issue_pdx;
  logic issue_sre;
  logic issue_srx;
  logic entry_refresh;

  assign issue_pde = cmd_o.valid && (cmd_o.op == ROW_PDE);
  assign issue_pdx = cmd_o.valid && (cmd_o.op == ROW_PDX);
  assign issue_sre = cmd_o.valid && (cmd_o.op == ROW_SRE);
  assign issue_srx = cmd_o.valid && (cmd_o.op == ROW_SRX);
  assign entry_refresh = cmd_o.valid && (state_q == ENTER) &&
      ((cmd_o.op == ROW_REFAB) || (cmd_o.op == ROW_REFPB));

  c_pwr_down_entered :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue_pde);
  c_pwr_down_left :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue_pdx);
  c_pwr_self_entered_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue_sre && !by_request_q);
  c_pwr_self_entered_request :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue_sre && by_request_q);
  c_pwr_self_left :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue_srx);
  c_pwr_entry_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (state_q == ENTER) && (state_d == ACTIVE));
  c_pwr_entry_refresh :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entry_refresh);
endmodule

bind stk_power stk_cov_power u_cov_power (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .state_q     (state_q),
    .state_d     (state_d),
    .by_request_q(by_request_q),
    .cmd_o       (cmd_o)
);
