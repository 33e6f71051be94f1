// ============================================================================
// stk_port_wbuf.sv
// Port write buffer of whole lines with strobes
// ============================================================================

module stk_port_wbuf #(
    parameter  int unsigned LINES = 64,
    parameter  int unsigned TAG_W = 6,
    localparam int unsigned IDX_W = (LINES <= 1) ? 1 : $clog2(LINES)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Allocation with an owner tag
    output logic                            alloc_avail_o,
    output logic                [IDX_W-1:0] alloc_index_o,
    input  logic                            alloc_i,
    input  logic                [TAG_W-1:0] alloc_tag_i,
    // Line fill
    input  logic                            wr_en_i,
    input  logic                [IDX_W-1:0] wr_index_i,
    input  stk_pkg::stk_wdata_t             wr_data_i,
    // Read of the write presented this cycle
    input  logic                            rd_en_i,
    input  logic                [IDX_W-1:0] rd_index_i,
    output logic                [TAG_W-1:0] rd_tag_o,
    output stk_pkg::stk_wdata_t             wdata_o,
    // Lines leaving, one granted and one refused per cycle
    input  logic                            free_grant_i,
    input  logic                [IDX_W-1:0] free_grant_index_i,
    input  logic                            free_refuse_i,
    input  logic                [IDX_W-1:0] free_refuse_index_i,
    output logic                [LINES-1:0] used_o
);

  import stk_pkg::*;

  localparam int unsigned WIDTH = $bits(stk_wdata_t);

  logic [TAG_W-1:0] tag_q[LINES];
  logic [LINES-1:0] free_vec;

  // ---- Allocator -------------------------------------------------------------

  always_comb begin
    free_vec = '0;
    if (free_grant_i) begin
      free_vec[free_grant_index_i] = 1'b1;
    end
    if (free_refuse_i) begin
      free_vec[free_refuse_index_i] = 1'b1;
    end
  end

  stk_port_alloc #(
      .N(LINES)
  ) u_alloc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .avail_o  (alloc_avail_o),
      .index_o  (alloc_index_o),
      .take_i   (alloc_i),
      .release_i(free_vec),
      .used_o   (used_o)
  );

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      tag_q[alloc_index_o] <= alloc_tag_i;
    end
  end

  assign rd_tag_o = tag_q[rd_index_i];

  // ---- Line storage ----------------------------------------------------------

  logic [WIDTH-1:0] rd_word;

  stk_ram_1r1w #(
      .DEPTH(LINES),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (wr_en_i),
      .wr_addr_i(wr_index_i),
      .wr_data_i(WIDTH'(wr_data_i)),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_index_i),
      .rd_data_o(rd_word)
  );

  assign wdata_o = stk_wdata_t'(rd_word);

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_fill_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_en_i |-> used_o[wr_index_i]);
  a_read_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_en_i |-> used_o[rd_index_i]);
  a_free_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_vec & ~used_o) == '0);
  a_free_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_grant_i && free_refuse_i |-> free_grant_index_i != free_refuse_index_i);
`endif

endmodule
