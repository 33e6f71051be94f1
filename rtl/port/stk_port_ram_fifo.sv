// ============================================================================
// stk_port_ram_fifo.sv
// First-word fall-through FIFO on a 1R1W RAM wrapper
// ============================================================================

module stk_port_ram_fifo #(
    parameter  type         data_t  = logic             [31:0],
    parameter  int unsigned DEPTH   = 64,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                push_i,
    input  data_t               push_data_i,
    output logic                full_o,
    input  logic                pop_i,
    output data_t               pop_data_o,
    output logic                empty_o,
    output logic  [COUNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH);
  localparam int unsigned WIDTH = $bits(data_t);

  // Three output flops hide the RAM read latency at one pop per cycle: one
  // being popped, one arriving from the RAM and one read in flight.
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  logic  [      PTR_W-1:0] wr_ptr_q;
  logic  [      PTR_W-1:0] rd_ptr_q;
  logic  [    COUNT_W-1:0] ram_count_q;
  logic                    in_flight_q;
  logic  [    COUNT_W-1:0] count_q;

  logic                    bypass;
  logic                    ram_write;
  logic                    ram_read;
  logic                    out_push;
  data_t                   out_push_data;
  logic  [      WIDTH-1:0] ram_rd_data;
  logic                    out_full;
  logic  [OUT_COUNT_W-1:0] out_count;
  logic                    pop_ok;

  // ---- Steering --------------------------------------------------------------
  // A push goes straight to the output flops only when nothing older is in
  // the RAM or on its way out of it.

  assign bypass        = push_i && (ram_count_q == '0) && !in_flight_q && !out_full;
  assign ram_write     = push_i && !bypass;
  assign ram_read      = (ram_count_q != '0) && ((32'(out_count) + 32'(in_flight_q)) < OUT_DEPTH);

  assign out_push      = bypass || in_flight_q;
  assign out_push_data = in_flight_q ? data_t'(ram_rd_data) : push_data_i;

  assign pop_ok        = pop_i && !empty_o;

  // ---- Pointers and counts ---------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      in_flight_q <= 1'b0;
      count_q     <= '0;
    end else begin
      if (ram_write) begin
        wr_ptr_q <= (32'(wr_ptr_q) == DEPTH - 1) ? '0 : wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= (32'(rd_ptr_q) == DEPTH - 1) ? '0 : rd_ptr_q + 1'b1;
      end
      ram_count_q <= ram_count_q + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      in_flight_q <= ram_read;
      count_q     <= count_q + COUNT_W'(push_i) - COUNT_W'(pop_ok);
    end
  end

  assign full_o  = (32'(count_q) == DEPTH);
  assign count_o = count_q;

  // ---- Storage ---------------------------------------------------------------

  stk_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (ram_write),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(WIDTH'(push_data_i)),
      .rd_en_i  (ram_read),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(ram_rd_data)
  );

  stk_fifo #(
      .data_t(data_t),
      .DEPTH (OUT_DEPTH)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (out_push),
      .push_data_i(out_push_data),
      .full_o     (out_full),
      .pop_i      (pop_ok),
      .pop_data_o (pop_data_o),
      .empty_o    (empty_o),
      .count_o    (out_count)
  );

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_o |-> !push_i);
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_o |-> !pop_i);
  a_count_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(count_q) == 32'(ram_count_q) + 32'(in_flight_q) + 32'(out_count));
  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q |-> !out_full);
`endif

endmodule
