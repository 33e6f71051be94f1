// ============================================================================
// stk_qos.sv
// Per-channel admission arbiter with tenant QoS
// ============================================================================

module stk_qos #(
    parameter  stk_pkg::stk_cfg_t CFG       = stk_pkg::STK_CFG_AXI,
    parameter  type               req_t     = stk_pkg::stk_chan_req_t,
    localparam int unsigned       NUM_PORTS = CFG.num_ports,
    localparam int unsigned       COUNT_W   = stk_pkg::ENTRY_COUNT_W
) (
    input logic clk_i,
    input logic rst_ni,
    input stk_pkg::stk_qos_cfg_t qos_cfg_i,
    input logic [stk_pkg::NUM_TENANTS-1:0] req_valid_i[NUM_PORTS],
    input req_t req_i[NUM_PORTS][stk_pkg::NUM_TENANTS],
    output logic [stk_pkg::NUM_TENANTS-1:0] grant_o[NUM_PORTS],
    input logic scrub_valid_i,
    input req_t scrub_req_i,
    output logic scrub_grant_o,
    input logic [COUNT_W-1:0] tenant_count_i[stk_pkg::NUM_TENANTS],
    input logic [COUNT_W-1:0] free_count_i,
    input logic [stk_pkg::NUM_TENANTS-1:0] has_tokens_i,
    output logic [stk_pkg::NUM_TENANTS-1:0] charge_o,
    input logic enq_ready_i,
    output logic enq_valid_o,
    output req_t enq_req_o
);

  import stk_pkg::*;

  localparam int unsigned NUM_HEADS = NUM_PORTS * NUM_TENANTS;
  localparam int unsigned SCRUB = NUM_HEADS;
  localparam int unsigned NUM_REQ = NUM_HEADS + 1;
  localparam int unsigned TENANT_IDX_W = stk_clog2(NUM_TENANTS);
  localparam int unsigned PORT_IDX_W = stk_clog2(NUM_PORTS);
  localparam int unsigned REQ_IDX_W = stk_clog2(NUM_REQ);
  localparam int unsigned REQ_W = $bits(req_t);

  // Head h of the flat vectors is tenant h / NUM_PORTS at port h % NUM_PORTS,
  // and the scrubber is the last requester.

  // ==========================================================================
  // Tenant admission flags
  // ==========================================================================
  // The counts are registered in the scheduler and include every enqueue up to
  // the last clock edge. With one grant per cycle the checks are exact.

  logic [NUM_TENANTS-1:0][NUM_PORTS-1:0] port_valid;
  logic [NUM_TENANTS-1:0]                present;
  logic [NUM_TENANTS-1:0]                cap_ok;
  logic [NUM_TENANTS-1:0]                tokens;
  logic [NUM_TENANTS-1:0]                admissible;
  logic                                  reserve_ok;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        port_valid[t][p] = req_valid_i[p][t];
      end
    end
  end

  assign reserve_ok = (free_count_i > qos_cfg_i.lc_reserve);
  assign tokens     = has_tokens_i;

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant_flags
    assign present[t] = |port_valid[t];
    assign cap_ok[t] = (tenant_count_i[t] < qos_cfg_i.entry_cap[t]);
    assign admissible[t] = cap_ok[t] && (qos_cfg_i.latency_class[t] || reserve_ok) &&
                           (tokens[t] || qos_cfg_i.work_conserving[t]);
  end

  // ==========================================================================
  // Starved heads
  // ==========================================================================

  logic [  NUM_REQ-1:0] req_valid;
  logic [  NUM_REQ-1:0] starving;
  logic [  NUM_REQ-1:0] starve_req;
  logic [  NUM_REQ-1:0] starve_grant;
  logic [  NUM_REQ-1:0] grant_vec;
  logic                 starve_any;
  logic [REQ_IDX_W-1:0] starve_idx;

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head
    assign req_valid[h]  = port_valid[h/NUM_PORTS][h%NUM_PORTS];
    assign starve_req[h] = req_valid[h] && starving[h] && admissible[h/NUM_PORTS];
  end

  assign req_valid[SCRUB]  = scrub_valid_i;
  assign starve_req[SCRUB] = scrub_valid_i && starving[SCRUB] && reserve_ok;

  for (genvar h = 0; h < NUM_REQ; h++) begin : g_wait
    stk_qos_wait u_wait (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .starve_cap_i(qos_cfg_i.starve_cap),
        .valid_i     (req_valid[h]),
        .grant_i     (grant_vec[h]),
        .starving_o  (starving[h])
    );
  end

  stk_rr_arb #(
      .N(NUM_REQ)
  ) u_starve_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (starve_req),
      .advance_i    (enq_ready_i),
      .grant_o      (starve_grant),
      .grant_idx_o  (starve_idx),
      .grant_valid_o(starve_any)
  );

  // ==========================================================================
  // Tenant tiers and deficits
  // ==========================================================================
  // The latency class with tokens goes first, then tenants with tokens, then
  // work-conserving tenants without. One deficit round robin serves the first
  // tier that has a candidate. Tier membership does not depend on a head being
  // shown, because a port hides write heads for some cycles and a tenant must
  // not lose its round while its write waits to be shown.

  localparam int unsigned DEFICIT_W = QUANTUM_W + 2;

  logic [NUM_TENANTS-1:0]                member_latency;
  logic [NUM_TENANTS-1:0]                member_tokens;
  logic [NUM_TENANTS-1:0]                member_borrow;
  logic [NUM_TENANTS-1:0]                tier_latency;
  logic [NUM_TENANTS-1:0]                tier_tokens;
  logic [NUM_TENANTS-1:0]                tier_borrow;
  logic [NUM_TENANTS-1:0]                member;
  logic [NUM_TENANTS-1:0]                eligible;
  logic [NUM_TENANTS-1:0]                pick;
  logic                                  replenish;
  logic [NUM_TENANTS-1:0][DEFICIT_W-1:0] deficit_q;
  logic [NUM_TENANTS-1:0][DEFICIT_W-1:0] deficit_d;
  logic [NUM_TENANTS-1:0][DEFICIT_W-1:0] refill;
  logic [NUM_TENANTS-1:0]                credit_q;

  assign member_latency = admissible & tokens & qos_cfg_i.latency_class;
  assign member_tokens  = admissible & tokens;
  assign member_borrow  = admissible & ~tokens;
  assign tier_latency   = present & member_latency;
  assign tier_tokens    = present & member_tokens;
  assign tier_borrow    = present & member_borrow;

  // A round ends when no candidate has credit left, and the grant of that
  // cycle already sees the new deficits. Each tier is evaluated on its own and
  // the first one with a candidate is taken afterwards, to keep the tier choice
  // off the replenish path.
  logic [NUM_TENANTS-1:0] latency_eligible;
  logic [NUM_TENANTS-1:0] tokens_eligible;
  logic [NUM_TENANTS-1:0] borrow_eligible;
  logic                   latency_replenish;
  logic                   tokens_replenish;
  logic                   borrow_replenish;

  assign latency_replenish = (tier_latency != '0) && ((tier_latency & credit_q) == '0);
  assign tokens_replenish  = (tier_tokens != '0) && ((tier_tokens & credit_q) == '0);
  assign borrow_replenish  = (tier_borrow != '0) && ((tier_borrow & credit_q) == '0);
  assign latency_eligible  = latency_replenish ? tier_latency : (tier_latency & credit_q);
  assign tokens_eligible   = tokens_replenish ? tier_tokens : (tier_tokens & credit_q);
  assign borrow_eligible   = borrow_replenish ? tier_borrow : (tier_borrow & credit_q);

  // Write heads first. A port shows a write head only in the cycles in which
  // its one write-buffer read serves this channel, while a read head stays
  // shown until it is granted. Taking an eligible write while it is shown lets
  // its tenant spend its deficit before the round ends. The write-first sets
  // are formed per tier beside the plain ones.
  logic [NUM_TENANTS-1:0][NUM_PORTS-1:0] port_write;
  logic [NUM_TENANTS-1:0]                present_write;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        port_write[t][p] = req_valid_i[p][t] && req_i[p][t].write;
      end
      present_write[t] = |port_write[t];
    end
  end

  // The writing test of a tier is split into a credit term and a replenish
  // term, so that only one AND-OR follows the replenish decision.
  logic [NUM_TENANTS-1:0] latency_write;
  logic [NUM_TENANTS-1:0] tokens_write;
  logic [NUM_TENANTS-1:0] borrow_write;
  logic                   latency_any_write;
  logic                   tokens_any_write;
  logic                   borrow_any_write;
  logic [NUM_TENANTS-1:0] latency_pick;
  logic [NUM_TENANTS-1:0] tokens_pick;
  logic [NUM_TENANTS-1:0] borrow_pick;

  assign latency_write = tier_latency & present_write;
  assign tokens_write = tier_tokens & present_write;
  assign borrow_write = tier_borrow & present_write;
  assign latency_any_write = ((latency_write & credit_q) != '0) ||
                             (latency_replenish && (latency_write != '0));
  assign tokens_any_write  = ((tokens_write & credit_q) != '0) ||
                             (tokens_replenish && (tokens_write != '0));
  assign borrow_any_write  = ((borrow_write & credit_q) != '0) ||
                             (borrow_replenish && (borrow_write != '0));
  assign latency_pick = latency_any_write ? (latency_eligible & present_write) : latency_eligible;
  assign tokens_pick = tokens_any_write ? (tokens_eligible & present_write) : tokens_eligible;
  assign borrow_pick = borrow_any_write ? (borrow_eligible & present_write) : borrow_eligible;

  always_comb begin
    if (tier_latency != '0) begin
      member    = member_latency;
      replenish = latency_replenish;
      eligible  = latency_eligible;
      pick      = latency_pick;
    end else if (tier_tokens != '0) begin
      member    = member_tokens;
      replenish = tokens_replenish;
      eligible  = tokens_eligible;
      pick      = tokens_pick;
    end else begin
      member    = member_borrow;
      replenish = borrow_replenish;
      eligible  = borrow_eligible;
      pick      = borrow_pick;
    end
  end

  // ---- Tenant choice -----------------------------------------------------------

  logic [ NUM_TENANTS-1:0] tenant_grant;
  logic [TENANT_IDX_W-1:0] tenant_idx;
  logic                    tenant_any;

  stk_rr_arb #(
      .N(NUM_TENANTS)
  ) u_tenant_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (pick),
      .advance_i    (enq_ready_i && !starve_any),
      .grant_o      (tenant_grant),
      .grant_idx_o  (tenant_idx),
      .grant_valid_o(tenant_any)
  );

  // ---- Port choice, one arbiter per tenant ------------------------------------

  logic [NUM_TENANTS-1:0][NUM_PORTS-1:0] port_grant;
  logic [NUM_TENANTS-1:0][    REQ_W-1:0] tenant_bits;

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_port_arb
    logic [PORT_IDX_W-1:0] port_idx;
    logic                  port_any;

    stk_rr_arb #(
        .N(NUM_PORTS)
    ) u_port_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (port_valid[t]),
        .advance_i    (enq_ready_i && !starve_any && tenant_grant[t]),
        .grant_o      (port_grant[t]),
        .grant_idx_o  (port_idx),
        .grant_valid_o(port_any)
    );

    always_comb begin
      tenant_bits[t] = '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        tenant_bits[t] = tenant_bits[t] | ({REQ_W{port_grant[t][p]}} & REQ_W'(req_i[p][t]));
      end
    end

    // Only the one-hot grant is used
    logic unused_port;
    assign unused_port = ^{port_idx, port_any};
  end

  // ==========================================================================
  // Grant
  // ==========================================================================

  logic                   scrub_pick;
  logic [NUM_TENANTS-1:0] grant_tenant;

  assign scrub_pick = scrub_valid_i && reserve_ok && !tenant_any;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      if (starve_any) begin
        grant_vec[h] = enq_ready_i && starve_grant[h];
      end else begin
        grant_vec[h] = enq_ready_i && tenant_grant[h/NUM_PORTS] && port_grant[h/NUM_PORTS][h%NUM_PORTS];
      end
    end
    if (starve_any) begin
      grant_vec[SCRUB] = enq_ready_i && starve_grant[SCRUB];
    end else begin
      grant_vec[SCRUB] = enq_ready_i && scrub_pick;
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      if (starve_any) begin
        grant_tenant[t] = |starve_grant[t*NUM_PORTS+:NUM_PORTS];
      end else begin
        grant_tenant[t] = tenant_grant[t];
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_grant
    for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
      assign grant_o[p][t] = grant_vec[t*NUM_PORTS+p];
    end
  end

  assign scrub_grant_o = grant_vec[SCRUB];
  assign charge_o      = enq_ready_i ? grant_tenant : '0;
  assign enq_valid_o   = enq_ready_i && (starve_any || tenant_any || scrub_pick);

  // ---- Granted head ----------------------------------------------------------

  logic [REQ_W-1:0] starve_bits;
  logic [REQ_W-1:0] dwrr_bits;
  logic [REQ_W-1:0] enq_bits;
  req_t             enq_req;

  always_comb begin
    starve_bits = {REQ_W{starve_grant[SCRUB]}} & REQ_W'(scrub_req_i);
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      starve_bits = starve_bits |
          ({REQ_W{starve_grant[h]}} & REQ_W'(req_i[h%NUM_PORTS][h/NUM_PORTS]));
    end
  end

  always_comb begin
    dwrr_bits = '0;
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      dwrr_bits = dwrr_bits | ({REQ_W{tenant_grant[t]}} & tenant_bits[t]);
    end
  end

  always_comb begin
    if (starve_any) begin
      enq_bits = starve_bits;
    end else if (tenant_any) begin
      enq_bits = dwrr_bits;
    end else begin
      enq_bits = REQ_W'(scrub_req_i);
    end
  end

  // The class bit comes from the committed flags, never from the port
  always_comb begin
    enq_req    = req_t'(enq_bits);
    enq_req.lc = |(grant_tenant & qos_cfg_i.latency_class);
    if (!enq_valid_o) begin
      enq_req = req_t'('0);
    end
  end

  assign enq_req_o = enq_req;

  // ==========================================================================
  // Deficit update
  // ==========================================================================
  // A replenishment adds a quantum to every member of the served tier, shown or
  // not, so a tenant whose write head was hidden when the round ended keeps
  // the credit it had left. A quantum is added only below two quanta, so a
  // deficit stays below three. The refill is computed from registers only.

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_refill
    logic [DEFICIT_W-1:0] quantum;
    logic [DEFICIT_W-1:0] carry_limit;

    assign quantum     = DEFICIT_W'(qos_cfg_i.quantum[t]);
    assign carry_limit = quantum << 1;
    assign refill[t]   = (deficit_q[t] < carry_limit) ? (deficit_q[t] + quantum) : deficit_q[t];
  end

  always_comb begin
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      deficit_d[t] = (replenish && member[t]) ? refill[t] : deficit_q[t];
      if (charge_o[t] && (deficit_d[t] != '0)) begin
        deficit_d[t] = deficit_d[t] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
      credit_q  <= '0;
    end else begin
      deficit_q <= deficit_d;
      for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
        credit_q[t] <= (deficit_d[t] != '0);
      end
    end
  end

  // Fields used by the scheduler and the ports, and unused indices
  logic unused;
  assign unused = ^{qos_cfg_i.token_rate, qos_cfg_i.token_depth, qos_cfg_i.rd_slot_cap,
                        qos_cfg_i.wr_line_cap, qos_cfg_i.sched, starve_idx, tenant_idx};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic tenant_fields_ok;
  logic granted_cap_ok;
  logic granted_reserve_ok;
  logic granted_tokens_ok;
  logic granted_starving_ok;
  logic quantum_zero;
  logic any_admissible;
  logic refill_ok;
  logic write_first_ok;

  always_comb begin
    tenant_fields_ok    = 1'b1;
    granted_cap_ok      = 1'b1;
    granted_reserve_ok  = 1'b1;
    granted_tokens_ok   = 1'b1;
    granted_starving_ok = 1'b1;
    quantum_zero        = 1'b0;
    any_admissible      = scrub_valid_i && reserve_ok;
    refill_ok           = 1'b1;
    write_first_ok      = 1'b1;
    if (enq_ready_i && !starve_any && ((eligible & present_write) != '0) &&
        ((tenant_grant & present_write) == '0)) begin
      write_first_ok = 1'b0;
    end
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      quantum_zero = quantum_zero || (qos_cfg_i.quantum[t] == '0);
      if (replenish && member[t] && (32'(deficit_d[t]) + 32'(charge_o[t]) <
                                     32'(qos_cfg_i.quantum[t]))) begin
        refill_ok = 1'b0;
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (req_valid_i[p][t] && (32'(req_i[p][t].tenant) != t)) begin
          tenant_fields_ok = 1'b0;
        end
        if (req_valid_i[p][t] && admissible[t]) begin
          any_admissible = 1'b1;
        end
        if (grant_o[p][t]) begin
          granted_cap_ok     = granted_cap_ok && (tenant_count_i[t] < qos_cfg_i.entry_cap[t]);
          granted_reserve_ok = granted_reserve_ok && (qos_cfg_i.latency_class[t] || reserve_ok);
          granted_tokens_ok  = granted_tokens_ok && (tokens[t] || qos_cfg_i.work_conserving[t]);
        end
      end
    end
    if (scrub_grant_o) begin
      granted_reserve_ok = granted_reserve_ok && reserve_ok;
    end
    if (enq_ready_i && (starve_req != '0)) begin
      granted_starving_ok = ((grant_vec & starve_req) != '0);
    end
  end

  initial assert (CFG.num_tenants == NUM_TENANTS && NUM_PORTS >= 1 && NUM_PORTS <= MAX_PORTS);

  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_vec));
  a_grant_needs_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enq_ready_i |-> grant_vec == '0);
  a_grant_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_vec & ~req_valid) == '0);
  a_enq_matches_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_valid_o == (grant_vec != '0));
  a_charge_matches_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      charge_o
  ) && ((charge_o != '0) == (enq_valid_o && !scrub_grant_o)));
  a_tenant_field :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tenant_fields_ok);
  a_entry_cap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) granted_cap_ok);
  a_reserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni) granted_reserve_ok);
  a_tokens :
  assert property (@(posedge clk_i) disable iff (!rst_ni) granted_tokens_ok);
  a_starving_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) granted_starving_ok);
  a_work_conserving :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (enq_ready_i && any_admissible) |-> enq_valid_o);
  a_lc_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   enq_valid_o |-> (enq_req_o.lc == (!scrub_grant_o &&
                                                     qos_cfg_i.latency_class[enq_req_o.tenant])));
  a_write_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_first_ok);
  a_member_refilled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refill_ok);
  a_quantum_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !quantum_zero);
`endif

endmodule
