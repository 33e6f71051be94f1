// ============================================================================
// stk_ecc_erasure.sv
// Double-buffered erasure locator built one lane per cycle
// ============================================================================

module stk_ecc_erasure
  import stk_ecc_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  stk_pkg::stk_lane_mask_t       mask_i,
    input  logic                          load_i,
    output logic                          busy_o,
    output logic                          full_o,
    output logic                          active_o,
    output erasure_bank_t           [1:0] bank_o
);

  typedef enum logic {
    ERASURE_IDLE,
    ERASURE_BUILD
  } erasure_state_e;

  localparam erasure_bank_t EMPTY_BANK = '{
      locator  : gf_locator_t'(1),
      reversed : gf_syndrome_t'(1),
      poison   : POISON_SYNDROME,
      count    : '0
  };

  erasure_state_e                state_q;
  stk_pkg::stk_lane_mask_t       pending_q;
  erasure_bank_t                 work_q;
  erasure_bank_t           [1:0] bank_q;
  logic                          active_q;

  stk_pkg::stk_lane_mask_t       lowest;
  gf_t                           locator;
  erasure_bank_t                 work_next;
  logic                          build_done;
  logic                          commit;

  // ---- Next erased lane ----------------------------------------------------

  assign lowest = pending_q & (~pending_q + 1'b1);

  always_comb begin
    locator = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      locator |= lowest[lane] ? gf_alpha(lane_power(lane)) : '0;
    end
  end

  // ---- Multiply in one factor ----------------------------------------------
  // locator by (1 + X z), reversed by (z + X), and the poison window by the
  // same (z + X) step, which shifts it down one coefficient.

  always_comb begin
    work_next = work_q;
    for (int unsigned j = 1; j < LOCATOR_LEN; j++) begin
      work_next.locator[j] = work_q.locator[j] ^ gf_mul(locator, work_q.locator[j-1]);
    end
    work_next.reversed[0] = gf_mul(locator, work_q.reversed[0]);
    for (int unsigned j = 1; j < CHECK_LANES; j++) begin
      work_next.reversed[j] = work_q.reversed[j-1] ^ gf_mul(locator, work_q.reversed[j]);
    end
    for (int unsigned i = 0; i < CHECK_LANES - 1; i++) begin
      work_next.poison[i] = work_q.poison[i+1] ^ gf_mul(locator, work_q.poison[i]);
    end
    work_next.poison[CHECK_LANES-1] = gf_mul(locator, work_q.poison[CHECK_LANES-1]);
    work_next.count = work_q.count + 1'b1;
  end

  // ---- Control -------------------------------------------------------------
  // A load while busy restarts the build with the newer mask. Only the
  // inactive bank is written, so a codeword that entered before the commit
  // still reads the bank that was active when it entered.

  assign build_done = (pending_q == '0);
  assign commit     = (state_q == ERASURE_BUILD) && build_done && !load_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= ERASURE_IDLE;
      pending_q <= '0;
      work_q    <= EMPTY_BANK;
      bank_q    <= {EMPTY_BANK, EMPTY_BANK};
      active_q  <= 1'b0;
    end else if (load_i) begin
      state_q   <= ERASURE_BUILD;
      pending_q <= mask_i;
      work_q    <= EMPTY_BANK;
    end else if (commit) begin
      state_q           <= ERASURE_IDLE;
      bank_q[!active_q] <= work_q;
      active_q          <= !active_q;
    end else if (state_q == ERASURE_BUILD) begin
      pending_q <= pending_q & ~lowest;
      work_q    <= work_next;
    end
  end

  assign busy_o   = (state_q == ERASURE_BUILD);
  assign full_o   = (bank_q[active_q].count == erasure_count_t'(MAX_ERASURES));
  assign active_o = active_q;
  assign bank_o   = bank_q;

  // ---- Assertions ----------------------------------------------------------
`ifndef SYNTHESIS
  logic          [$clog2(MAX_ERASURES + 3)-1:0] build_cycles_q;
  erasure_bank_t                                active_bank;

  assign active_bank = bank_q[active_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_cycles_q <= '0;
    end else if (load_i || state_q == ERASURE_IDLE) begin
      build_cycles_q <= '0;
    end else begin
      build_cycles_q <= build_cycles_q + 1'b1;
    end
  end

  a_mask_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> $countones(
      mask_i
  ) <= MAX_ERASURES);
  a_count_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      work_q.count + erasure_count_t'($countones(
      pending_q
  )) <= erasure_count_t'(MAX_ERASURES));
  a_one_lane_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == ERASURE_BUILD) && !build_done && !load_i |=>
      $countones(
      pending_q
  ) == $countones(
      $past(pending_q)
  ) - 1);
  a_build_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(build_cycles_q) <= MAX_ERASURES + 1);
  a_active_bank_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> bank_q[$past(
      active_q
  )] == $past(
      active_bank
  ));
`endif

endmodule
