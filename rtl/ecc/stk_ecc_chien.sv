// ============================================================================
// stk_ecc_chien.sv
// Parallel Chien search and Forney terms over all lanes
// ============================================================================

module stk_ecc_chien
  import stk_ecc_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            valid_i,
    input  gf_locator_t                     sigma_i,
    input  gf_syndrome_t                    omega_i,
    input  bm_control_t                     control_i,
    input  erasure_count_t                  erasures_i,
    output logic           [     LANES-1:0] root_o,
    output gf_t            [DATA_LANES-1:0] numerator_o,
    output gf_t            [DATA_LANES-1:0] denominator_o,
    output erasure_count_t                  degree_o,
    output erasure_count_t                  length_o,
    output logic                            length_ok_o,
    output erasure_count_t                  erasures_o
);

  localparam int unsigned LENGTH_W = CONTROL_W + 1;

  logic           [     LANES-1:0] root;
  gf_t            [DATA_LANES-1:0] numerator;
  gf_t            [DATA_LANES-1:0] denominator;
  gf_t            [     LANES-1:0] odd_half;
  erasure_count_t                  degree;
  logic           [  LENGTH_W-1:0] length_twice;

  // ---- Locator and evaluator at every inverse locator ----------------------
  // With Omega_h the final delta (omega_i), the errata value at X is
  // X^-9 Omega_h(X^-1) / odd(X^-1), where odd(X^-1) = X^-1 sigma'(X^-1)
  // is the odd half of sigma(X^-1).

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      gf_t even_sum;
      gf_t odd_sum;
      even_sum = '0;
      odd_sum  = '0;
      for (int unsigned j = 0; j < LOCATOR_LEN; j++) begin
        if (j % 2 == 0) begin
          even_sum ^= gf_mul(sigma_i[j], gf_alpha(-lane_power(lane) * int'(j)));
        end else begin
          odd_sum ^= gf_mul(sigma_i[j], gf_alpha(-lane_power(lane) * int'(j)));
        end
      end
      root[lane]     = (even_sum == odd_sum);
      odd_half[lane] = odd_sum;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < DATA_LANES; lane++) begin
      numerator[lane] = '0;
      for (int unsigned i = 0; i < CHECK_LANES; i++) begin
        numerator[lane] ^=
            gf_mul(omega_i[i], gf_alpha(-lane_power(lane) * int'(i + CHECK_LANES + 1)));
      end
      denominator[lane] = odd_half[lane];
    end
  end

  // ---- Locator degree and length -------------------------------------------
  // The final length is (8 + f - control) / 2, and it is within the bound
  // 2L - f <= 8 exactly when control is not negative.

  always_comb begin
    degree = '0;
    for (int unsigned j = 1; j < LOCATOR_LEN; j++) begin
      if (sigma_i[j] != '0) begin
        degree = erasure_count_t'(j);
      end
    end
  end

  assign length_twice = LENGTH_W'(CHECK_LANES) + LENGTH_W'(erasures_i) - LENGTH_W'(control_i);

  // ---- Stage register ------------------------------------------------------

  always_ff @(posedge clk_i) begin
    root_o        <= root;
    numerator_o   <= numerator;
    denominator_o <= denominator;
    degree_o      <= degree;
    length_o      <= erasure_count_t'(length_twice >> 1);
    length_ok_o   <= (control_i >= 0);
    erasures_o    <= erasures_i;
  end

  // ---- Assertions ----------------------------------------------------------
`ifndef SYNTHESIS
  a_length_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !length_twice[0]);
  a_degree_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> degree >= erasures_i);
`endif

endmodule
