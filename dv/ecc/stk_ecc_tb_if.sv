// ============================================================================
// stk_ecc_tb_if.sv
// Signals between the ECC testbench classes and the DUTs
// ============================================================================

interface stk_ecc_tb_if (
    input logic clk
);

  logic                            rst_n;

  // Decoder
  stk_pkg::stk_lane_mask_t         erasure_mask;
  logic                            erasure_load;
  logic                            erasure_busy;
  logic                            erasure_full;
  logic                            dec_valid_in;
  stk_pkg::stk_word_t              dec_word;
  logic                     [31:0] dec_tag_in;
  logic                            dec_valid_out;
  stk_pkg::stk_data_t              dec_data;
  stk_pkg::stk_ecc_status_t        dec_status;
  logic                     [31:0] dec_tag_out;

  // Encoder
  logic                            enc_valid_in;
  stk_pkg::stk_data_t              enc_data;
  logic                            enc_poison;
  logic                     [31:0] enc_tag_in;
  logic                            enc_valid_out;
  stk_pkg::stk_word_t              enc_word;
  logic                     [31:0] enc_tag_out;

endinterface
