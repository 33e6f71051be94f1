// ============================================================================
// stk_cov_ecc.sv
// Decoder result cover points
// ============================================================================

module stk_cov_ecc (
    input logic                  clk_i,
    input logic                  rst_ni,
    input stk_pkg::stk_ecc_evt_t evt
);
  import stk_pkg::*;

  logic host;

  assign host = evt.valid && !evt.scrub && !evt.missing;

  c_ecc_clean :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      host && (evt.status.ecc_class == ECC_CLEAN));
  c_ecc_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      host && (evt.status.ecc_class == ECC_CORRECTED));
  c_ecc_corrected_erasures :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      host && (evt.status.ecc_class == ECC_CORRECTED) && (evt.status.erasures != '0));
  c_ecc_uncorrectable :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      host && (evt.status.ecc_class == ECC_UNCORRECTABLE));
  c_ecc_poison :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      host && (evt.status.ecc_class == ECC_POISON));
  c_ecc_read_valid_missing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt.valid && evt.missing);
  c_ecc_scrub_result :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt.valid && evt.scrub);
endmodule

bind stk_poison_rec stk_cov_ecc u_cov_ecc (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .evt   (ecc_evt_i)
);
