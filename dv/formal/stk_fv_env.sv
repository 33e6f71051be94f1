// ============================================================================
// stk_fv_env.sv
// Environment rules and reset start of the formal harnesses
// ============================================================================

module stk_fv_env #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [WIDTH-1:0] legal_i
);

  // The proof assumes every rule out of reset, and simulation checks the
  // testbench against the same rules
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assume (legal_i == '1);
    end
  end

  // Run starts in reset
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
  end
`else
  a_env_legal :
  assert property (@(posedge clk_i) !rst_ni || (legal_i == '1));
`endif

endmodule
