// ============================================================================
// stk_cov_init.sv
// Bring-up cover points
// ============================================================================

module stk_cov_init (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [2:0] state_q,
    input logic       phy_init_error_i
);
  localparam logic [2:0] TRAIN = 3'd1;
  localparam logic [2:0] DONE = 3'd4;
  localparam logic [2:0] FAIL = 3'd5;

  c_init_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_q == DONE);
  c_init_train_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) (state_q == TRAIN) && phy_init_error_i);
  c_init_train_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == TRAIN) && !phy_init_error_i ##1 (state_q == FAIL));
endmodule

bind stk_init stk_cov_init u_cov_init (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .state_q         (state_q),
    .phy_init_error_i(phy_init_error_i)
);
