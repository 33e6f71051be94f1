// ============================================================================
// stk_ref.sv
// Refresh credit, postponement and pull-in
// ============================================================================

module stk_ref
  import stk_pkg::*;
#(
    parameter stk_pkg::stk_cfg_t CFG = stk_pkg::STK_CFG_AXI
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             enable_i,
    input  stk_pkg::stk_timing_t                             timing_i,
    input  stk_pkg::stk_chan_ctrl_t                          ctrl_i,
    input  logic                                             busy_i,
    input  logic                                             flush_i,
    input  logic                                             self_refresh_i,
    input  logic                    [stk_pkg::NUM_BANKS-1:0] bank_pending_i,
    input  logic                    [stk_pkg::NUM_BANKS-1:0] bank_open_i,
    input  stk_pkg::stk_row_cmd_t                            row_cmd_i,
    output stk_pkg::stk_ref_req_t                            ref_req_o,
    output logic                    [                   4:0] owed_o,
    output logic                                             overrun_o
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
  logic        [BANK_ID_W-1:0] bank_d;
  logic        [NUM_BANKS-1:0] done_q;
  logic        [NUM_BANKS-1:0] done_d;
  logic        [NUM_BANKS-1:0] pending_q;
  logic                        over_q;

  assign per_bank = (ctrl_i.ref_mode == REF_PER_BANK);
  assign refi     = PHASE_W'(timing_i.t_refi);

  // ---- Credit phase --------------------------------------------------------------
  // A commit that shortens T_REFI below the phase already reached earns one
  // credit at once and starts the interval again from zero. Carrying the
  // excess instead would bring the next credit early, and the restart after
  // the commit is only budgeted for two whole intervals.

  logic phase_past;

  always_comb begin
    phase_sum  = phase_q + (per_bank ? STEP_PER_BANK : STEP_ALL_BANK);
    phase_past = (phase_q >= refi);
    credit     = phase_past || (phase_sum >= refi);
    phase_d    = phase_past ? '0 : (credit ? phase_sum - refi : phase_sum);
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

  // The device refreshes itself in self-refresh, so the count is held at
  // zero and the interval starts again at exit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      owed_q  <= '0;
    end else if (!enable_i || self_refresh_i) begin
      phase_q <= '0;
      owed_q  <= '0;
    end else begin
      phase_q <= phase_d;
      owed_q  <= owed_d;
    end
  end

  // ---- Per-bank choice -----------------------------------------------------------
  // Every bank is refreshed once per round. The next bank is the first one
  // not yet refreshed in the round, preferring banks with no queued work and
  // then banks with no open row. The choice moves without a refresh only while
  // the request is not urgent and a bank of a better class exists, so that an
  // urgent refresh keeps its bank until it issues.

  logic [NUM_BANKS-1:0] left_now;
  logic [NUM_BANKS-1:0] left_after;
  logic [BANK_ID_W-1:0] best_now;
  logic [BANK_ID_W-1:0] best_after;
  logic [          1:0] best_now_class;
  logic [          1:0] current_class;
  logic                 round_end;

  function automatic logic [1:0] bank_class(input logic pending, input logic open);
    if (!pending && !open) begin
      return 2'd0;
    end
    return pending ? 2'd2 : 2'd1;
  endfunction

  // First bank of the best class among the candidates, and that class
  function automatic logic [BANK_ID_W+1:0] choose(input logic [NUM_BANKS-1:0] left,
                                                  input logic [NUM_BANKS-1:0] pending,
                                                  input logic [NUM_BANKS-1:0] open);
    logic [NUM_BANKS-1:0] quiet;
    logic [NUM_BANKS-1:0] closed;
    logic [NUM_BANKS-1:0] pool;
    logic [          1:0] level;
    logic [BANK_ID_W-1:0] first;
    quiet  = left & ~pending & ~open;
    closed = left & ~pending;
    if (quiet != '0) begin
      pool  = quiet;
      level = 2'd0;
    end else if (closed != '0) begin
      pool  = closed;
      level = 2'd1;
    end else begin
      pool  = left;
      level = 2'd2;
    end
    first = '0;
    for (int index = NUM_BANKS - 1; index >= 0; index--) begin
      if (pool[index]) begin
        first = BANK_ID_W'(index);
      end
    end
    return {level, first};
  endfunction

  always_comb begin
    logic [NUM_BANKS-1:0] current;
    current    = NUM_BANKS'(1) << bank_q;
    left_now   = ~done_q;
    round_end  = ((done_q | current) == '1);
    left_after = round_end ? '1 : (~done_q & ~current);
    {best_now_class, best_now} = choose(left_now, pending_q, bank_open_i);
    best_after    = choose(left_after, pending_q, bank_open_i)[BANK_ID_W-1:0];
    current_class = bank_class(pending_q[bank_q], bank_open_i[bank_q]);

    done_d = done_q;
    bank_d = bank_q;
    if (issued && per_bank) begin
      done_d = round_end ? '0 : (done_q | current);
      bank_d = best_after;
    end else if (!ref_req_o.urgent && (best_now_class < current_class)) begin
      bank_d = best_now;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q    <= '0;
      done_q    <= '0;
      pending_q <= '0;
    end else begin
      pending_q <= bank_pending_i;
      if (!enable_i || !per_bank || self_refresh_i) begin
        bank_q <= '0;
        done_q <= '0;
      end else begin
        bank_q <= bank_d;
        done_q <= done_d;
      end
    end
  end

  // ---- Request -------------------------------------------------------------------
  // Urgent at POSTPONE_MAX owed. Below that a refresh is requested while the
  // channel is idle, until PULLIN_MAX refreshes are done ahead. In per-bank
  // mode a REFPB that is owed is also requested while the channel is busy,
  // once the chosen bank has no queued work. The scheduler issues such a
  // request only in a cycle that carries no other row command.

  logic early;

  assign postpone_max = $signed({1'b0, ctrl_i.ref_postpone_max});
  assign pullin_floor = -$signed({1'b0, ctrl_i.ref_pullin_max});
  assign early        = per_bank && (owed_q > 0) && !pending_q[bank_q];

  // A flush asks for the refreshes owed before a power state is entered.
  always_comb begin
    ref_req_o.urgent = enable_i && (owed_q >= postpone_max);
    ref_req_o.valid    = ref_req_o.urgent || (enable_i && !busy_i && (owed_q > pullin_floor)) ||
        (enable_i && flush_i && (owed_q > 0)) || (enable_i && early);
    ref_req_o.per_bank = per_bank;
    ref_req_o.bank = per_bank ? bank_q : '0;
  end

  assign owed_o = owed_q;

  // ---- Overrun -------------------------------------------------------------------
  // One pulse when owed first passes POSTPONE_MAX + 1

  logic over;

  assign over = (owed_q > postpone_max + OWED_ONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      over_q <= 1'b0;
    end else begin
      over_q <= over;
    end
  end

  assign overrun_o = over && !over_q;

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
  a_phase_in_interval :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(refi) |-> phase_q < refi);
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
  a_bank_not_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done_q[bank_q]);
  a_early_per_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ref_req_o.valid && busy_i && !flush_i && !ref_req_o.urgent) |->
      (per_bank && (owed_q > 0) && !pending_q[bank_q]));
  a_no_refresh_in_self :
  assert property (@(posedge clk_i) disable iff (!rst_ni) self_refresh_i |-> !issued);
`endif

endmodule
