// ============================================================================
// tb_ram_shape.sv
// Random check of one RAM wrapper shape against a reference array
// ============================================================================

module tb_ram_shape #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 576,
    parameter int unsigned SEED  = 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic run_i,
    output int   errors_o,
    output int   reads_o
);

  localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH);

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  stk_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  // ---- Reference -------------------------------------------------------------

  logic [WIDTH-1:0] ref_mem  [DEPTH];
  logic             written  [DEPTH];
  logic [WIDTH-1:0] expected;
  logic             check;
  int               errors;
  int               reads;
  int unsigned      state;

  function automatic int unsigned next_random(input int unsigned value);
    return value * 32'd1664525 + 32'd1013904223;
  endfunction

  function automatic logic [WIDTH-1:0] pattern(input int unsigned value);
    logic [WIDTH-1:0] word;
    int unsigned      x;
    x = value;
    for (int unsigned i = 0; i < WIDTH; i += 32) begin
      x = next_random(x);
      word[i+:32] = x;
    end
    return word;
  endfunction

  // Stimulus changes on the falling edge so both models see one sample
  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_en   <= 1'b0;
      rd_en   <= 1'b0;
      wr_addr <= '0;
      rd_addr <= '0;
      wr_data <= '0;
      state   <= SEED;
    end else begin
      int unsigned r;
      r = next_random(state);
      state <= next_random(r);
      wr_en   <= run_i && r[3];
      rd_en   <= run_i && r[7];
      wr_addr <= ADDR_W'(32'(r[30:16]) % DEPTH);
      rd_addr <= r[9] ? ADDR_W'(32'(r[30:16]) % DEPTH) : ADDR_W'(32'(r[29:15]) % DEPTH);
      wr_data <= pattern(r);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check  <= 1'b0;
      errors <= 0;
      reads  <= 0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        written[i] <= 1'b0;
      end
    end else begin
      if (check && (rd_data !== expected)) begin
        errors <= errors + 1;
        $display("ERROR: ram %0dx%0d read data differs from the reference", DEPTH, WIDTH);
      end
      check <= rd_en && written[rd_addr];
      if (rd_en && written[rd_addr]) begin
        expected <= ref_mem[rd_addr];
        reads    <= reads + 1;
      end
      if (wr_en) begin
        ref_mem[wr_addr] <= wr_data;
        written[wr_addr] <= 1'b1;
      end
    end
  end

  assign errors_o = errors;
  assign reads_o  = reads;

endmodule
