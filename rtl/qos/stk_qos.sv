// ============================================================================
// stk_qos.sv
// Per-channel admission arbiter, deficit-weighted round robin
// ============================================================================

module stk_qos #(
    parameter stk_pkg::stk_cfg_t CFG   = stk_pkg::STK_CFG_AXI,
    parameter type               req_t = stk_pkg::stk_chan_req_t
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  stk_pkg::stk_qos_cfg_t qos_cfg_i,
    input  logic                  req_valid_i[CFG.num_ports],
    input  req_t                  req_i      [CFG.num_ports],
    output logic                  grant_o    [CFG.num_ports],
    input  logic                  enq_ready_i,
    output logic                  enq_valid_o,
    output req_t                  enq_req_o
);

  import stk_pkg::*;

  localparam int unsigned NUM_REQ = CFG.num_ports;
  localparam int unsigned NUM_TEN = CFG.num_tenants;
  localparam int unsigned TEN_IDX_W = stk_clog2(NUM_TEN);
  localparam int unsigned REQ_W = $bits(req_t);

  // ---- Request matrix --------------------------------------------------------

  logic [NUM_TEN-1:0][NUM_REQ-1:0] tenant_req;
  logic [NUM_TEN-1:0]              tenant_request;

  always_comb begin
    tenant_req = '0;
    for (int unsigned p = 0; p < NUM_REQ; p++) begin
      for (int unsigned t = 0; t < NUM_TEN; t++) begin
        tenant_req[t][p] = req_valid_i[p] && (32'(req_i[p].tenant) == t);
      end
    end
  end

  for (genvar t = 0; t < NUM_TEN; t++) begin : g_tenant_request
    assign tenant_request[t] = |tenant_req[t];
  end

  // ---- Deficit and eligibility -----------------------------------------------
  // Replenishment happens in the cycle where no requesting tenant has credit
  // left, and that cycle's grant already sees the new deficits, so a round
  // costs no idle cycle.

  logic [NUM_TEN-1:0][QUANTUM_W-1:0] deficit_q;
  logic [NUM_TEN-1:0][QUANTUM_W-1:0] deficit_d;
  logic [NUM_TEN-1:0]                deficit_positive;
  logic                              replenish;
  logic [NUM_TEN-1:0]                tenant_eligible;

  for (genvar t = 0; t < NUM_TEN; t++) begin : g_deficit_positive
    assign deficit_positive[t] = (deficit_q[t] != '0);
  end

  assign replenish       = (|tenant_request) && !(|(tenant_request & deficit_positive));
  assign tenant_eligible = replenish ? tenant_request : (tenant_request & deficit_positive);

  // ---- Tenant arbiter ----------------------------------------------------------

  logic [  NUM_TEN-1:0] tenant_grant;
  logic [TEN_IDX_W-1:0] tenant_grant_idx;
  logic                 tenant_grant_valid;
  logic                 take;

  assign take = enq_ready_i && tenant_grant_valid;

  stk_rr_arb #(
      .N(NUM_TEN)
  ) u_tenant_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (tenant_eligible),
      .advance_i    (enq_ready_i),
      .grant_o      (tenant_grant),
      .grant_idx_o  (tenant_grant_idx),
      .grant_valid_o(tenant_grant_valid)
  );

  // ---- Requester arbiters, one per tenant --------------------------------------

  logic [NUM_TEN-1:0][NUM_REQ-1:0] tenant_port_grant;

  for (genvar t = 0; t < NUM_TEN; t++) begin : g_port_arb
    logic [stk_clog2(NUM_REQ)-1:0] port_idx;
    logic                          port_valid;

    stk_rr_arb #(
        .N(NUM_REQ)
    ) u_port_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (tenant_req[t]),
        .advance_i    (take && tenant_grant[t]),
        .grant_o      (tenant_port_grant[t]),
        .grant_idx_o  (port_idx),
        .grant_valid_o(port_valid)
    );

    // Only the one-hot grant is used
    logic unused_port;
    assign unused_port = ^{port_idx, port_valid};
  end

  // ---- Grant and enqueue -----------------------------------------------------

  logic [NUM_REQ-1:0] grant_vec;
  logic [  REQ_W-1:0] enq_bits;

  always_comb begin
    grant_vec = '0;
    for (int unsigned t = 0; t < NUM_TEN; t++) begin
      if (tenant_grant[t]) begin
        grant_vec = grant_vec | tenant_port_grant[t];
      end
    end
    if (!enq_ready_i) begin
      grant_vec = '0;
    end
  end

  always_comb begin
    enq_bits = '0;
    for (int unsigned p = 0; p < NUM_REQ; p++) begin
      enq_bits = enq_bits | ({REQ_W{grant_vec[p]}} & REQ_W'(req_i[p]));
    end
  end

  for (genvar p = 0; p < NUM_REQ; p++) begin : g_grant
    assign grant_o[p] = grant_vec[p];
  end

  assign enq_valid_o = |grant_vec;
  assign enq_req_o   = req_t'(enq_bits);

  // Only the quanta are used by this arbiter
  logic unused_cfg;
  assign unused_cfg = ^{qos_cfg_i.token_rate, qos_cfg_i.token_depth, qos_cfg_i.work_conserving,
                        qos_cfg_i.latency_class, qos_cfg_i.entry_cap, qos_cfg_i.starve_cap,
                        qos_cfg_i.lc_reserve, qos_cfg_i.sched};

  // ---- Deficit update --------------------------------------------------------

  always_comb begin
    for (int unsigned t = 0; t < NUM_TEN; t++) begin
      deficit_d[t] = replenish ? qos_cfg_i.quantum[t] : deficit_q[t];
      if (take && tenant_grant[t] && (deficit_d[t] != '0)) begin
        deficit_d[t] = deficit_d[t] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
    end else begin
      deficit_q <= deficit_d;
    end
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NUM_REQ-1:0] valid_vec;
  logic               quantum_zero;

  always_comb begin
    for (int unsigned p = 0; p < NUM_REQ; p++) begin
      valid_vec[p] = req_valid_i[p];
    end
    quantum_zero = 1'b0;
    for (int unsigned t = 0; t < NUM_TEN; t++) begin
      quantum_zero = quantum_zero || (qos_cfg_i.quantum[t] == '0);
    end
  end

  initial assert (NUM_TEN <= NUM_TENANTS && NUM_REQ >= 1);

  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_vec));
  a_grant_needs_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enq_ready_i |-> grant_vec == '0);
  a_grant_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_vec & ~valid_vec) == '0);
  a_enq_matches_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_valid_o == (grant_vec != '0));
  a_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (enq_ready_i && valid_vec != '0) |-> enq_valid_o);
  a_grant_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (take && !replenish) |-> deficit_q[tenant_grant_idx] != '0);
  a_quantum_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !quantum_zero);
`endif

endmodule
