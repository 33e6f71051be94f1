// ============================================================================
// stk_port_nat_credit.sv
// Native request credits with per-tenant caps
// ============================================================================

module stk_port_nat_credit #(
    parameter  int unsigned LIMIT       = 128,
    parameter  int unsigned NUM_TENANTS = stk_pkg::NUM_TENANTS,
    localparam int unsigned COUNT_W     = $clog2(LIMIT + 1)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   open_i,
    // Caps and the tenants that can reach the port
    input  logic                 [    COUNT_W-1:0] cap_i             [NUM_TENANTS],
    input  logic                 [NUM_TENANTS-1:0] reach_i,
    // Credit used by an accepted request, buffer taken by its tenant
    input  logic                                   take_i,
    input  stk_pkg::stk_tenant_t                   take_tenant_i,
    // Buffers given back, two sources per cycle
    input  logic                                   release_a_i,
    input  stk_pkg::stk_tenant_t                   release_a_tenant_i,
    input  logic                                   release_b_i,
    input  stk_pkg::stk_tenant_t                   release_b_tenant_i,
    // Response delivered
    input  logic                                   return_i,
    // Fabric side
    output logic                                   credit_o,
    output logic                                   unused_avail_o,
    output logic                                   idle_o
);

  localparam int unsigned SUM_W = COUNT_W + 1;

  logic                   credit_q;
  logic [    COUNT_W-1:0] outstanding_q;
  logic [    COUNT_W-1:0] unused_q;
  logic [    COUNT_W-1:0] held_q        [NUM_TENANTS];
  logic [NUM_TENANTS-1:0] below_cap;
  logic                   grant;

  // ---- Grant decision --------------------------------------------------------
  // Every unused credit could be spent by any tenant that reaches the port,
  // so a credit is granted only while each such tenant stays below its cap
  // even if it takes all of them.

  always_comb begin
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      below_cap[t] = !reach_i[t] || ((SUM_W'(held_q[t]) + SUM_W'(unused_q)) < SUM_W'(cap_i[t]));
    end
  end

  assign grant = open_i && (32'(outstanding_q) < LIMIT) && (&below_cap);

  // ---- Counters --------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q      <= 1'b0;
      outstanding_q <= '0;
      unused_q      <= '0;
    end else begin
      credit_q      <= grant;
      outstanding_q <= outstanding_q + COUNT_W'(grant) - COUNT_W'(return_i);
      unused_q      <= unused_q + COUNT_W'(grant) - COUNT_W'(take_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
        held_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
        held_q[t] <= held_q[t]
            + COUNT_W'(take_i && 32'(take_tenant_i) == t)
            - COUNT_W'(release_a_i && 32'(release_a_tenant_i) == t)
            - COUNT_W'(release_b_i && 32'(release_b_tenant_i) == t);
      end
    end
  end

  assign credit_o       = credit_q;
  assign unused_avail_o = (unused_q != '0);
  assign idle_o         = (outstanding_q == unused_q);

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  logic [31:0] held_sum;

  always_comb begin
    held_sum = '0;
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      held_sum += 32'(held_q[t]);
    end
  end

  a_take_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> unused_q != '0);
  a_return_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) return_i |-> outstanding_q != unused_q);
  a_outstanding_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding_q) <= LIMIT);
  a_held_within_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   held_sum + 32'(unused_q) <= 32'(outstanding_q));
  a_release_a_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   release_a_i |-> held_q[release_a_tenant_i] != '0);
  a_release_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   release_b_i |-> held_q[release_b_tenant_i] != '0);
  a_closed_no_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !open_i |=> !credit_o);
`endif

endmodule
