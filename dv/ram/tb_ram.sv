// ============================================================================
// tb_ram.sv
// RAM wrapper on register-file macro models
// ============================================================================

module tb_ram;

  localparam int unsigned NUM_SHAPES = 6;
  localparam int unsigned CYCLES = 20000;

  logic clk;
  logic rst_n;
  logic run;
  int   errors [NUM_SHAPES];
  int   reads  [NUM_SHAPES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Shapes of the block's buffers, plus a banked one and a flop one
  tb_ram_shape #(.DEPTH(16),  .WIDTH(529), .SEED(11)) u_old  (.clk_i(clk), .rst_ni(rst_n), .run_i(run), .errors_o(errors[0]), .reads_o(reads[0]));
  tb_ram_shape #(.DEPTH(32),  .WIDTH(541), .SEED(12)) u_rsp  (.clk_i(clk), .rst_ni(rst_n), .run_i(run), .errors_o(errors[1]), .reads_o(reads[1]));
  tb_ram_shape #(.DEPTH(64),  .WIDTH(576), .SEED(13)) u_wbuf (.clk_i(clk), .rst_ni(rst_n), .run_i(run), .errors_o(errors[2]), .reads_o(reads[2]));
  tb_ram_shape #(.DEPTH(128), .WIDTH(514), .SEED(14)) u_rbuf (.clk_i(clk), .rst_ni(rst_n), .run_i(run), .errors_o(errors[3]), .reads_o(reads[3]));
  tb_ram_shape #(.DEPTH(192), .WIDTH(70),  .SEED(15)) u_bank (.clk_i(clk), .rst_ni(rst_n), .run_i(run), .errors_o(errors[4]), .reads_o(reads[4]));
  tb_ram_shape #(.DEPTH(16),  .WIDTH(40),  .SEED(16)) u_flop (.clk_i(clk), .rst_ni(rst_n), .run_i(run), .errors_o(errors[5]), .reads_o(reads[5]));

  initial begin
    int total_errors;
    rst_n = 1'b0;
    run   = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    run = 1'b1;
    repeat (CYCLES) @(posedge clk);
    run = 1'b0;
    repeat (4) @(posedge clk);
    total_errors = 0;
    for (int i = 0; i < NUM_SHAPES; i++) begin
      total_errors += errors[i];
      if (reads[i] < int'(CYCLES / 8)) begin
        $display("ERROR: shape %0d checked only %0d reads", i, reads[i]);
        total_errors++;
      end
    end
`ifndef STK_RAM_MACROS
    $display("ERROR: built without STK_RAM_MACROS, the macro tiling was not exercised");
    total_errors++;
`endif
    if (total_errors == 0) begin
      $display("PASS: ram wrapper, %0d shapes, %0d cycles", NUM_SHAPES, CYCLES);
    end else begin
      $display("FAIL: ram wrapper, %0d errors", total_errors);
    end
    $finish;
  end

endmodule
