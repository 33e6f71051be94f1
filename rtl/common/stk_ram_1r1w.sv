// ============================================================================
// stk_ram_1r1w.sv
// One-read one-write RAM wrapper
// ============================================================================

module stk_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // Read data follows the read address by one cycle. A read and a write to
  // the same address in one cycle return the old contents.

  // ---- Implementation choice -------------------------------------------------
  // Arrays above FLOP_MAX_BITS go to register-file macros when STK_RAM_MACROS
  // is defined (synthesis), and stay behavioural otherwise.

`ifdef STK_RAM_MACROS
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_MAX_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    stk_ram_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en_i),
        .wr_addr_i(wr_addr_i),
        .wr_data_i(wr_data_i),
        .rd_en_i  (rd_en_i),
        .rd_addr_i(rd_addr_i),
        .rd_data_o(rd_data_o)
    );
  end else begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_o <= mem[rd_addr_i];
      end
    end
  end

  // ---- Assertions ------------------------------------------------------------
  // The RAM itself has no reset. rst_ni only keeps the checks quiet while the
  // logic that drives the RAM is in reset.
`ifndef SYNTHESIS
  a_wr_addr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> (32'(wr_addr_i) < DEPTH));
  a_rd_addr_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> (32'(rd_addr_i) < DEPTH));
`endif

endmodule
