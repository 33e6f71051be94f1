// ============================================================================
// stk_ecc_bm_stage.sv
// Two reformulated inversionless Berlekamp-Massey iterations
// ============================================================================

module stk_ecc_bm_stage
  import stk_ecc_pkg::*;
#(
    parameter int unsigned FIRST_SLOT = 0
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      valid_i,
    input  bm_state_t state_i,
    output bm_state_t state_o
);

  // ---- One iteration slot --------------------------------------------------
  // Slots below the erasure count pass through, because the window already
  // starts at coefficient f. Every coefficient costs one multiply pair and
  // one add, and the discrepancy is always delta[0].

  function automatic bm_state_t iterate(bm_state_t state, int unsigned slot);
    bm_state_t next;
    gf_t       discrepancy;
    logic      swap;

    next        = state;
    discrepancy = state.delta[0];
    swap        = (discrepancy != '0) && (state.control >= 0);

    if (slot >= 32'(state.erasures)) begin
      // An active slot sees deg sigma <= slot and deg B <= slot, so the
      // coefficients above slot + 1 stay zero and need no multipliers.
      next.sigma[0] = gf_mul(state.gamma, state.sigma[0]);
      for (int unsigned i = 1; i < LOCATOR_LEN; i++) begin
        if (i <= slot) begin
          next.sigma[i] = gf_mul(state.gamma, state.sigma[i]) ^ gf_mul(discrepancy, state.b[i-1]);
        end else if (i == slot + 1) begin
          next.sigma[i] = gf_mul(discrepancy, state.b[i-1]);
        end else begin
          next.sigma[i] = '0;
        end
      end
      for (int unsigned i = 0; i < CHECK_LANES - 1; i++) begin
        next.delta[i] = gf_mul(state.gamma, state.delta[i+1]) ^ gf_mul(discrepancy, state.theta[i]);
      end
      next.delta[CHECK_LANES-1] = gf_mul(discrepancy, state.theta[CHECK_LANES-1]);

      if (swap) begin
        next.b = state.sigma;
        for (int unsigned i = 0; i < CHECK_LANES - 1; i++) begin
          next.theta[i] = state.delta[i+1];
        end
        next.theta[CHECK_LANES-1] = '0;
        next.gamma = discrepancy;
        next.control = -state.control - bm_control_t'(1);
      end else begin
        next.b       = {state.b[LOCATOR_LEN-2:0], gf_t'(0)};
        next.control = state.control + bm_control_t'(1);
      end
    end
    return next;
  endfunction

  bm_state_t middle;
  bm_state_t last;

  assign middle = iterate(state_i, FIRST_SLOT);
  assign last   = iterate(middle, FIRST_SLOT + 1);

  // ---- Stage register ------------------------------------------------------

  always_ff @(posedge clk_i) begin
    state_o <= last;
  end

  // ---- Assertions ----------------------------------------------------------
`ifndef SYNTHESIS
  // gamma only ever takes a nonzero discrepancy, so sigma(0) is a product
  // of nonzero values.
  a_gamma_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> state_i.gamma != '0);
  a_sigma0_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> state_i.sigma[0] != '0);
  a_control_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> state_i.control >= -bm_control_t'(FIRST_SLOT)
               && state_i.control <= bm_control_t'(FIRST_SLOT));
  // Degree bound that lets an active slot drop its upper multipliers
  logic degree_bound_held;

  always_comb begin
    degree_bound_held = 1'b1;
    for (int unsigned i = FIRST_SLOT + 1; i < LOCATOR_LEN; i++) begin
      if (state_i.sigma[i] != '0 || state_i.b[i] != '0) begin
        degree_bound_held = 1'b0;
      end
    end
  end

  a_degree_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && 32'(state_i.erasures) <= FIRST_SLOT |-> degree_bound_held);
`endif

endmodule
