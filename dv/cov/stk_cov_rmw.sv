// ============================================================================
// stk_cov_rmw.sv
// Read-modify-write and scrub write-back cover points
// ============================================================================

module stk_cov_rmw (
    input logic clk_i,
    input logic rst_ni,
    input logic fill_valid,
    input logic fill_scrub,
    input logic fill_poison,
    input logic write_back
);
  c_scrub_write_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_valid && fill_scrub && write_back);
  c_scrub_skip :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_valid && fill_scrub && !write_back);
  c_rmw_good_line :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_valid && !fill_scrub && !fill_poison);
  c_rmw_poisoned_line :
  cover property (@(posedge clk_i) disable iff (!rst_ni) fill_valid && !fill_scrub && fill_poison);
endmodule

bind stk_rmw stk_cov_rmw u_cov_rmw (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .fill_valid (fill_i.valid),
    .fill_scrub (fill_scrub),
    .fill_poison(fill_line.poison),
    .write_back (write_back)
);
