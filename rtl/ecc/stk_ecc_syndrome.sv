// ============================================================================
// stk_ecc_syndrome.sv
// Syndromes S1..S8 of a received codeword
// ============================================================================

module stk_ecc_syndrome
  import stk_ecc_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  stk_pkg::stk_word_t word_i,
    output gf_syndrome_t       syndrome_o,
    output logic               zero_o
);

  gf_syndrome_t syndrome;

  // ---- Constant-multiplier XOR networks ------------------------------------
  // syndrome[j-1] = S_j = sum over lanes of r_l * X_l^j

  always_comb begin
    for (int unsigned j = 0; j < CHECK_LANES; j++) begin
      syndrome[j] = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        syndrome[j] ^= gf_mul(word_i[lane*GF_W+:GF_W], gf_alpha(lane_power(lane) * int'(j + 1)));
      end
    end
  end

  // ---- Stage register ------------------------------------------------------

  always_ff @(posedge clk_i) begin
    syndrome_o <= syndrome;
    zero_o     <= (syndrome == '0);
  end

  // ---- Assertions ----------------------------------------------------------
`ifndef SYNTHESIS
  a_word_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(word_i));
`endif

endmodule
