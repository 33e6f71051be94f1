// ============================================================================
// stk_elog_arb.sv
// Error-log arbiter over the channels' decoder results
// ============================================================================

module stk_elog_arb #(
    parameter  int unsigned NUM_CHANNELS = 4,
    localparam int unsigned EVENTS_W     = $clog2(NUM_CHANNELS + 1)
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

  typedef logic [NUM_CHANNELS-1:0] chan_vec_t;

  // ---- Event register --------------------------------------------------------
  // Corrections that stay inside the erased lanes are counted by the
  // registers and never logged, because a failing lane would flood the log.

  chan_vec_t       log_q;
  chan_vec_t       urgent_q;
  stk_elog_entry_t entry_q  [NUM_CHANNELS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_q    <= '0;
      urgent_q <= '0;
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
        log_q[c]    <= ecc_evt_i[c].valid && (urgent || corrected);
        urgent_q[c] <= ecc_evt_i[c].valid && urgent;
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

  // ---- Choice ----------------------------------------------------------------
  // Uncorrectable, poison and missing lines go first, then corrections, round
  // robin over the channels in both groups.

  chan_vec_t             candidates;
  chan_vec_t             grant;
  logic      [IDX_W-1:0] grant_index;
  logic                  grant_valid;

  assign candidates = (|urgent_q) ? urgent_q : log_q;

  stk_rr_arb #(
      .N(NUM_CHANNELS)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (candidates),
      .advance_i    (1'b1),
      .grant_o      (grant),
      .grant_idx_o  (grant_index),
      .grant_valid_o(grant_valid)
  );

  assign push_o  = grant_valid;
  assign entry_o = entry_q[grant_index];

  always_comb begin
    events_o = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      events_o = events_o + EVENTS_W'(log_q[c]);
    end
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_urgent_is_logged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (urgent_q & ~log_q) == '0);
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));
  a_grant_urgent_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (|urgent_q) |-> ((grant & urgent_q) != '0));
  a_push_when_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_o == (|log_q));
`endif

endmodule
