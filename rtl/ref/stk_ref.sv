// ============================================================================
// stk_ref.sv
// Refresh credit, postponement and pull-in
// ============================================================================

module stk_ref
  import stk_pkg::*;
#(
    parameter stk_pkg::stk_cfg_t CFG = stk_pkg::STK_CFG_AXI
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          enable_i,
    input  stk_pkg::stk_timing_t          timing_i,
    input  stk_pkg::stk_chan_ctrl_t       ctrl_i,
    input  logic                          busy_i,
    input  stk_pkg::stk_row_cmd_t         row_cmd_i,
    output stk_pkg::stk_ref_req_t         ref_req_o,
    output logic                    [4:0] owed_o
);

  localparam int unsigned OWED_W = 5;
  localparam int unsigned REFI_W = $bits(timing_i.t_refi);
  localparam int unsigned PHASE_W = REFI_W + 1;
  localparam int unsigned NUM_REF_BANKS = CFG.num_bank_groups * CFG.banks_per_group;

  // DRAM clocks added to the phase per cycle. In per-bank mode every bank
  // needs its own credit in each interval, so the phase runs sixteen times
  // faster against the same T_REFI.
  localparam logic [PHASE_W-1:0] STEP_ALL_BANK = PHASE_W'(SLOTS);
  localparam logic [PHASE_W-1:0] STEP_PER_BANK = PHASE_W'(SLOTS * NUM_REF_BANKS);

  localparam logic signed [OWED_W-1:0] OWED_MAX = {1'b0, {(OWED_W - 1) {1'b1}}};
  localparam logic signed [OWED_W-1:0] OWED_MIN = {1'b1, {(OWED_W - 1) {1'b0}}};
  localparam logic signed [OWED_W-1:0] OWED_ONE = OWED_W'(1);

  logic                        per_bank;
  logic        [  PHASE_W-1:0] phase_q;
  logic        [  PHASE_W-1:0] phase_sum;
  logic        [  PHASE_W-1:0] phase_d;
  logic        [  PHASE_W-1:0] refi;
  logic                        credit;
  logic                        issued;
  logic signed [   OWED_W-1:0] owed_q;
  logic signed [   OWED_W-1:0] owed_d;
  logic signed [   OWED_W-1:0] postpone_max;
  logic signed [   OWED_W-1:0] pullin_floor;
  logic        [BANK_ID_W-1:0] bank_q;

  assign per_bank = (ctrl_i.ref_mode == REF_PER_BANK);
  assign refi     = PHASE_W'(timing_i.t_refi);

  // ---- Credit phase --------------------------------------------------------------
  // The phase is clipped to one interval, so a T_REFI shortened by a commit
  // gives at most one extra credit.

  always_comb begin
    phase_sum = phase_q + (per_bank ? STEP_PER_BANK : STEP_ALL_BANK);
    credit    = (phase_sum >= refi);
    phase_d   = credit ? phase_sum - refi : phase_sum;
    if (phase_d > refi) begin
      phase_d = refi;
    end
  end

  // ---- Owed count ----------------------------------------------------------------

  assign issued = row_cmd_i.valid &&
      (per_bank ? (row_cmd_i.op == ROW_REFPB) : (row_cmd_i.op == ROW_REFAB));

  always_comb begin
    owed_d = owed_q;
    if (credit && !issued && (owed_q != OWED_MAX)) begin
      owed_d = owed_q + OWED_ONE;
    end else if (!credit && issued && (owed_q != OWED_MIN)) begin
      owed_d = owed_q - OWED_ONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      owed_q  <= '0;
      bank_q  <= '0;
    end else if (!enable_i) begin
      phase_q <= '0;
      owed_q  <= '0;
      bank_q  <= '0;
    end else begin
      phase_q <= phase_d;
      owed_q  <= owed_d;
      if (issued && per_bank) begin
        bank_q <= bank_q + 1'b1;
      end
    end
  end

  // ---- Request -------------------------------------------------------------------
  // Urgent at POSTPONE_MAX owed. Below that a refresh is requested only while
  // the channel is idle, until PULLIN_MAX refreshes are done ahead.

  assign postpone_max = $signed({1'b0, ctrl_i.ref_postpone_max});
  assign pullin_floor = -$signed({1'b0, ctrl_i.ref_pullin_max});

  always_comb begin
    ref_req_o.urgent   = enable_i && (owed_q >= postpone_max);
    ref_req_o.valid    = ref_req_o.urgent || (enable_i && !busy_i && (owed_q > pullin_floor));
    ref_req_o.per_bank = per_bank;
    ref_req_o.bank     = per_bank ? bank_q : '0;
  end

  assign owed_o = owed_q;

  // Only T_REFI and the refresh controls are used here
  stk_timing_t unused_timing;
  logic        unused_fields;
  always_comb begin
    unused_timing        = timing_i;
    unused_timing.t_refi = '0;
  end
  assign unused_fields = ^{unused_timing, ctrl_i.rl, ctrl_i.wl, ctrl_i.idle_close, row_cmd_i.addr,
                           row_cmd_i.slot};

  // ---- Assertions ----------------------------------------------------------------
`ifndef SYNTHESIS
  a_owed_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q <= postpone_max + OWED_ONE);
  a_pullin_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q >= pullin_floor);
  a_issue_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issued |-> ref_req_o.valid);
  a_refpb_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (issued && per_bank) |-> ({row_cmd_i.bank_group, row_cmd_i.bank} == bank_q));
  a_mode_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_cmd_i.valid |-> (row_cmd_i.op != (per_bank ? ROW_REFAB : ROW_REFPB)));
  a_geometry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) NUM_REF_BANKS == NUM_BANKS);
`endif

endmodule
