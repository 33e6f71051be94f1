// ============================================================================
// stk_cov_axi_resp.sv
// AXI response cover points of stk_axi
// ============================================================================

// ---- AXI responses ----------------------------------------------------------
// EXOKAY and a BRESP of SLVERR have no point because the ports never return
// them: there is no exclusive access, and a write to a poisoned line is OKAY.

module stk_cov_axi_resp (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               b_fire,
    input logic               r_fire,
    input stk_pkg::stk_resp_e b_resp,
    input stk_pkg::stk_resp_e r_resp
);
  import stk_pkg::*;

  c_bresp_okay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_fire && (b_resp == RESP_OKAY));
  c_bresp_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) b_fire && (b_resp == RESP_DECERR));
  c_rresp_okay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_fire && (r_resp == RESP_OKAY));
  c_rresp_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_fire && (r_resp == RESP_SLVERR));
  c_rresp_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_fire && (r_resp == RESP_DECERR));
endmodule

// ---- Bind -------------------------------------------------------------------

bind stk_port_axi stk_cov_axi_resp u_cov_axi_resp (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .b_fire(axi_rsp_o.b_valid && axi_req_i.b_ready),
    .r_fire(axi_rsp_o.r_valid && axi_req_i.r_ready),
    .b_resp(axi_rsp_o.b.resp),
    .r_resp(axi_rsp_o.r.resp)
);
