// ============================================================================
// stk_cov_poison_rec.sv
// Poison record cover points
// ============================================================================

module stk_cov_poison_rec (
    input logic clk_i,
    input logic rst_ni,
    input logic wr_insert,
    input logic wr_remove,
    input logic scrub_insert,
    input logic rd_hit_o,
    input logic wr_lost,
    input logic scrub_lost
);
  c_record_write_insert :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wr_insert);
  c_record_write_remove :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wr_remove && !wr_insert);
  c_record_scrub_insert :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scrub_insert);
  c_record_read_hit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rd_hit_o);
  c_record_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wr_lost || scrub_lost);
endmodule

bind stk_poison_rec stk_cov_poison_rec u_cov_poison_rec (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .wr_insert   (wr_insert),
    .wr_remove   (wr_remove),
    .scrub_insert(scrub_insert),
    .rd_hit_o    (rd_hit_o),
    .wr_lost     (wr_lost),
    .scrub_lost  (scrub_lost)
);
