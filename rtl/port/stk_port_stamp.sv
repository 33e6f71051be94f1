// ============================================================================
// stk_port_stamp.sv
// Free-running cycle stamp with a turn pulse
// ============================================================================

module stk_port_stamp #(
    parameter int unsigned WIDTH     = 16,
    parameter int unsigned TURN_LOG2 = 15
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    output logic [WIDTH-1:0] now_o,
    output logic             turn_o
);

  logic [WIDTH-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // High in the last cycle before each multiple of 2^TURN_LOG2
  assign now_o  = now_q;
  assign turn_o = (now_q[TURN_LOG2-1:0] == '1);

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> now_q == $past(
      now_q
  ) + 1'b1);
`endif

endmodule
