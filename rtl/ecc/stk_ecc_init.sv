// ============================================================================
// stk_ecc_init.sv
// Erasure-shifted key-equation start and poison test
// ============================================================================

module stk_ecc_init
  import stk_ecc_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          valid_i,
    input  gf_syndrome_t  syndrome_i,
    input  erasure_bank_t bank_i,
    output bm_state_t     state_o,
    output logic          poison_o
);

  gf_syndrome_t window;
  logic         poison;

  // ---- Shifted window of Gamma(z) S(z) -------------------------------------
  // window[i] is coefficient f+i of Gamma(z) S(z). With Gamma reversed the
  // shift by f needs no multiplexer: window[i] = sum_p reversed[p] S_(i+p+1).

  always_comb begin
    for (int unsigned i = 0; i < CHECK_LANES; i++) begin
      window[i] = '0;
      for (int unsigned p = 0; p + i < CHECK_LANES; p++) begin
        window[i] ^= gf_mul(bank_i.reversed[p], syndrome_i[i+p]);
      end
    end
  end

  // ---- Poison test ---------------------------------------------------------
  // Coefficients f..7 are the erasure-eliminated syndromes. None are left at
  // f = 8, so poison cannot be recognized there.

  always_comb begin
    poison = (bank_i.count < erasure_count_t'(MAX_ERASURES));
    for (int unsigned i = 0; i < CHECK_LANES; i++) begin
      if (32'(i) + 32'(bank_i.count) < CHECK_LANES && window[i] != bank_i.poison[i]) begin
        poison = 1'b0;
      end
    end
  end

  // ---- Stage register ------------------------------------------------------

  always_ff @(posedge clk_i) begin
    state_o.sigma    <= bank_i.locator;
    state_o.b        <= bank_i.locator;
    state_o.delta    <= window;
    state_o.theta    <= window;
    state_o.gamma    <= gf_t'(1);
    state_o.control  <= '0;
    state_o.erasures <= bank_i.count;
    poison_o         <= poison;
  end

  // ---- Assertions ----------------------------------------------------------
`ifndef SYNTHESIS
  a_erasure_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> bank_i.count <= erasure_count_t'(MAX_ERASURES));
  a_locator_monic :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> bank_i.locator[0] == gf_t'(1));
  // P is at least 8 lanes from every codeword, so its eliminated syndromes
  // are never all zero while one of them is left.
  a_clean_not_poison :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && syndrome_i == '0 |=> !poison_o);
`endif

endmodule
