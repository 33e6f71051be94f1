// ============================================================================
// stk_ecc_correct.sv
// Forney division, data correction and status classification
// ============================================================================

module stk_ecc_correct
  import stk_ecc_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      valid_i,
    input  stk_pkg::stk_data_t                        data_i,
    input  logic                                      zero_i,
    input  logic                                      poison_i,
    input  logic                     [     LANES-1:0] root_i,
    input  gf_t                      [DATA_LANES-1:0] numerator_i,
    input  gf_t                      [DATA_LANES-1:0] denominator_i,
    input  erasure_count_t                            degree_i,
    input  erasure_count_t                            length_i,
    input  logic                                      length_ok_i,
    input  erasure_count_t                            erasures_i,
    output stk_pkg::stk_data_t                        data_o,
    output stk_pkg::stk_ecc_status_t                  status_o
);

  import stk_pkg::ECC_CLEAN;
  import stk_pkg::ECC_CORRECTED;
  import stk_pkg::ECC_UNCORRECTABLE;
  import stk_pkg::ECC_POISON;

  logic                     [ROOT_COUNT_W-1:0] root_count;
  logic                                        failed;
  stk_pkg::stk_ecc_class_e                     ecc_class;
  stk_pkg::stk_ecc_status_t                    status;
  logic                                        correct;

  // ---- Checks --------------------------------------------------------------
  // Roots are counted only at the 72 lanes, so a root outside the shortened
  // code leaves the count below the degree.

  always_comb begin
    root_count = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      root_count = root_count + ROOT_COUNT_W'(root_i[lane]);
    end
  end

  assign failed = (root_count != ROOT_COUNT_W'(degree_i)) || !length_ok_i || (degree_i != length_i);

  // ---- Classification ------------------------------------------------------

  always_comb begin
    if (zero_i) begin
      ecc_class = ECC_CLEAN;
    end else if (poison_i) begin
      ecc_class = ECC_POISON;
    end else if (failed) begin
      ecc_class = ECC_UNCORRECTABLE;
    end else begin
      ecc_class = ECC_CORRECTED;
    end

    status.ecc_class = ecc_class;
    status.erasures  = erasures_i;
    status.errors    = (ecc_class == ECC_CORRECTED) ? length_i - erasures_i : '0;
    status.outside   = (ecc_class == ECC_CORRECTED) && (length_i != erasures_i);
  end

  assign correct = (ecc_class == ECC_CORRECTED);

  // ---- Status register -----------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_o <= '0;
    end else begin
      status_o <= status;
    end
  end

  // ---- Error values and data register ---------------------------------------

  for (genvar lane = 0; lane < DATA_LANES; lane++) begin : g_lane
    stk_ecc_forney u_forney (
        .clk_i        (clk_i),
        .correct_i    (correct),
        .root_i       (root_i[lane]),
        .numerator_i  (numerator_i[lane]),
        .denominator_i(denominator_i[lane]),
        .data_i       (data_i[lane*GF_W+:GF_W]),
        .data_o       (data_o[lane*GF_W+:GF_W])
    );
  end

  // ---- Assertions ----------------------------------------------------------
`ifndef SYNTHESIS
  logic [DATA_LANES-1:0] denominator_zero;
  logic [DATA_LANES-1:0] value_nonzero;

  always_comb begin
    for (int unsigned lane = 0; lane < DATA_LANES; lane++) begin
      denominator_zero[lane] = (denominator_i[lane] == '0);
      value_nonzero[lane]    = (numerator_i[lane] != '0) && !denominator_zero[lane];
    end
  end

  // A decode that passes every check corrects within 2e + f <= 8.
  a_corrected_in_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && ecc_class == ECC_CORRECTED |->
      2 * (32'(length_i) - 32'(erasures_i)) + 32'(erasures_i) <= CHECK_LANES);
  // Roots of a passing locator are simple, so the divisor is never zero there.
  a_simple_roots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && ecc_class == ECC_CORRECTED |-> (root_i[DATA_LANES-1:0] & denominator_zero) == '0);
  // The inverse table maps zero to zero, so a lane changes exactly when it is
  // a root with a nonzero numerator and divisor.
  a_clean_untouched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && zero_i |-> (root_i[DATA_LANES-1:0] & value_nonzero) == '0);
`endif

endmodule
