// ============================================================================
// stk_bank_tb_top.sv
// Clock and verdict for the bank, refresh and init tests
// ============================================================================

module stk_bank_tb_top;

  logic clk;
  logic bank_done;
  logic ref_done;
  logic init_done;
  logic power_done;
  int   power_errors;
  int   bank_errors;
  int   ref_errors;
  int   init_errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  stk_bank_tb bank_test (
      .clk_i   (clk),
      .done_o  (bank_done),
      .errors_o(bank_errors)
  );

  stk_ref_tb ref_test (
      .clk_i   (clk),
      .done_o  (ref_done),
      .errors_o(ref_errors)
  );

  stk_power_tb power_test (
      .clk_i   (clk),
      .done_o  (power_done),
      .errors_o(power_errors)
  );

  stk_init_tb init_test (
      .clk_i   (clk),
      .done_o  (init_done),
      .errors_o(init_errors)
  );

  // The tests clear their done flags at time zero, before the first edge.
  // With +inject only the checker self-test of the bank test counts.
  initial begin
    @(posedge clk);
    if ($test$plusargs("inject")) begin
      wait (bank_done === 1'b1);
      if (bank_errors != 0) begin
        $display("FAIL: stk_bank checker self-test");
        $fatal(1);
      end
      $display("PASS: stk_bank checker self-test");
    end else begin
      wait (bank_done === 1'b1 && ref_done === 1'b1 && init_done === 1'b1 && power_done === 1'b1);
      if (bank_errors != 0 || ref_errors != 0 || init_errors != 0 || power_errors != 0) begin
        $display("FAIL: test-bank (stk_bank %0d, stk_ref %0d, stk_init %0d, stk_power %0d errors)",
                 bank_errors, ref_errors, init_errors, power_errors);
        $fatal(1);
      end
      $display("PASS: test-bank (stk_bank, stk_ref, stk_init, stk_power)");
    end
    $finish;
  end

endmodule
