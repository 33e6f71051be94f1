// ============================================================================
// stk_ecc_pkg.sv
// RS(72,64) field helpers, constant tables and stage types
// ============================================================================

package stk_ecc_pkg;

  // The encoder and the decoder each use only part of the package.
  /* verilator lint_off UNUSEDPARAM */

  // ---- Code geometry ---------------------------------------------------------

  localparam int unsigned GF_W = 8;
  localparam int unsigned GF_SIZE = 256;
  localparam int unsigned GF_ORDER = 255;
  localparam int unsigned LANES = stk_pkg::SYMBOLS;
  localparam int unsigned DATA_LANES = stk_pkg::DATA_W / GF_W;
  localparam int unsigned CHECK_LANES = stk_pkg::CHECK_SYMBOLS;
  localparam int unsigned MAX_ERASURES = stk_pkg::MAX_ERASURES;
  localparam int unsigned LOCATOR_LEN = CHECK_LANES + 1;
  localparam int unsigned COUNT_W = stk_pkg::COUNT4_W;
  localparam int unsigned CONTROL_W = 5;
  localparam int unsigned ROOT_COUNT_W = $clog2(LANES + 1);

  // x^8 + x^4 + x^3 + x^2 + 1 without the x^8 term
  localparam logic [GF_W-1:0] FIELD_POLY_LOW = 8'h1D;

  // ---- Pipeline ----------------------------------------------------------------

  localparam int unsigned ENC_LATENCY = 1;
  localparam int unsigned BM_STAGES = 4;
  localparam int unsigned SLOTS_PER_STAGE = CHECK_LANES / BM_STAGES;
  // syndromes, init, key equation, Chien, correction
  localparam int unsigned DEC_LATENCY = 1 + 1 + BM_STAGES + 1 + 1;
  localparam int unsigned DEC_LATENCY_LIMIT = 12;

  // ---- Types -------------------------------------------------------------------

  typedef logic [GF_W-1:0] gf_t;
  typedef gf_t [CHECK_LANES-1:0] gf_syndrome_t;
  typedef gf_t [LOCATOR_LEN-1:0] gf_locator_t;
  typedef logic [COUNT_W-1:0] erasure_count_t;
  typedef logic signed [CONTROL_W-1:0] bm_control_t;

  // One copy of the erasure state. locator is Gamma(z) = prod (1 + X z) and
  // reversed holds the coefficients 0..7 of z^f Gamma(1/z) = prod (z + X).
  // poison holds the coefficients f..f+7 of Gamma(z) S_P(z) for the poison
  // pattern P, of which f..7 are its erasure-eliminated syndromes.
  typedef struct packed {
    gf_locator_t    locator;
    gf_syndrome_t   reversed;
    gf_syndrome_t   poison;
    erasure_count_t count;
  } erasure_bank_t;

  // Key-equation registers. delta and theta are the shifted forms of
  // sigma(z) S(z) and B(z) S(z), so the discrepancy is always delta[0].
  typedef struct packed {
    gf_locator_t    sigma;
    gf_locator_t    b;
    gf_syndrome_t   delta;
    gf_syndrome_t   theta;
    gf_t            gamma;
    bm_control_t    control;
    erasure_count_t erasures;
  } bm_state_t;

  // ---- Generated tables -------------------------------------------------
  // Written by dv/ecc/gen_ecc_tables.py from galois. Do not edit by hand.
  // verilog_format: off

  // alpha^n for n = 0..254
  localparam gf_t GF_EXP[GF_ORDER] = '{
      8'h01, 8'h02, 8'h04, 8'h08, 8'h10, 8'h20, 8'h40, 8'h80,
      8'h1D, 8'h3A, 8'h74, 8'hE8, 8'hCD, 8'h87, 8'h13, 8'h26,
      8'h4C, 8'h98, 8'h2D, 8'h5A, 8'hB4, 8'h75, 8'hEA, 8'hC9,
      8'h8F, 8'h03, 8'h06, 8'h0C, 8'h18, 8'h30, 8'h60, 8'hC0,
      8'h9D, 8'h27, 8'h4E, 8'h9C, 8'h25, 8'h4A, 8'h94, 8'h35,
      8'h6A, 8'hD4, 8'hB5, 8'h77, 8'hEE, 8'hC1, 8'h9F, 8'h23,
      8'h46, 8'h8C, 8'h05, 8'h0A, 8'h14, 8'h28, 8'h50, 8'hA0,
      8'h5D, 8'hBA, 8'h69, 8'hD2, 8'hB9, 8'h6F, 8'hDE, 8'hA1,
      8'h5F, 8'hBE, 8'h61, 8'hC2, 8'h99, 8'h2F, 8'h5E, 8'hBC,
      8'h65, 8'hCA, 8'h89, 8'h0F, 8'h1E, 8'h3C, 8'h78, 8'hF0,
      8'hFD, 8'hE7, 8'hD3, 8'hBB, 8'h6B, 8'hD6, 8'hB1, 8'h7F,
      8'hFE, 8'hE1, 8'hDF, 8'hA3, 8'h5B, 8'hB6, 8'h71, 8'hE2,
      8'hD9, 8'hAF, 8'h43, 8'h86, 8'h11, 8'h22, 8'h44, 8'h88,
      8'h0D, 8'h1A, 8'h34, 8'h68, 8'hD0, 8'hBD, 8'h67, 8'hCE,
      8'h81, 8'h1F, 8'h3E, 8'h7C, 8'hF8, 8'hED, 8'hC7, 8'h93,
      8'h3B, 8'h76, 8'hEC, 8'hC5, 8'h97, 8'h33, 8'h66, 8'hCC,
      8'h85, 8'h17, 8'h2E, 8'h5C, 8'hB8, 8'h6D, 8'hDA, 8'hA9,
      8'h4F, 8'h9E, 8'h21, 8'h42, 8'h84, 8'h15, 8'h2A, 8'h54,
      8'hA8, 8'h4D, 8'h9A, 8'h29, 8'h52, 8'hA4, 8'h55, 8'hAA,
      8'h49, 8'h92, 8'h39, 8'h72, 8'hE4, 8'hD5, 8'hB7, 8'h73,
      8'hE6, 8'hD1, 8'hBF, 8'h63, 8'hC6, 8'h91, 8'h3F, 8'h7E,
      8'hFC, 8'hE5, 8'hD7, 8'hB3, 8'h7B, 8'hF6, 8'hF1, 8'hFF,
      8'hE3, 8'hDB, 8'hAB, 8'h4B, 8'h96, 8'h31, 8'h62, 8'hC4,
      8'h95, 8'h37, 8'h6E, 8'hDC, 8'hA5, 8'h57, 8'hAE, 8'h41,
      8'h82, 8'h19, 8'h32, 8'h64, 8'hC8, 8'h8D, 8'h07, 8'h0E,
      8'h1C, 8'h38, 8'h70, 8'hE0, 8'hDD, 8'hA7, 8'h53, 8'hA6,
      8'h51, 8'hA2, 8'h59, 8'hB2, 8'h79, 8'hF2, 8'hF9, 8'hEF,
      8'hC3, 8'h9B, 8'h2B, 8'h56, 8'hAC, 8'h45, 8'h8A, 8'h09,
      8'h12, 8'h24, 8'h48, 8'h90, 8'h3D, 8'h7A, 8'hF4, 8'hF5,
      8'hF7, 8'hF3, 8'hFB, 8'hEB, 8'hCB, 8'h8B, 8'h0B, 8'h16,
      8'h2C, 8'h58, 8'hB0, 8'h7D, 8'hFA, 8'hE9, 8'hCF, 8'h83,
      8'h1B, 8'h36, 8'h6C, 8'hD8, 8'hAD, 8'h47, 8'h8E
  };

  // Multiplicative inverse, with 0 mapped to 0
  localparam gf_t GF_INV[GF_SIZE] = '{
      8'h00, 8'h01, 8'h8E, 8'hF4, 8'h47, 8'hA7, 8'h7A, 8'hBA,
      8'hAD, 8'h9D, 8'hDD, 8'h98, 8'h3D, 8'hAA, 8'h5D, 8'h96,
      8'hD8, 8'h72, 8'hC0, 8'h58, 8'hE0, 8'h3E, 8'h4C, 8'h66,
      8'h90, 8'hDE, 8'h55, 8'h80, 8'hA0, 8'h83, 8'h4B, 8'h2A,
      8'h6C, 8'hED, 8'h39, 8'h51, 8'h60, 8'h56, 8'h2C, 8'h8A,
      8'h70, 8'hD0, 8'h1F, 8'h4A, 8'h26, 8'h8B, 8'h33, 8'h6E,
      8'h48, 8'h89, 8'h6F, 8'h2E, 8'hA4, 8'hC3, 8'h40, 8'h5E,
      8'h50, 8'h22, 8'hCF, 8'hA9, 8'hAB, 8'h0C, 8'h15, 8'hE1,
      8'h36, 8'h5F, 8'hF8, 8'hD5, 8'h92, 8'h4E, 8'hA6, 8'h04,
      8'h30, 8'h88, 8'h2B, 8'h1E, 8'h16, 8'h67, 8'h45, 8'h93,
      8'h38, 8'h23, 8'h68, 8'h8C, 8'h81, 8'h1A, 8'h25, 8'h61,
      8'h13, 8'hC1, 8'hCB, 8'h63, 8'h97, 8'h0E, 8'h37, 8'h41,
      8'h24, 8'h57, 8'hCA, 8'h5B, 8'hB9, 8'hC4, 8'h17, 8'h4D,
      8'h52, 8'h8D, 8'hEF, 8'hB3, 8'h20, 8'hEC, 8'h2F, 8'h32,
      8'h28, 8'hD1, 8'h11, 8'hD9, 8'hE9, 8'hFB, 8'hDA, 8'h79,
      8'hDB, 8'h77, 8'h06, 8'hBB, 8'h84, 8'hCD, 8'hFE, 8'hFC,
      8'h1B, 8'h54, 8'hA1, 8'h1D, 8'h7C, 8'hCC, 8'hE4, 8'hB0,
      8'h49, 8'h31, 8'h27, 8'h2D, 8'h53, 8'h69, 8'h02, 8'hF5,
      8'h18, 8'hDF, 8'h44, 8'h4F, 8'h9B, 8'hBC, 8'h0F, 8'h5C,
      8'h0B, 8'hDC, 8'hBD, 8'h94, 8'hAC, 8'h09, 8'hC7, 8'hA2,
      8'h1C, 8'h82, 8'h9F, 8'hC6, 8'h34, 8'hC2, 8'h46, 8'h05,
      8'hCE, 8'h3B, 8'h0D, 8'h3C, 8'h9C, 8'h08, 8'hBE, 8'hB7,
      8'h87, 8'hE5, 8'hEE, 8'h6B, 8'hEB, 8'hF2, 8'hBF, 8'hAF,
      8'hC5, 8'h64, 8'h07, 8'h7B, 8'h95, 8'h9A, 8'hAE, 8'hB6,
      8'h12, 8'h59, 8'hA5, 8'h35, 8'h65, 8'hB8, 8'hA3, 8'h9E,
      8'hD2, 8'hF7, 8'h62, 8'h5A, 8'h85, 8'h7D, 8'hA8, 8'h3A,
      8'h29, 8'h71, 8'hC8, 8'hF6, 8'hF9, 8'h43, 8'hD7, 8'hD6,
      8'h10, 8'h73, 8'h76, 8'h78, 8'h99, 8'h0A, 8'h19, 8'h91,
      8'h14, 8'h3F, 8'hE6, 8'hF0, 8'h86, 8'hB1, 8'hE2, 8'hF1,
      8'hFA, 8'h74, 8'hF3, 8'hB4, 8'h6D, 8'h21, 8'hB2, 8'h6A,
      8'hE3, 8'hE7, 8'hB5, 8'hEA, 8'h03, 8'h8F, 8'hD3, 8'hC9,
      8'h42, 8'hD4, 8'hE8, 8'h75, 8'h7F, 8'hFF, 8'h7E, 8'hFD
  };

  // Check byte j of the codeword whose only nonzero data byte is i = 1
  localparam gf_t ENC_COEF[DATA_LANES][CHECK_LANES] = '{
      '{8'h25, 8'hE0, 8'h08, 8'hAC, 8'h47, 8'hB2, 8'h2C, 8'hE3},
      '{8'h79, 8'hB2, 8'hAB, 8'h1D, 8'h5D, 8'hFF, 8'h63, 8'h83},
      '{8'h18, 8'h1D, 8'hDE, 8'hD2, 8'hF4, 8'hBD, 8'h08, 8'h9F},
      '{8'hD3, 8'h2E, 8'h91, 8'h36, 8'h3C, 8'hF0, 8'h7D, 8'h82},
      '{8'h3D, 8'h57, 8'h4A, 8'h44, 8'h98, 8'h6E, 8'h2B, 8'h62},
      '{8'h2B, 8'h13, 8'h60, 8'h63, 8'hD2, 8'hB9, 8'h10, 8'hA3},
      '{8'hCC, 8'h1E, 8'h62, 8'h3D, 8'h82, 8'hF1, 8'hA7, 8'hDD},
      '{8'h2C, 8'h85, 8'hB8, 8'h87, 8'h4D, 8'h64, 8'hA6, 8'h94},
      '{8'h89, 8'h74, 8'h51, 8'hB0, 8'hA2, 8'h7B, 8'hAD, 8'h5F},
      '{8'h11, 8'h44, 8'hB6, 8'h61, 8'h6E, 8'h16, 8'hF7, 8'h81},
      '{8'h52, 8'hA8, 8'h38, 8'h8A, 8'h06, 8'hF7, 8'hB9, 8'hD0},
      '{8'hA8, 8'h0F, 8'h66, 8'hF2, 8'hBE, 8'h59, 8'h41, 8'h89},
      '{8'h67, 8'h42, 8'h33, 8'h53, 8'h97, 8'hDE, 8'h8B, 8'h2D},
      '{8'h50, 8'h22, 8'h37, 8'h38, 8'h1F, 8'hED, 8'hD6, 8'hB9},
      '{8'hD9, 8'h4D, 8'h83, 8'h34, 8'h51, 8'h53, 8'h2C, 8'h1D},
      '{8'hEE, 8'h6B, 8'hA5, 8'hBE, 8'h74, 8'h07, 8'h48, 8'hB9},
      '{8'hD9, 8'hF3, 8'hCA, 8'hA6, 8'hD7, 8'h38, 8'hC6, 8'h83},
      '{8'h18, 8'hBD, 8'h9F, 8'hB3, 8'h4F, 8'h37, 8'hCF, 8'h3A},
      '{8'hC1, 8'h61, 8'h70, 8'hE5, 8'h33, 8'hE3, 8'h01, 8'hF8},
      '{8'h49, 8'h9E, 8'hF2, 8'h97, 8'hDB, 8'h56, 8'hC1, 8'h4B},
      '{8'hEF, 8'h85, 8'hFC, 8'h5A, 8'h4C, 8'h72, 8'h90, 8'hD0},
      '{8'hA8, 8'hB2, 8'h4B, 8'h36, 8'h6E, 8'h13, 8'hC4, 8'hA0},
      '{8'hA3, 8'hA0, 8'hDB, 8'hFF, 8'h1E, 8'h86, 8'h79, 8'h31},
      '{8'h9B, 8'hB4, 8'h35, 8'h41, 8'hB4, 8'h80, 8'hB9, 8'h3D},
      '{8'h3A, 8'h78, 8'h41, 8'h2C, 8'h09, 8'h21, 8'h72, 8'h1D},
      '{8'hEE, 8'h88, 8'h90, 8'h7C, 8'h6C, 8'h5F, 8'h3A, 8'hE7},
      '{8'hED, 8'hDE, 8'hE3, 8'h0F, 8'h8C, 8'h26, 8'h3E, 8'h3E},
      '{8'h55, 8'h33, 8'h33, 8'h13, 8'h8E, 8'hD2, 8'hA0, 8'hA2},
      '{8'hE9, 8'h80, 8'h4A, 8'hC2, 8'hB5, 8'h1F, 8'hE0, 8'h8E},
      '{8'h9C, 8'h99, 8'h84, 8'h1C, 8'h6F, 8'hEC, 8'h09, 8'h1F},
      '{8'hA4, 8'hF3, 8'h61, 8'hFC, 8'hD2, 8'h40, 8'hAF, 8'h47},
      '{8'h4E, 8'h9C, 8'hF1, 8'h4A, 8'h24, 8'h70, 8'h4B, 8'h5E},
      '{8'h34, 8'h63, 8'h56, 8'h6D, 8'hD3, 8'h22, 8'hD0, 8'h84},
      '{8'hE3, 8'hCA, 8'h37, 8'h4C, 8'h4C, 8'h0A, 8'h11, 8'hBF},
      '{8'h07, 8'h84, 8'h5B, 8'hFB, 8'hAA, 8'h8B, 8'h23, 8'hAA},
      '{8'hDC, 8'h81, 8'hBD, 8'hA3, 8'h5F, 8'hC2, 8'hC4, 8'h46},
      '{8'h6B, 8'h04, 8'h8B, 8'h3A, 8'h3C, 8'h4F, 8'hE5, 8'hD6},
      '{8'h76, 8'h4C, 8'hFA, 8'h8E, 8'h81, 8'hE8, 8'h11, 8'hA5},
      '{8'h12, 8'h39, 8'h0D, 8'h68, 8'hE0, 8'h29, 8'h1E, 8'hAC},
      '{8'h02, 8'hEE, 8'h30, 8'h3A, 8'h43, 8'h03, 8'h8E, 8'h0B},
      '{8'h5A, 8'h6C, 8'hB6, 8'hD0, 8'hF1, 8'h71, 8'h0A, 8'hFD},
      '{8'hF8, 8'h42, 8'hD7, 8'h77, 8'hA8, 8'hD4, 8'hCF, 8'h08},
      '{8'h35, 8'hAB, 8'h02, 8'hDE, 8'h75, 8'h51, 8'hA9, 8'h84},
      '{8'hE3, 8'hCB, 8'hFF, 8'h18, 8'hFF, 8'hAC, 8'h62, 8'hC6},
      '{8'h1C, 8'h62, 8'hB5, 8'hE8, 8'hA7, 8'hC4, 8'h08, 8'hB4},
      '{8'h5D, 8'h15, 8'hAB, 8'h99, 8'hC5, 8'h52, 8'hE4, 8'hC0},
      '{8'hC2, 8'hA6, 8'h5B, 8'h73, 8'hA9, 8'h75, 8'h1E, 8'h42},
      '{8'hFF, 8'hBD, 8'h8C, 8'h56, 8'hED, 8'h4B, 8'hE2, 8'hA7},
      '{8'h58, 8'h6D, 8'hEC, 8'h5B, 8'hB6, 8'h3C, 8'hE5, 8'h84},
      '{8'hE3, 8'hA6, 8'h39, 8'hF6, 8'h7A, 8'h6F, 8'h0F, 8'h8A},
      '{8'h08, 8'h34, 8'h82, 8'hE5, 8'h5A, 8'hD1, 8'hC9, 8'h5B},
      '{8'h85, 8'h62, 8'hD6, 8'h38, 8'h3A, 8'h1C, 8'hED, 8'h4E},
      '{8'h5E, 8'h0E, 8'h28, 8'h58, 8'hA5, 8'hD3, 8'h46, 8'hB4},
      '{8'h5D, 8'h57, 8'hC7, 8'h04, 8'h75, 8'h50, 8'hF3, 8'h8E},
      '{8'h9C, 8'h2D, 8'h53, 8'h91, 8'hA9, 8'h2C, 8'h46, 8'h0C},
      '{8'hA1, 8'h68, 8'h4D, 8'hD0, 8'h92, 8'hA2, 8'hE1, 8'hA6},
      '{8'h7D, 8'hD3, 8'h31, 8'h36, 8'h77, 8'hF1, 8'h20, 8'h64},
      '{8'hF5, 8'h29, 8'hD4, 8'hD7, 8'h2F, 8'hDD, 8'h67, 8'hD8},
      '{8'h9D, 8'hFB, 8'hA7, 8'h17, 8'hE1, 8'h89, 8'h16, 8'h1C},
      '{8'hCB, 8'hCF, 8'h1B, 8'h36, 8'h10, 8'h05, 8'hBE, 8'h60},
      '{8'h61, 8'h38, 8'hE8, 8'h77, 8'h2E, 8'h48, 8'h23, 8'hED},
      '{8'h92, 8'hDF, 8'h03, 8'h3B, 8'h0B, 8'hE4, 8'h0C, 8'hB7},
      '{8'h32, 8'hA6, 8'h0E, 8'hC6, 8'hDF, 8'h35, 8'hB0, 8'hFC},
      '{8'hDD, 8'hCA, 8'h15, 8'h63, 8'hF9, 8'h48, 8'hA7, 8'h51}
  };

  // Poison pattern, exactly 8 lanes from every codeword, and its S1..S8,
  // listed from index 7 down to index 0
  localparam gf_syndrome_t POISON_CHECK = {
      8'h92, 8'h58, 8'h17, 8'h23, 8'h0A, 8'h15, 8'h40, 8'h31
  };
  localparam gf_syndrome_t POISON_SYNDROME = {
      8'h01, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00
  };

  // verilog_format: on
  // ---- End of generated tables ------------------------------------------

  // ---- Field arithmetic ----------------------------------------------------------

  function automatic gf_t gf_xtime(gf_t value);
    return {value[GF_W-2:0], 1'b0} ^ (value[GF_W-1] ? FIELD_POLY_LOW : '0);
  endfunction

  // Product as an AND-XOR network. With one constant operand it reduces to a
  // fixed XOR matrix. Written without a loop to keep elaboration unroll
  // counts low in the wide XOR networks.
  function automatic gf_t gf_mul(gf_t a, gf_t b);
    gf_t a1, a2, a3, a4, a5, a6, a7;
    a1 = gf_xtime(a);
    a2 = gf_xtime(a1);
    a3 = gf_xtime(a2);
    a4 = gf_xtime(a3);
    a5 = gf_xtime(a4);
    a6 = gf_xtime(a5);
    a7 = gf_xtime(a6);
    return ({GF_W{b[0]}} & a)  ^ ({GF_W{b[1]}} & a1) ^ ({GF_W{b[2]}} & a2) ^ ({GF_W{b[3]}} & a3)
         ^ ({GF_W{b[4]}} & a4) ^ ({GF_W{b[5]}} & a5) ^ ({GF_W{b[6]}} & a6) ^ ({GF_W{b[7]}} & a7);
  endfunction

  // alpha^power for any integer power, for constant operands only
  function automatic gf_t gf_alpha(int power);
    int reduced;
    reduced = power % int'(GF_ORDER);
    if (reduced < 0) begin
      reduced += int'(GF_ORDER);
    end
    return GF_EXP[reduced];
  endfunction

  // ---- Lane layout ---------------------------------------------------------------
  // Data lane l holds the coefficient of x^(8+l) and check lane 64+j that of
  // x^j, so the locator of lane l is alpha^lane_power(l).

  function automatic int lane_power(int unsigned lane);
    return (lane < DATA_LANES) ? int'(lane + CHECK_LANES) : int'(lane - DATA_LANES);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
