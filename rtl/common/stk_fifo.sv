// ============================================================================
// stk_fifo.sv
// Flop-based synchronous FIFO with first-word fall-through
// ============================================================================

module stk_fifo #(
    parameter type         data_t  = logic [31:0],
    parameter int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  data_t              push_data_i,
    output logic               full_o,
    input  logic               pop_i,
    output data_t              pop_data_o,
    output logic               empty_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH);

  data_t storage_q[DEPTH];
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [COUNT_W-1:0] count_q;

  logic push_ok;
  logic pop_ok;

  assign push_ok = push_i && !full_o;
  assign pop_ok  = pop_i && !empty_o;

  // ---- Pointers and count ----------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_ok) begin
        wr_ptr_q <= (32'(wr_ptr_q) == DEPTH - 1) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop_ok) begin
        rd_ptr_q <= (32'(rd_ptr_q) == DEPTH - 1) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push_ok) - COUNT_W'(pop_ok);
    end
  end

  // ---- Storage ---------------------------------------------------------------
  // Data flops carry no reset, because they are never read while empty.

  always_ff @(posedge clk_i) begin
    if (push_ok) begin
      storage_q[wr_ptr_q] <= push_data_i;
    end
  end

  assign pop_data_o = storage_q[rd_ptr_q];
  assign empty_o    = (count_q == '0);
  assign full_o     = (32'(count_q) == DEPTH);
  assign count_o    = count_q;

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_o |-> !push_i);
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_o |-> !pop_i);
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= DEPTH);
`endif

endmodule
