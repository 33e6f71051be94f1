// ============================================================================
// stk_ecc_enc.sv
// Systematic RS(72,64) encoder with poison marking
// ============================================================================

module stk_ecc_enc
  import stk_ecc_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               valid_i,
    input  stk_pkg::stk_data_t data_i,
    input  logic               poison_i,
    input  tag_t               tag_i,
    output logic               valid_o,
    output stk_pkg::stk_word_t word_o,
    output tag_t               tag_o
);

  gf_syndrome_t check;

  // ---- Check bytes ---------------------------------------------------------

  always_comb begin
    for (int unsigned j = 0; j < CHECK_LANES; j++) begin
      check[j] = poison_i ? POISON_CHECK[j] : '0;
      for (int unsigned i = 0; i < DATA_LANES; i++) begin
        check[j] ^= gf_mul(data_i[i*GF_W+:GF_W], ENC_COEF[i][j]);
      end
    end
  end

  // ---- Output register -----------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    word_o <= {check, data_i};
    tag_o  <= tag_i;
  end

  // ---- Assertions ----------------------------------------------------------
`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |=> valid_o);
  a_no_spurious :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_i |=> !valid_o);
  a_data_through :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |=> word_o[stk_pkg::DATA_W-1:0] == $past(
      data_i
  ));
`endif

endmodule
