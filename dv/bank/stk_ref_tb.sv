// ============================================================================
// stk_ref_tb.sv
// Directed refresh credit, postponement and pull-in test
// ============================================================================

module stk_ref_tb
  import stk_pkg::*;
(
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  logic                 rst_n;
  logic                 enable;
  logic                 busy;
  stk_timing_t          timing;
  stk_chan_ctrl_t       ctrl;
  stk_row_cmd_t         row_cmd;
  stk_ref_req_t         ref_req;
  logic           [4:0] owed;

  stk_ref #(
      .CFG(STK_CFG_AXI)
  ) dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .enable_i (enable),
      .timing_i (timing),
      .ctrl_i   (ctrl),
      .busy_i   (busy),
      .row_cmd_i(row_cmd),
      .ref_req_o(ref_req),
      .owed_o   (owed)
  );

  // ---- Reference count ---------------------------------------------------------
  // Owed refreshes are the intervals elapsed since enable minus refreshes
  // issued. A per-bank interval is a sixteenth of T_REFI.

  int     errors;
  longint enabled_cycles;
  int     issued;
  int     owed_max_seen;
  int     owed_min_seen;
  bit     per_bank;
  int     postpone;
  int     pullin;
  int     refi;

  function automatic int expected_owed();
    longint clocks;
    clocks = enabled_cycles * (per_bank ? 64 : 4);
    return int'(clocks / longint'(refi)) - issued;
  endfunction

  function automatic void check(string scenario);
    int want;
    bit want_urgent;
    bit want_valid;
    int got;
    want        = expected_owed();
    got         = int'($signed(owed));
    want_urgent = enable && (want >= postpone);
    want_valid  = want_urgent || (enable && !busy && want > -pullin);
    if (got != want || ref_req.urgent !== want_urgent || ref_req.valid !== want_valid ||
        ref_req.per_bank !== per_bank || (per_bank && int'(ref_req.bank) != issued % 16)) begin
      errors++;
      if (errors <= 10)
        $display(
            "ERROR: stk_ref %s: owed %0d (expected %0d), urgent %0b (%0b), valid %0b (%0b), bank %0d",
            scenario,
            got,
            want,
            ref_req.urgent,
            want_urgent,
            ref_req.valid,
            want_valid,
            ref_req.bank
        );
    end
    if (want > postpone + 1) begin
      errors++;
      $display("ERROR: stk_ref %s: owed %0d passes the postponement limit", scenario, want);
    end
    if (want > owed_max_seen) owed_max_seen = want;
    if (want < owed_min_seen) owed_min_seen = want;
  endfunction

  task automatic start(bit mode_per_bank, int postpone_max, int pullin_max, int interval);
    per_bank              = mode_per_bank;
    postpone              = postpone_max;
    pullin                = pullin_max;
    refi                  = interval;
    rst_n                 = 0;
    enable                = 0;
    busy                  = 0;
    row_cmd               = '0;
    timing                = '0;
    timing.t_refi         = 16'(interval);
    ctrl                  = '0;
    ctrl.ref_mode         = mode_per_bank ? REF_PER_BANK : REF_ALL_BANK;
    ctrl.ref_postpone_max = 4'(postpone_max);
    ctrl.ref_pullin_max   = 4'(pullin_max);
    enabled_cycles        = 0;
    issued                = 0;
    owed_max_seen         = 0;
    owed_min_seen         = 0;
    repeat (2) @(negedge clk_i);
    rst_n = 1;
  endtask

  // One cycle: check, optionally issue the requested refresh, clock
  task automatic step(string scenario, bit issue_now);
    // The request follows busy_i within the cycle
    #1;
    check(scenario);
    if (issue_now && ref_req.valid) begin
      row_cmd            = '0;
      row_cmd.valid      = 1'b1;
      row_cmd.op         = per_bank ? ROW_REFPB : ROW_REFAB;
      row_cmd.bank_group = ref_req.bank[BANK_ID_W-1:BA_W];
      row_cmd.bank       = ref_req.bank[BA_W-1:0];
      row_cmd.slot       = SLOT_W'($urandom_range(3, 0));
      issued++;
    end
    @(posedge clk_i);
    if (enable) enabled_cycles++;
    @(negedge clk_i);
    row_cmd = '0;
  endtask

  // Urgent requests are served after a random delay, at once when owed has
  // reached the limit plus one.
  task automatic serve_urgent(string scenario, int cycles, int max_delay);
    int delay;
    delay = -1;
    repeat (cycles) begin
      bit issue_now;
      issue_now = 0;
      if (ref_req.urgent) begin
        if (delay < 0) delay = $urandom_range(max_delay, 0);
        if (delay == 0 || expected_owed() > postpone) issue_now = 1;
        else delay--;
      end
      step(scenario, issue_now);
      if (issue_now) delay = -1;
    end
  endtask

  task automatic expect_range(string scenario, int high, int low);
    if (owed_max_seen != high || owed_min_seen != low) begin
      errors++;
      $display("ERROR: stk_ref %s: owed ranged %0d to %0d, expected %0d to %0d", scenario,
               owed_min_seen, owed_max_seen, low, high);
    end
  endtask

  // ---- Scenarios ---------------------------------------------------------------

  initial begin
    errors = 0;
    done_o = 0;

    // Busy all-bank channel: postponed to the limit, never past it plus one
    start(0, 4, 2, 40);
    enable = 1;
    busy   = 1;
    serve_urgent("busy all-bank", 800, 14);
    expect_range("busy all-bank", 5, 0);

    // Idle channel pulls in to the limit, then postpones from there
    start(0, 3, 3, 40);
    enable = 1;
    repeat (120) step("idle all-bank", $urandom_range(2, 0) == 0);
    if (owed_min_seen != -3) begin
      errors++;
      $display("ERROR: stk_ref idle all-bank: pull-in reached %0d, expected -3", owed_min_seen);
    end
    busy = 1;
    for (int i = 0; i < 100 && expected_owed() < 3; i++) step("idle then busy", 0);
    if (expected_owed() != 3 || !ref_req.urgent) begin
      errors++;
      $display("ERROR: stk_ref idle then busy: owed %0d, urgent %0b at the limit", expected_owed(),
               ref_req.urgent);
    end
    serve_urgent("idle then busy", 200, 4);

    // No pull-in budget: an idle channel refreshes only what it owes
    start(0, 2, 0, 24);
    enable = 1;
    repeat (200) step("no pull-in", 1);
    expect_range("no pull-in", 1, 0);

    // Counting waits for enable
    start(0, 2, 2, 24);
    repeat (50) step("disabled", 1);
    if (issued != 0) begin
      errors++;
      $display("ERROR: stk_ref disabled: %0d refreshes requested before enable", issued);
    end
    enable = 1;
    repeat (50) step("enabled", 1);

    // Per-bank rotation at sixteen times the rate, busy toggling
    start(1, 8, 8, 640);
    enable = 1;
    for (int phase = 0; phase < 12; phase++) begin
      busy = phase[0];
      if (busy) serve_urgent("per-bank busy", 60, 6);
      else repeat (60) step("per-bank idle", $urandom_range(3, 0) == 0);
    end
    if (issued < 32) begin
      errors++;
      $display("ERROR: stk_ref per-bank: only %0d REFPB issued", issued);
    end
    start(1, 2, 1, 320);
    enable = 1;
    busy   = 1;
    serve_urgent("per-bank urgent", 400, 8);
    expect_range("per-bank urgent", 3, 0);

    // Held in reset while the other tests finish, so nothing keeps counting
    rst_n = 0;
    $display("stk_ref: %0d errors", errors);
    errors_o = errors;
    done_o   = 1;
  end

endmodule
