// ============================================================================
// stk_ecc_dec_rest.sv
// Layout top of stk_ecc_dec without its stages
// ============================================================================

module stk_ecc_dec_rest #(
    parameter  type         tag_t     = stk_pkg::stk_rd_tag_t,
    localparam int unsigned DEC_TAG_W = $bits(tag_t) + 2
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  stk_pkg::stk_lane_mask_t                  erasure_mask_i,
    input  logic                                     erasure_load_i,
    output logic                                     erasure_busy_o,
    output logic                                     erasure_full_o,
    input  logic                                     valid_i,
    input  stk_pkg::stk_word_t                       word_i,
    input  logic                     [DEC_TAG_W-1:0] tag_i,
    output logic                                     valid_o,
    output stk_pkg::stk_data_t                       data_o,
    output stk_pkg::stk_ecc_status_t                 status_o,
    output logic                     [DEC_TAG_W-1:0] tag_o
);

  // The decoder tag of stk_chan_rd, which carries the missing and record
  // flags beside the read tag. It is repeated here because the type is local
  // to stk_chan_rd, and it must follow any change made there.
  typedef struct packed {
    tag_t tag;
    logic missing;
    logic record;
  } dec_tag_t;

  dec_tag_t dec_tag_in;
  dec_tag_t dec_tag_out;

  assign dec_tag_in = tag_i;
  assign tag_o      = dec_tag_out;

  // The stages are laid out on their own, so syn/stk_rest.tcl removes them
  // after elaboration and their pins become ports of this top. What remains
  // is the valid, tag and data delay beside the stages.
  stk_ecc_dec #(
      .tag_t(dec_tag_t)
  ) u_dec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .erasure_mask_i(erasure_mask_i),
      .erasure_load_i(erasure_load_i),
      .erasure_busy_o(erasure_busy_o),
      .erasure_full_o(erasure_full_o),
      .valid_i       (valid_i),
      .word_i        (word_i),
      .tag_i         (dec_tag_in),
      .valid_o       (valid_o),
      .data_o        (data_o),
      .status_o      (status_o),
      .tag_o         (dec_tag_out)
  );

endmodule
