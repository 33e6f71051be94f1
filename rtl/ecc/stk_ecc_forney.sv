// ============================================================================
// stk_ecc_forney.sv
// Forney error value and correction of one data lane
// ============================================================================

module stk_ecc_forney
  import stk_ecc_pkg::*;
(
    input  logic clk_i,
    input  logic correct_i,
    input  logic root_i,
    input  gf_t  numerator_i,
    input  gf_t  denominator_i,
    input  gf_t  data_i,
    output gf_t  data_o
);

  gf_t value;
  gf_t corrected;

  // ---- Error value ---------------------------------------------------------

  assign value     = gf_mul(numerator_i, GF_INV[denominator_i]);
  assign corrected = data_i ^ (root_i ? value : '0);

  // ---- Output register -----------------------------------------------------

  always_ff @(posedge clk_i) begin
    data_o <= correct_i ? corrected : data_i;
  end

endmodule
