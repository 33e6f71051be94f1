// ============================================================================
// stk_elog_arb.sv
// Error-log event queues and arbiter over the channels
// ============================================================================

module stk_elog_arb #(
    parameter  int unsigned NUM_CHANNELS = 4,
    parameter  int unsigned QUEUE_DEPTH  = 4,
    localparam int unsigned EVENTS_W     = $clog2(NUM_CHANNELS + 2)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  stk_pkg::stk_ecc_evt_t                   ecc_evt_i[NUM_CHANNELS],
    output logic                                    push_o,
    output stk_pkg::stk_elog_entry_t                entry_o,
    output logic                     [EVENTS_W-1:0] events_o
);

  import stk_pkg::*;

  localparam int unsigned IDX_W = stk_clog2(NUM_CHANNELS);
  localparam int unsigned CORRECTION_CAP = 8;
  localparam int unsigned PASS_W = $clog2(CORRECTION_CAP + 1);

  typedef logic [NUM_CHANNELS-1:0] chan_vec_t;

  // ---- Event register --------------------------------------------------------
  // Corrections that stay inside the erased lanes are counted by the
  // registers and never logged, because a failing lane would flood the log.

  chan_vec_t       first_q;
  chan_vec_t       second_q;
  stk_elog_entry_t entry_q  [NUM_CHANNELS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= '0;
      second_q <= '0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        entry_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        logic urgent;
        logic corrected;
        urgent = ecc_evt_i[c].missing
               || (ecc_evt_i[c].status.ecc_class == ECC_UNCORRECTABLE)
               || (ecc_evt_i[c].status.ecc_class == ECC_POISON);
        corrected = (ecc_evt_i[c].status.ecc_class == ECC_CORRECTED) && ecc_evt_i[c].status.outside;
        first_q[c]  <= ecc_evt_i[c].valid && urgent;
        second_q[c] <= ecc_evt_i[c].valid && !urgent && corrected;
        if (ecc_evt_i[c].valid) begin
          entry_q[c].channel   <= CH_W'(c);
          entry_q[c].loc       <= ecc_evt_i[c].loc;
          entry_q[c].ecc_class <= ecc_evt_i[c].status.ecc_class;
          entry_q[c].missing   <= ecc_evt_i[c].missing;
          entry_q[c].scrub     <= ecc_evt_i[c].scrub;
          entry_q[c].record    <= ecc_evt_i[c].record;
          entry_q[c].errors    <= ecc_evt_i[c].status.errors;
          entry_q[c].erasures  <= ecc_evt_i[c].status.erasures;
        end
      end
    end
  end

  // ---- Queues ----------------------------------------------------------------
  // Each channel has one queue per group, so a correction never holds an
  // uncorrectable event of its own channel back.

  chan_vec_t       first_valid;
  chan_vec_t       second_valid;
  chan_vec_t       first_take;
  chan_vec_t       second_take;
  chan_vec_t       first_drop;
  chan_vec_t       second_drop;
  stk_elog_entry_t first_entry  [NUM_CHANNELS];
  stk_elog_entry_t second_entry [NUM_CHANNELS];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_queue
    stk_elog_queue #(
        .DEPTH(QUEUE_DEPTH)
    ) u_first (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .arrive_i(first_q[c]),
        .entry_i (entry_q[c]),
        .take_i  (first_take[c]),
        .valid_o (first_valid[c]),
        .entry_o (first_entry[c]),
        .drop_o  (first_drop[c])
    );

    stk_elog_queue #(
        .DEPTH(QUEUE_DEPTH)
    ) u_second (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .arrive_i(second_q[c]),
        .entry_i (entry_q[c]),
        .take_i  (second_take[c]),
        .valid_o (second_valid[c]),
        .entry_o (second_entry[c]),
        .drop_o  (second_drop[c])
    );
  end

  // ---- Choice ----------------------------------------------------------------
  // The first group goes ahead of the second, except that the second group is
  // served once it has been passed over CORRECTION_CAP times. Each group has
  // its own round robin, which moves only when that group is served.

  chan_vec_t              first_grant;
  chan_vec_t              second_grant;
  logic      [ IDX_W-1:0] first_index;
  logic      [ IDX_W-1:0] second_index;
  logic                   first_any;
  logic                   second_any;
  logic      [PASS_W-1:0] passed_q;
  logic                   second_due;
  logic                   first_served;

  stk_rr_arb #(
      .N(NUM_CHANNELS)
  ) u_first_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (first_valid),
      .advance_i    (first_served),
      .grant_o      (first_grant),
      .grant_idx_o  (first_index),
      .grant_valid_o(first_any)
  );

  stk_rr_arb #(
      .N(NUM_CHANNELS)
  ) u_second_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (second_valid),
      .advance_i    (!first_served),
      .grant_o      (second_grant),
      .grant_idx_o  (second_index),
      .grant_valid_o(second_any)
  );

  assign second_due = second_any && (32'(passed_q) >= CORRECTION_CAP);
  assign first_served = first_any && !second_due;

  assign first_take = first_served ? first_grant : '0;
  assign second_take = first_served ? '0 : second_grant;

  assign push_o = first_any || second_any;
  assign entry_o = first_served ? first_entry[first_index] : second_entry[second_index];

  // ---- Correction cap --------------------------------------------------------
  // Counts first-group takes that passed over an offered second-group head.
  // The second group empties only by its own takes, which clear the count, so
  // the count is zero whenever no second-group head is offered.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else if (second_take != '0) begin
      passed_q <= '0;
    end else if (first_served && second_any) begin
      passed_q <= passed_q + 1'b1;
    end
  end

  // ---- Events resolved -------------------------------------------------------
  // The entry offered to the log and every arrival that found its queue full

  always_comb begin
    events_o = EVENTS_W'(push_o);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      events_o = events_o + EVENTS_W'(first_drop[c]) + EVENTS_W'(second_drop[c]);
    end
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (first_q & second_q) == '0);
  a_take_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({first_take, second_take}));
  a_take_first_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (first_any && !second_due) |-> ((first_take != '0) && (second_take == '0)));
  a_take_second_when_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   second_due |-> ((second_take != '0) && (first_take == '0)));
  a_passed_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(passed_q) <= CORRECTION_CAP);
  a_passed_only_while_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (passed_q != '0) |-> second_any);
  a_passed_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (second_take != '0) |=> (passed_q == '0));
  a_passed_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (first_served && second_any) |=> (passed_q == $past(
      passed_q
  ) + 1'b1));
  a_push_when_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push_o == ((first_valid | second_valid) != '0));
  a_one_drop_per_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (first_drop & second_drop) == '0);
  a_events_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(events_o) <= NUM_CHANNELS + 1);
`endif

endmodule
