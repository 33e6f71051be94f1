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
  localparam int unsigned PORT_IDX_W = stk_clog2(NUM_PORTS);
  localparam int unsigned REQ_W = $bits(req_t);

  // Head h of the flat vectors is tenant h / NUM_PORTS at port h % NUM_PORTS,
  // and the scrubber is the last requester.

  // ==========================================================================
  // Tenant admission flags
  // ==========================================================================
  // The counts are registered in the scheduler and include every enqueue up to
  // the last clock edge. With one grant per cycle the checks are exact. The
  // count compares (room) settle last of all inputs, so the searches below
  // apply them after everything else is known.

  logic [NUM_TENANTS-1:0][NUM_PORTS-1:0] port_valid;
  logic [NUM_TENANTS-1:0]                present;
  logic [NUM_TENANTS-1:0]                cap_ok;
  logic [NUM_TENANTS-1:0]                tokens;
  logic [NUM_TENANTS-1:0]                room;
  logic [NUM_TENANTS-1:0]                funded;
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
    assign room[t] = cap_ok[t] && (qos_cfg_i.latency_class[t] || reserve_ok);
    assign funded[t] = tokens[t] || qos_cfg_i.work_conserving[t];
    assign admissible[t] = room[t] && funded[t];
  end

  // ==========================================================================
  // Starved heads
  // ==========================================================================
  // The starvation round robin is searched per tenant group, with the
  // scrubber as a group of its own. A group's place in the order is before
  // every other group when it has a starving request above the pointer, and
  // by group number otherwise. The first group in that order that has room
  // wins, and its head is the first one above the pointer, or the first one
  // if none is above. The places are known before the count compares settle,
  // so room enters only in the last gates.

  localparam int unsigned NUM_GROUPS = NUM_TENANTS + 1;

  logic [   NUM_REQ-1:0]                 req_valid;
  logic [   NUM_REQ-1:0]                 starving;
  logic [   NUM_REQ-1:0]                 starve_req;
  logic [   NUM_REQ-1:0]                 starve_above_q;
  logic [   NUM_REQ-1:0]                 starve_from_winner;
  logic [   NUM_REQ-1:0]                 starve_grant;
  logic [   NUM_REQ-1:0]                 grant_vec;
  logic [NUM_GROUPS-1:0]                 group_room;
  logic [NUM_GROUPS-1:0]                 group_funded;
  logic [NUM_GROUPS-1:0][ NUM_PORTS-1:0] group_raw;
  logic [NUM_GROUPS-1:0][ NUM_PORTS-1:0] group_above;
  logic [NUM_GROUPS-1:0][ NUM_PORTS-1:0] group_above_first;
  logic [NUM_GROUPS-1:0][ NUM_PORTS-1:0] group_plain_first;
  logic [NUM_GROUPS-1:0]                 group_listed;
  logic [NUM_GROUPS-1:0]                 group_above_any;
  logic [NUM_GROUPS-1:0][ NUM_PORTS-1:0] group_first;
  logic [NUM_GROUPS-1:0][NUM_GROUPS-1:0] group_ahead;
  logic [NUM_GROUPS-1:0]                 group_win;
  logic                                  starve_any;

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

  // Group NUM_TENANTS holds the scrubber alone in its lowest slot
  always_comb begin
    group_raw   = '0;
    group_above = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      group_raw[h/NUM_PORTS][h%NUM_PORTS]   = req_valid[h] && starving[h];
      group_above[h/NUM_PORTS][h%NUM_PORTS] = req_valid[h] && starving[h] && starve_above_q[h];
    end
    group_raw[NUM_TENANTS][0]   = scrub_valid_i && starving[SCRUB];
    group_above[NUM_TENANTS][0] = scrub_valid_i && starving[SCRUB] && starve_above_q[SCRUB];
  end

  assign group_room   = {reserve_ok, room};
  assign group_funded = {1'b1, funded};

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_starve_group
    logic [PORT_IDX_W-1:0] above_idx;
    logic [PORT_IDX_W-1:0] plain_idx;
    logic                  above_any;
    logic                  plain_any;

    stk_find_first #(
        .N(NUM_PORTS)
    ) u_above (
        .vector_i(group_above[g]),
        .onehot_o(group_above_first[g]),
        .index_o (above_idx),
        .any_o   (above_any)
    );

    stk_find_first #(
        .N(NUM_PORTS)
    ) u_plain (
        .vector_i(group_raw[g]),
        .onehot_o(group_plain_first[g]),
        .index_o (plain_idx),
        .any_o   (plain_any)
    );

    assign group_above_any[g] = above_any;
    assign group_listed[g]    = plain_any && group_funded[g];
    assign group_first[g]     = above_any ? group_above_first[g] : group_plain_first[g];

    // Only the one-hot result is used
    logic unused_group;
    assign unused_group = ^{above_idx, plain_idx};
  end

  // ---- Group choice ------------------------------------------------------------

  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      for (int unsigned u = 0; u < NUM_GROUPS; u++) begin
        group_ahead[g][u] = group_listed[u] &&
            ((group_above_any[u] && !group_above_any[g]) ||
             ((group_above_any[u] == group_above_any[g]) && (u < g)));
      end
      group_win[g] = group_listed[g] && group_room[g] && ((group_ahead[g] & group_room) == '0);
    end
  end

  assign starve_any = ((group_listed & group_room) != '0);

  always_comb begin
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      starve_grant[h] = group_win[h/NUM_PORTS] && group_first[h/NUM_PORTS][h%NUM_PORTS];
    end
    starve_grant[SCRUB] = group_win[NUM_TENANTS];
  end

  // ---- Starvation pointer ------------------------------------------------------

  always_comb begin
    starve_from_winner = starve_grant;
    for (int unsigned shift = 1; shift < NUM_REQ; shift = shift * 2) begin
      starve_from_winner = starve_from_winner | (starve_from_winner << shift);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starve_above_q <= '1;
    end else if (enq_ready_i && starve_any) begin
      starve_above_q <= starve_from_winner << 1;
    end
  end

  // ==========================================================================
  // Tenant tiers and deficits
  // ==========================================================================
  // The latency class with tokens goes first, then tenants with tokens, then
  // work-conserving tenants without. One deficit round robin serves the first
  // tier that has a candidate. Tier membership does not depend on a head being
  // shown, because a port hides write heads for some cycles and a tenant must
  // not lose its round while its write waits to be shown.

  localparam int unsigned DEFICIT_W = QUANTUM_W + 2;
  localparam int unsigned NUM_TIERS = 3;

  logic [  NUM_TIERS-1:0][NUM_TENANTS-1:0] tier_member;
  logic [  NUM_TIERS-1:0]                  tier_present;
  logic [  NUM_TIERS-1:0]                  tier_credit;
  logic [NUM_TENANTS-1:0]                  member;
  logic                                    replenish;
  logic [NUM_TENANTS-1:0][  DEFICIT_W-1:0] deficit_q;
  logic [NUM_TENANTS-1:0][  DEFICIT_W-1:0] deficit_d;
  logic [NUM_TENANTS-1:0][  DEFICIT_W-1:0] refill;
  logic [NUM_TENANTS-1:0]                  credit_q;

  logic [  NUM_TIERS-1:0][NUM_TENANTS-1:0] tier_funded;

  assign tier_funded[0] = tokens & qos_cfg_i.latency_class;
  assign tier_funded[1] = tokens;
  assign tier_funded[2] = ~tokens & qos_cfg_i.work_conserving;

  for (genvar x = 0; x < NUM_TIERS; x++) begin : g_tier_member
    assign tier_member[x] = tier_funded[x] & room;
  end

  // A round ends when no candidate of the served tier has credit left. The
  // grant of that cycle already sees the new deficits.
  for (genvar x = 0; x < NUM_TIERS; x++) begin : g_tier
    assign tier_present[x] = ((tier_member[x] & present) != '0);
    assign tier_credit[x]  = ((tier_member[x] & present & credit_q) != '0);
  end

  always_comb begin
    member    = tier_member[NUM_TIERS-1];
    replenish = 1'b0;
    for (int x = NUM_TIERS - 1; x >= 0; x--) begin
      if (tier_present[x]) begin
        member    = tier_member[x];
        replenish = !tier_credit[x];
      end
    end
  end

  // ---- Tenant choice -----------------------------------------------------------
  // The pick of a tier is its candidates with credit, or all of its candidates
  // in a replenishing cycle, narrowed to those that show a write head when one
  // of them does, and the round robin takes the first pick at or after the
  // pointer. Unrolled, this is one order over every tenant that shows a head
  // and is funded, sorted by tier, then credit, then a shown write, then a
  // place at or after the pointer, then tenant number. A port shows a write
  // head only in the cycles in which its one write-buffer read serves this
  // channel, which is why a shown write goes first. The winner is the first
  // tenant of that order that has room. The keys are known before the count
  // compares settle, so room enters only in the last gates.

  localparam int unsigned KEY_W = 5;

  logic [NUM_TENANTS-1:0]                  listed;
  logic [NUM_TENANTS-1:0][      KEY_W-1:0] tenant_key;
  logic [NUM_TENANTS-1:0][NUM_TENANTS-1:0] tenant_ahead;
  logic [NUM_TENANTS-1:0]                  tenant_above_q;
  logic [NUM_TENANTS-1:0]                  tenant_from_winner;
  logic [NUM_TENANTS-1:0]                  tenant_grant;
  logic                                    tenant_any;
  logic [NUM_TENANTS-1:0][  NUM_PORTS-1:0] port_write;
  logic [NUM_TENANTS-1:0]                  present_write;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        port_write[t][p] = req_valid_i[p][t] && req_i[p][t].write;
      end
      present_write[t] = |port_write[t];
    end
  end

  assign listed = present & funded;

  // Tier in the upper two bits, a lower key goes first
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant_key
    assign tenant_key[t] = {
      !tokens[t],
      tokens[t] && !qos_cfg_i.latency_class[t],
      !credit_q[t],
      !present_write[t],
      !tenant_above_q[t]
    };
  end

  always_comb begin
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      for (int unsigned u = 0; u < NUM_TENANTS; u++) begin
        tenant_ahead[t][u] = listed[u] && ((tenant_key[u] < tenant_key[t]) ||
                                           ((tenant_key[u] == tenant_key[t]) && (u < t)));
      end
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant_grant
    assign tenant_grant[t] = listed[t] && room[t] && ((tenant_ahead[t] & room) == '0);
  end

  // Every tier is a subset of the admissible tenants
  assign tenant_any = ((present & admissible) != '0);

  // ---- Tenant pointer ----------------------------------------------------------

  always_comb begin
    tenant_from_winner = tenant_grant;
    for (int unsigned shift = 1; shift < NUM_TENANTS; shift = shift * 2) begin
      tenant_from_winner = tenant_from_winner | (tenant_from_winner << shift);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tenant_above_q <= '1;
    end else if (enq_ready_i && !starve_any && tenant_any) begin
      tenant_above_q <= tenant_from_winner << 1;
    end
  end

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

  // A starving requester overrides the round robin. The override is applied
  // to the eight tenant grants and the scrub pick only, to keep the fanout of
  // starve_any off the head grants and the request multiplexer.
  logic                   scrub_pick;
  logic                   scrub_dwrr;
  logic [NUM_TENANTS-1:0] dwrr_tenant;
  logic [NUM_TENANTS-1:0] grant_tenant;

  assign scrub_pick  = scrub_valid_i && reserve_ok && !tenant_any;
  assign scrub_dwrr  = scrub_pick && !starve_any;
  assign dwrr_tenant = starve_any ? '0 : tenant_grant;

  always_comb begin
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      grant_vec[h] = enq_ready_i && (starve_grant[h] ||
                                     (dwrr_tenant[h/NUM_PORTS] &&
                                      port_grant[h/NUM_PORTS][h%NUM_PORTS]));
    end
    grant_vec[SCRUB] = enq_ready_i && (starve_grant[SCRUB] || scrub_dwrr);
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_grant_tenant
    assign grant_tenant[t] = (starve_grant[t*NUM_PORTS+:NUM_PORTS] != '0) || dwrr_tenant[t];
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
  // The head of each starvation group is selected by its in-group search,
  // ahead of the group choice. Each of the three terms is zero unless its
  // choice is the one taken.

  logic [NUM_GROUPS-1:0][REQ_W-1:0] group_bits;
  logic [     REQ_W-1:0]            starve_bits;
  logic [     REQ_W-1:0]            dwrr_bits;
  logic [     REQ_W-1:0]            enq_bits;
  req_t                             enq_req;

  always_comb begin
    group_bits = '0;
    for (int unsigned h = 0; h < NUM_HEADS; h++) begin
      group_bits[h/NUM_PORTS] = group_bits[h/NUM_PORTS] |
          ({REQ_W{group_first[h/NUM_PORTS][h%NUM_PORTS]}} &
           REQ_W'(req_i[h%NUM_PORTS][h/NUM_PORTS]));
    end
    group_bits[NUM_TENANTS] = REQ_W'(scrub_req_i);
  end

  always_comb begin
    starve_bits = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      starve_bits = starve_bits | ({REQ_W{group_win[g]}} & group_bits[g]);
    end
  end

  always_comb begin
    dwrr_bits = '0;
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      dwrr_bits = dwrr_bits | ({REQ_W{dwrr_tenant[t]}} & tenant_bits[t]);
    end
  end

  assign enq_bits = {REQ_W{enq_ready_i}} &
      (starve_bits | dwrr_bits | ({REQ_W{scrub_dwrr}} & REQ_W'(scrub_req_i)));

  // The class bit comes from the committed flags, never from the port
  always_comb begin
    enq_req    = req_t'(enq_bits);
    enq_req.lc = |(charge_o & qos_cfg_i.latency_class);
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

  // Fields used by the scheduler and the ports
  logic unused;
  assign unused = ^{qos_cfg_i.token_rate, qos_cfg_i.token_depth, qos_cfg_i.rd_slot_cap,
                        qos_cfg_i.wr_line_cap, qos_cfg_i.sched};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Tier rule and round robins written plainly, to check the ordered choices
  logic [NUM_TENANTS-1:0] eligible;
  logic [NUM_TENANTS-1:0] pick;
  logic [NUM_TENANTS-1:0] pick_above;
  logic [NUM_TENANTS-1:0] tenant_expected;
  logic [    NUM_REQ-1:0] starve_above;
  logic [    NUM_REQ-1:0] starve_expected;

  always_comb begin
    logic [NUM_TENANTS-1:0] candidates;
    logic [NUM_TENANTS-1:0] with_credit;

    eligible = '0;
    for (int x = NUM_TIERS - 1; x >= 0; x--) begin
      candidates  = tier_member[x] & present;
      with_credit = candidates & credit_q;
      if (candidates != '0) begin
        eligible = (with_credit != '0) ? with_credit : candidates;
      end
    end
    pick = ((eligible & present_write) != '0) ? (eligible & present_write) : eligible;
    pick_above = pick & tenant_above_q;
    tenant_expected = '0;
    for (int t = NUM_TENANTS - 1; t >= 0; t--) begin
      if ((pick_above != '0) ? pick_above[t] : pick[t]) begin
        tenant_expected = NUM_TENANTS'(1) << t;
      end
    end
    starve_above = starve_req & starve_above_q;
    starve_expected = '0;
    for (int h = NUM_REQ - 1; h >= 0; h--) begin
      if ((starve_above != '0) ? starve_above[h] : starve_req[h]) begin
        starve_expected = NUM_REQ'(1) << h;
      end
    end
  end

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
  a_tenant_search :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tenant_grant == tenant_expected);
  a_tenant_any :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tenant_any == (pick != '0));
  a_starve_search :
  assert property (@(posedge clk_i) disable iff (!rst_ni) starve_grant == starve_expected);
  a_quantum_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !quantum_zero);
`endif

endmodule
