// ============================================================================
// stk_qos_wait.sv
// Wait counter and starvation flag of one head
// ============================================================================

module stk_qos_wait #(
    localparam int unsigned STARVE_W = stk_pkg::STARVE_W
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [STARVE_W-1:0] starve_cap_i,
    input  logic                valid_i,
    input  logic                grant_i,
    output logic                starving_o
);

  // ---- Wait count --------------------------------------------------------------
  // The count runs only while the head is presented, because a port may hide a
  // write head in cycles where it shows a write to another channel.

  logic [STARVE_W-1:0] wait_q;
  logic [STARVE_W-1:0] wait_held;
  logic                starving_held;
  logic                starving_d;

  always_comb begin
    wait_held = wait_q;
    if (valid_i && (wait_q != '1)) begin
      wait_held = wait_q + 1'b1;
    end
  end

  // The compare is done before the grant is known, so the late grant only
  // clears the result
  assign starving_held = (starve_cap_i != '0) && (wait_held >= starve_cap_i);
  assign starving_d    = starving_held && !grant_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q     <= '0;
      starving_o <= 1'b0;
    end else begin
      wait_q     <= grant_i ? '0 : wait_held;
      starving_o <= starving_d;
    end
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_grant_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> valid_i);
  a_grant_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |=> (wait_q == '0 && !starving_o));
  a_flag_matches_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) starving_o |-> (wait_q != '0));
`endif

endmodule
