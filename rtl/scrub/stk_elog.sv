// ============================================================================
// stk_elog.sv
// Error-log FIFO and drop counter
// ============================================================================

module stk_elog #(
    parameter  int unsigned DEPTH    = 32,
    parameter  int unsigned EVENTS_W = 3,
    localparam int unsigned COUNT_W  = $clog2(DEPTH + 1),
    localparam int unsigned DROPS_W  = 32
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    push_i,
    input  stk_pkg::stk_elog_entry_t                entry_i,
    input  logic                     [EVENTS_W-1:0] events_i,
    input  logic                                    pop_i,
    input  logic                                    drops_clear_i,
    output stk_pkg::stk_elog_entry_t                head_o,
    output logic                     [ COUNT_W-1:0] count_o,
    output logic                     [ DROPS_W-1:0] drops_o,
    output logic                                    overflow_o
);

  import stk_pkg::*;

  // ---- Log -------------------------------------------------------------------

  logic full;
  logic empty;
  logic stored;

  stk_fifo #(
      .data_t(stk_elog_entry_t),
      .DEPTH (DEPTH)
  ) u_log (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_i && !full),
      .push_data_i(entry_i),
      .full_o     (full),
      .pop_i      (pop_i && !empty),
      .pop_data_o (head_o),
      .empty_o    (empty),
      .count_o    (count_o)
  );

  assign stored = push_i && !full;

  // ---- Drops -----------------------------------------------------------------
  // events_i counts the entry offered and the arrivals refused by full
  // channel queues in this cycle. A clear and the drops of its own cycle
  // meet, so the count after a clear holds exactly the events dropped in that
  // cycle.

  logic [EVENTS_W-1:0] dropped;
  logic [ DROPS_W-1:0] drops_q;
  logic [ DROPS_W-1:0] drops_base;
  logic [   DROPS_W:0] drops_sum;
  logic                overflow_q;

  assign dropped    = events_i - EVENTS_W'(stored);
  assign drops_base = drops_clear_i ? '0 : drops_q;
  assign drops_sum  = {1'b0, drops_base} + (DROPS_W + 1)'(dropped);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drops_q    <= '0;
      overflow_q <= 1'b0;
    end else begin
      drops_q    <= drops_sum[DROPS_W] ? '1 : drops_sum[DROPS_W-1:0];
      overflow_q <= (dropped != '0);
    end
  end

  assign drops_o    = drops_q;
  assign overflow_o = overflow_q;

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_push_is_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> (events_i != '0));
  a_drops_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (push_i && full) |-> (dropped != '0));
  a_drops_saturate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (drops_q == '1 && !drops_clear_i) |=> (drops_q == '1));
`endif

endmodule
