// ============================================================================
// asap7_seq_udp.sv
// Flop-to-flop case of the ASAP7 sequential cells
// ============================================================================

// Each source flop loads a pseudo-random bit, and each sampler flop must show
// the source's value of the cycle before. Both cell types are used as source
// and as sampler, the asynchronous one with its reset on RESETN and on SETN.

module asap7_seq_udp;

  localparam int CYCLES = 64;

  reg clk;
  reg rst_n;
  reg [7:0] lfsr;
  wire tie_high;

  assign tie_high = 1'b1;

  // ---- Stimulus ----------------------------------------------------------------

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(negedge clk) begin
    if (!rst_n) lfsr <= 8'h5a;
    else lfsr <= {lfsr[6:0], lfsr[7] ^ lfsr[5] ^ lfsr[4] ^ lfsr[3]};
  end

  // ---- Sources -----------------------------------------------------------------

  wire plain_q;
  wire reset_qn;
  wire set_qn;

  DFFHQx4_ASAP7_75t_R u_plain (
      .Q  (plain_q),
      .D  (lfsr[0]),
      .CLK(clk)
  );

  DFFASRHQNx1_ASAP7_75t_R u_reset (
      .QN    (reset_qn),
      .D     (lfsr[1]),
      .RESETN(rst_n),
      .SETN  (tie_high),
      .CLK   (clk)
  );

  DFFASRHQNx1_ASAP7_75t_R u_set (
      .QN    (set_qn),
      .D     (lfsr[2]),
      .RESETN(tie_high),
      .SETN  (rst_n),
      .CLK   (clk)
  );

  wire [2:0] source;

  assign source = {~set_qn, ~reset_qn, plain_q};

  // ---- Samplers ----------------------------------------------------------------

  wire [2:0] plain_sample;
  wire [2:0] reset_sample_qn;

  genvar i;
  for (i = 0; i < 3; i = i + 1) begin : g_sampler
    DFFHQx4_ASAP7_75t_R u_plain (
        .Q  (plain_sample[i]),
        .D  (source[i]),
        .CLK(clk)
    );

    DFFASRHQNx1_ASAP7_75t_R u_reset (
        .QN    (reset_sample_qn[i]),
        .D     (source[i]),
        .RESETN(rst_n),
        .SETN  (tie_high),
        .CLK   (clk)
    );
  end

  // ---- Check -------------------------------------------------------------------

  reg     [2:0] source_before;
  integer       errors;
  integer       cycle;

  initial begin
    errors = 0;
    rst_n  = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    @(negedge clk);
    source_before = source;
    for (cycle = 0; cycle < CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (plain_sample !== source_before || ~reset_sample_qn !== source_before) begin
        if (errors < 5) begin
          $display("cycle %0d: source before %b, DFFHQx4 samples %b, DFFASRHQNx1 samples %b",
                   cycle, source_before, plain_sample, ~reset_sample_qn);
        end
        errors = errors + 1;
      end
      source_before = source;
    end
    if (errors == 0) $display("PASS: asap7_seq_udp, %0d cycles", CYCLES);
    else $display("FAIL: asap7_seq_udp, %0d of %0d cycles wrong", errors, CYCLES);
    $finish;
  end

endmodule
