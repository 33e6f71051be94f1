// ============================================================================
// stk_cov_nat_resp.sv
// Native response cover points of stk_nat
// ============================================================================

// ---- Native responses -------------------------------------------------------

module stk_cov_nat_resp (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     rsp_valid,
    input logic                     rsp_write,
    input stk_pkg::stk_nat_status_e rsp_status
);
  import stk_pkg::*;

  c_nat_read_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid && !rsp_write && (rsp_status == NAT_OK));
  c_nat_read_poison :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid && !rsp_write && (rsp_status == NAT_POISON));
  c_nat_read_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid && !rsp_write && (rsp_status == NAT_DECERR));
  c_nat_write_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid && rsp_write && (rsp_status == NAT_OK));
  c_nat_write_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid && rsp_write && (rsp_status == NAT_DECERR));
endmodule

// ---- Bind -------------------------------------------------------------------

bind stk_port_nat stk_cov_nat_resp u_cov_nat_resp (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rsp_valid (nat_rsp_o.valid),
    .rsp_write (nat_rsp_o.write),
    .rsp_status(nat_rsp_o.status)
);
