// ============================================================================
// stk_ram_tiles.sv
// 1R1W array tiled over ASAP7 register-file macros
// ============================================================================

module stk_ram_tiles #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 576,
    localparam int unsigned ADDR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o
);

  // ---- Macro shape -----------------------------------------------------------
  // 32x46 serves up to 32 words, 64x64 up to 64, and 128x64 banks cover the
  // rest. Banks split the address, columns split the word.

  localparam int unsigned TILE_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
  localparam int unsigned TILE_WIDTH = (DEPTH <= 32) ? 46 : 64;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned BANK_W = (BANKS <= 1) ? 1 : $clog2(BANKS);
  localparam int unsigned PAD_W = COLUMNS * TILE_WIDTH;

  // ---- Address split ---------------------------------------------------------

  logic [TILE_ADDR_W-1:0] wr_row;
  logic [TILE_ADDR_W-1:0] rd_row;
  logic [     BANK_W-1:0] wr_bank;
  logic [     BANK_W-1:0] rd_bank;
  logic [     BANK_W-1:0] rd_bank_q;
  logic [      PAD_W-1:0] wr_word;

  if (BANKS > 1) begin : g_banked_addr
    assign wr_row  = wr_addr_i[TILE_ADDR_W-1:0];
    assign rd_row  = rd_addr_i[TILE_ADDR_W-1:0];
    assign wr_bank = BANK_W'(wr_addr_i >> TILE_ADDR_W);
    assign rd_bank = BANK_W'(rd_addr_i >> TILE_ADDR_W);
  end else begin : g_single_addr
    assign wr_row  = TILE_ADDR_W'(wr_addr_i);
    assign rd_row  = TILE_ADDR_W'(rd_addr_i);
    assign wr_bank = '0;
    assign rd_bank = '0;
  end

  assign wr_word = PAD_W'(wr_data_i);

  // The bank select follows the read address into the macro's output cycle
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      rd_bank_q <= rd_bank;
    end
  end

  // ---- Tiles -----------------------------------------------------------------

  logic [PAD_W-1:0] bank_data[BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_wr;
    logic bank_rd;

    assign bank_wr = wr_en_i && (wr_bank == BANK_W'(b));
    assign bank_rd = rd_en_i && (rd_bank == BANK_W'(b));

    for (genvar col = 0; col < COLUMNS; col++) begin : g_col
      logic [TILE_WIDTH-1:0] tile_wdata;
      logic [TILE_WIDTH-1:0] tile_rdata;

      assign tile_wdata = wr_word[col*TILE_WIDTH+:TILE_WIDTH];
      assign bank_data[b][col*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

      if (TILE_DEPTH == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (bank_rd),
            .raddr_in (rd_row),
            .rdata_out(tile_rdata),
            .wen_in   (bank_wr),
            .waddr_in (wr_row),
            .wdata_in (tile_wdata),
            .wmask_in ({TILE_WIDTH{1'b1}})
        );
      end else if (TILE_DEPTH == 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (bank_rd),
            .raddr_in (rd_row),
            .rdata_out(tile_rdata),
            .wen_in   (bank_wr),
            .waddr_in (wr_row),
            .wdata_in (tile_wdata),
            .wmask_in ({TILE_WIDTH{1'b1}})
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (bank_rd),
            .raddr_in (rd_row),
            .rdata_out(tile_rdata),
            .wen_in   (bank_wr),
            .waddr_in (wr_row),
            .wdata_in (tile_wdata),
            .wmask_in ({TILE_WIDTH{1'b1}})
        );
      end
    end
  end

  // ---- Read data -------------------------------------------------------------

  logic [PAD_W-1:0] rd_word;

  always_comb begin
    rd_word = bank_data[0];
    for (int unsigned b = 1; b < BANKS; b++) begin
      if (rd_bank_q == BANK_W'(b)) begin
        rd_word = bank_data[b];
      end
    end
  end

  assign rd_data_o = rd_word[WIDTH-1:0];

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  initial assert (DEPTH >= 1 && WIDTH >= 1);
`endif

endmodule
