// ============================================================================
// stk_elog_queue.sv
// Error-log event queue of one channel and group
// ============================================================================

module stk_elog_queue #(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     arrive_i,
    input  stk_pkg::stk_elog_entry_t entry_i,
    input  logic                     take_i,
    output logic                     valid_o,
    output stk_pkg::stk_elog_entry_t entry_o,
    output logic                     drop_o
);

  import stk_pkg::*;

  localparam int unsigned PTR_W = (DEPTH <= 1) ? 1 : $clog2(DEPTH);

  stk_elog_entry_t               storage_q   [DEPTH];
  logic            [  PTR_W-1:0] read_ptr_q;
  logic            [  PTR_W-1:0] write_ptr_q;
  logic            [COUNT_W-1:0] count_q;

  logic                          empty;
  logic                          full;
  logic                          push;
  logic                          pop;

  // ---- Head ------------------------------------------------------------------
  // An arrival at an empty queue is offered in its own cycle and stored only
  // when it is not taken, so a lone event costs no queue cycle.

  assign empty   = (count_q == '0);
  assign full    = (32'(count_q) == DEPTH);
  assign valid_o = !empty || arrive_i;
  assign entry_o = empty ? entry_i : storage_q[read_ptr_q];

  // ---- Push, pop and drop ----------------------------------------------------
  // A full queue whose head leaves in the same cycle still takes the arrival.

  assign pop    = take_i && !empty;
  assign push   = arrive_i && !(empty && take_i) && (!full || take_i);
  assign drop_o = arrive_i && full && !take_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (32'(write_ptr_q) == DEPTH - 1) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (32'(read_ptr_q) == DEPTH - 1) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Data flops carry no reset, because they are never read while empty
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= entry_i;
    end
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_take_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> valid_o);
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= DEPTH);
  a_drop_only_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_o |-> (full && !take_i));
  a_arrival_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arrive_i |-> (push || drop_o || (empty && take_i)));
  a_pointers_follow_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(count_q) == ((32'(write_ptr_q) + DEPTH - 32'(read_ptr_q)) % DEPTH)
                   || (full && write_ptr_q == read_ptr_q));
`endif

endmodule
