// ============================================================================
// stk_sched_rdret.sv
// Read-return tag FIFO on a delayed issue strobe
// ============================================================================

module stk_sched_rdret #(
    parameter type         tag_t  = stk_pkg::stk_rd_tag_t,
    parameter int unsigned MAX_RL = 33
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       push_i,
    input  tag_t       push_tag_i,
    input  logic [5:0] rl_i,
    output logic       valid_o,
    output tag_t       tag_o,
    output logic       empty_o
);

  // One read can issue every cycle and none returns before RL, so the FIFO
  // holds up to MAX_RL tags and needs one more place for the push that meets
  // the first pop.
  localparam int unsigned DEPTH = MAX_RL + 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [ MAX_RL-1:0] strobe_q;
  logic               full;
  logic [COUNT_W-1:0] count;

  // ---- Issue strobe delay line -----------------------------------------------
  // strobe_q[k] is the issue strobe of k + 1 cycles ago.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strobe_q <= '0;
    end else begin
      strobe_q <= {strobe_q[MAX_RL-2:0], push_i};
    end
  end

  // A delay past MAX_RL is outside the legal range and returns nothing.
  assign valid_o = (rl_i != '0) && (32'(rl_i) <= MAX_RL) && strobe_q[rl_i-6'd1];

  // ---- Tag FIFO --------------------------------------------------------------

  stk_fifo #(
      .data_t(tag_t),
      .DEPTH (DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_i),
      .push_data_i(push_tag_i),
      .full_o     (full),
      .pop_i      (valid_o),
      .pop_data_o (tag_o),
      .empty_o    (empty_o),
      .count_o    (count)
  );

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full);
  a_pop_has_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !empty_o);
  a_rl_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rl_i != '0) && (32'(rl_i) <= MAX_RL));
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count) <= MAX_RL);
`endif

endmodule
