// ============================================================================
// m37_miter.sv
// Original and mutated stk_power side by side
// ============================================================================

module m37_miter
  import stk_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         enable_i,
    input logic                                         commit_i,
    input logic [           $bits(stk_power_cfg_t)-1:0] cfg_i,
    input logic [                                  5:0] quiet_cycles_i,
    input logic                                         enq_valid_i,
    input logic                                         idle_i,
    input logic                                         col_valid_i,
    input logic [             $bits(stk_ref_req_t)-1:0] ref_req_i,
    input logic [                                  4:0] owed_i,
    input logic [NUM_BANKS*$bits(stk_bank_state_t)-1:0] bank_state_i,
    input logic [NUM_BANKS*$bits(stk_bank_ready_t)-1:0] ready_now_i,
    input logic [          $bits(stk_chan_ready_t)-1:0] chan_now_i
);

  typedef struct packed {
    logic                                hold;
    logic                                flush;
    logic                                self_refresh;
    logic [$bits(stk_row_cmd_t)-1:0]     cmd;
    logic [$bits(stk_power_state_e)-1:0] state;
  } outputs_t;

  // ---- Reset in the first cycle ----------------------------------------------
  // Every register of stk_power is reset, so both copies start from their
  // reset values and any input sequence follows.

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = rst_ni && started_q;

  // ---- Copies ------------------------------------------------------------------

  outputs_t gold;
  outputs_t gate;

  stk_power_gold u_gold (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .enable_i      (enable_i),
      .commit_i      (commit_i),
      .cfg_i         (cfg_i),
      .quiet_cycles_i(quiet_cycles_i),
      .enq_valid_i   (enq_valid_i),
      .idle_i        (idle_i),
      .col_valid_i   (col_valid_i),
      .ref_req_i     (ref_req_i),
      .owed_i        (owed_i),
      .bank_state_i  (bank_state_i),
      .ready_now_i   (ready_now_i),
      .chan_now_i    (chan_now_i),
      .hold_o        (gold.hold),
      .flush_o       (gold.flush),
      .self_refresh_o(gold.self_refresh),
      .cmd_o         (gold.cmd),
      .state_o       (gold.state)
  );

  stk_power_gate u_gate (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .enable_i      (enable_i),
      .commit_i      (commit_i),
      .cfg_i         (cfg_i),
      .quiet_cycles_i(quiet_cycles_i),
      .enq_valid_i   (enq_valid_i),
      .idle_i        (idle_i),
      .col_valid_i   (col_valid_i),
      .ref_req_i     (ref_req_i),
      .owed_i        (owed_i),
      .bank_state_i  (bank_state_i),
      .ready_now_i   (ready_now_i),
      .chan_now_i    (chan_now_i),
      .hold_o        (gate.hold),
      .flush_o       (gate.flush),
      .self_refresh_o(gate.self_refresh),
      .cmd_o         (gate.cmd),
      .state_o       (gate.state)
  );

  // ---- Equal outputs in every cycle ----------------------------------------------

  always_comb begin
    a_outputs_equal : assert (gold == gate);
  end

endmodule
