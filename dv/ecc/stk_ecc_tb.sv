// ============================================================================
// stk_ecc_tb.sv
// ECC unit testbench top
// ============================================================================

module stk_ecc_tb;

  import stk_ecc_tb_pkg::*;

  localparam time HALF_PERIOD = 1389ps;

  logic clk = 1'b0;

  always #(HALF_PERIOD) clk = ~clk;

  stk_ecc_tb_if tb_if (.clk(clk));

  // ---- Devices under test --------------------------------------------------

  stk_ecc_dec #(
      .tag_t(tb_tag_t)
  ) u_dec (
      .clk_i         (clk),
      .rst_ni        (tb_if.rst_n),
      .erasure_mask_i(tb_if.erasure_mask),
      .erasure_load_i(tb_if.erasure_load),
      .erasure_busy_o(tb_if.erasure_busy),
      .erasure_full_o(tb_if.erasure_full),
      .valid_i       (tb_if.dec_valid_in),
      .word_i        (tb_if.dec_word),
      .tag_i         (tb_if.dec_tag_in),
      .valid_o       (tb_if.dec_valid_out),
      .data_o        (tb_if.dec_data),
      .status_o      (tb_if.dec_status),
      .tag_o         (tb_if.dec_tag_out)
  );

  stk_ecc_enc #(
      .tag_t(tb_tag_t)
  ) u_enc (
      .clk_i   (clk),
      .rst_ni  (tb_if.rst_n),
      .valid_i (tb_if.enc_valid_in),
      .data_i  (tb_if.enc_data),
      .poison_i(tb_if.enc_poison),
      .tag_i   (tb_if.enc_tag_in),
      .valid_o (tb_if.enc_valid_out),
      .word_o  (tb_if.enc_word),
      .tag_o   (tb_if.enc_tag_out)
  );

  // ---- Test ----------------------------------------------------------------

  initial begin
    stk_ecc_tb_env env;
    string         path;
    int unsigned   seed;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "FAIL: +vectors=<file> is required");
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    env = new(tb_if, seed);
    env.run(path);
  end

endmodule
