// ============================================================================
// stk_cov_elog.sv
// Error log cover points
// ============================================================================

module stk_cov_elog (
    input logic clk_i,
    input logic rst_ni,
    input logic stored,
    input logic drop,
    input logic pop,
    input logic drops_clear_i,
    input logic full
);
  c_elog_stored :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stored);
  c_elog_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop);
  c_elog_full_pop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full && pop);
  c_elog_drops_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drops_clear_i);
endmodule

bind stk_elog stk_cov_elog u_cov_elog (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .stored       (stored),
    .drop         (dropped != '0),
    .pop          (pop_i && !empty),
    .drops_clear_i(drops_clear_i),
    .full         (full)
);
