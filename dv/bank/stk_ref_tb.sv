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

  logic                  rst_n;
  logic                  enable;
  logic                  busy;
  stk_timing_t           timing;
  stk_chan_ctrl_t        ctrl;
  stk_row_cmd_t          row_cmd;
  stk_ref_req_t          ref_req;
  logic           [ 4:0] owed;
  logic                  flush;
  logic                  self_refresh;
  logic           [15:0] bank_pending;
  logic           [15:0] bank_open;
  logic                  overrun;

  stk_ref #(
      .CFG(STK_CFG_AXI)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .enable_i      (enable),
      .timing_i      (timing),
      .ctrl_i        (ctrl),
      .busy_i        (busy),
      .flush_i       (flush),
      .self_refresh_i(self_refresh),
      .bank_pending_i(bank_pending),
      .bank_open_i   (bank_open),
      .row_cmd_i     (row_cmd),
      .ref_req_o     (ref_req),
      .owed_o        (owed),
      .overrun_o     (overrun)
  );

  // ---- Reference count ---------------------------------------------------------
  // Owed refreshes are the intervals elapsed since enable minus refreshes
  // issued. A per-bank interval is a sixteenth of T_REFI.

  int     errors;
  longint enabled_cycles;
  int     issued;
  int     owed_max_seen;
  bit     overrun_phase;
  bit     over_seen;
  int     overrun_pulses;
  int     owed_min_seen;
  bit     per_bank;
  int     postpone;
  int     pullin;
  int     refi;

  // Per-bank choice model: banks refreshed in the round, the bank chosen,
  // and the queued-work vector as the unit registers it
  bit     round_done     [16];
  int     model_bank;
  bit     pending_seen   [16];
  int     round_count    [16];
  int     rounds;
  int     preferred;
  int     self_cycles;
  int     early_taken;

  function automatic int bank_level(int b);
    if (!pending_seen[b] && !bank_open[b]) return 0;
    return pending_seen[b] ? 2 : 1;
  endfunction

  // Lowest bank of the best level among those left, or -1
  function automatic int best_bank(bit left[16], output int level);
    level = 3;
    best_bank = -1;
    for (int b = 0; b < 16; b++) begin
      if (left[b] && bank_level(b) < level) begin
        level     = bank_level(b);
        best_bank = b;
      end
    end
  endfunction

  function automatic void model_choice(bit refreshed, bit urgent);
    bit left[16];
    int level;
    int chosen;
    int current_level;
    if (refreshed) begin
      bit all;
      round_done[model_bank] = 1;
      round_count[model_bank]++;
      all = 1;
      foreach (round_done[b]) all &= round_done[b];
      if (all) begin
        foreach (round_done[b]) begin
          if (round_count[b] != 1) begin
            errors++;
            $display("ERROR: stk_ref round %0d: bank %0d refreshed %0d times", rounds, b,
                     round_count[b]);
          end
          round_done[b]  = 0;
          round_count[b] = 0;
        end
        rounds++;
      end
      foreach (left[b]) left[b] = !round_done[b];
      model_bank = best_bank(left, level);
    end else if (!urgent) begin
      foreach (left[b]) left[b] = !round_done[b];
      chosen = best_bank(left, level);
      current_level = bank_level(model_bank);
      if (level < current_level) model_bank = chosen;
    end
  endfunction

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
    want = expected_owed();
    got = int'($signed(owed));
    want_urgent = enable && (want >= postpone);
    want_valid  = want_urgent || (enable && !busy && want > -pullin) ||
        (enable && flush && want > 0) ||
        (enable && per_bank && want > 0 && !pending_seen[model_bank]);
    if (got != want || ref_req.urgent !== want_urgent || ref_req.valid !== want_valid ||
        ref_req.per_bank !== per_bank || (per_bank && int'(ref_req.bank) != model_bank) ||
        overrun !== (overrun_phase && (want > postpone + 1) && !over_seen)) begin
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
    if (want > postpone + 1 && !overrun_phase) begin
      errors++;
      $display("ERROR: stk_ref %s: owed %0d passes the postponement limit", scenario, want);
    end
    if (overrun === 1'b1) overrun_pulses++;
    over_seen = (want > postpone + 1);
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
    flush                 = 0;
    self_cycles           = 0;
    self_refresh          = 0;
    bank_pending          = '0;
    bank_open             = '0;
    model_bank            = 0;
    foreach (round_done[b]) begin
      round_done[b]   = 0;
      round_count[b]  = 0;
      pending_seen[b] = 0;
    end
    owed_max_seen = 0;
    owed_min_seen = 0;
    repeat (2) @(negedge clk_i);
    rst_n = 1;
  endtask

  // One cycle: check, optionally issue the requested refresh, clock
  task automatic step(string scenario, bit issue_now);
    bit refreshed;
    bit urgent;
    // The request follows busy_i within the cycle
    #1;
    check(scenario);
    urgent = enable && (expected_owed() >= postpone);
    // Owed is cleared at the edge that ends the first self-refresh cycle
    if (self_refresh && self_cycles > 0 && int'($signed(owed)) != 0) begin
      errors++;
      $display("ERROR: stk_ref %s: owed %0d in self-refresh", scenario, int'($signed(owed)));
    end
    refreshed = 0;
    if (issue_now && ref_req.valid && !self_refresh) begin
      // Preferred: no better class was left when a refresh that was not
      // urgent went to its bank
      if (per_bank && !ref_req.urgent) begin
        bit left  [16];
        int level;
        foreach (left[b]) left[b] = !round_done[b];
        void'(best_bank(left, level));
        if (bank_level(model_bank) == level) preferred++;
      end
      refreshed          = 1;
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
    if (per_bank && enable) model_choice(refreshed, urgent);
    if (!enable || self_refresh) begin
      enabled_cycles = 0;
      issued         = 0;
      model_bank     = 0;
      foreach (round_done[b]) begin
        round_done[b]  = 0;
        round_count[b] = 0;
      end
    end
    foreach (pending_seen[b]) pending_seen[b] = bank_pending[b];
    self_cycles = self_refresh ? self_cycles + 1 : 0;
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
    overrun_phase  = 0;
    over_seen      = 0;
    overrun_pulses = 0;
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

    // Per-bank choice with random queued work and open rows: every bank once
    // per round, and the preferred class first
    start(1, 4, 4, 640);
    enable    = 1;
    rounds    = 0;
    preferred = 0;
    for (int phase = 0; phase < 40; phase++) begin
      busy         = phase[0];
      bank_pending = 16'($urandom());
      bank_open    = 16'($urandom()) & 16'($urandom());
      if (busy) serve_urgent("per-bank choice busy", 50, 4);
      else repeat (50) step("per-bank choice idle", $urandom_range(1, 0) == 0);
    end
    if (rounds < 2 || preferred == 0) begin
      errors++;
      $display("ERROR: stk_ref per-bank choice: %0d rounds, %0d preferred refreshes", rounds,
               preferred);
    end
    $display("stk_ref: per-bank choice: %0d rounds, %0d refreshes to a preferred bank", rounds,
             preferred);

    // One bank flooded while the channel is busy: refresh reaches the
    // postponement limit, the flooded bank comes last in every round, and
    // owed never passes the limit plus one
    start(1, 2, 2, 320);
    enable       = 1;
    busy         = 1;
    bank_pending = 16'h0020;
    bank_open    = 16'h0020;
    rounds       = 0;
    serve_urgent("per-bank flood", 3000, 6);
    expect_range("per-bank flood", 3, 0);
    if (rounds < 2) begin
      errors++;
      $display("ERROR: stk_ref per-bank flood: %0d rounds", rounds);
    end

    // Busy per-bank channel whose stand-in takes every request that is not
    // urgent at random, as spare row-lane cycles would. Owed stays below the
    // limit, and a REFPB ahead of urgency never goes to a bank with queued
    // work as the unit saw it.
    start(1, 4, 2, 640);
    enable = 1;
    busy   = 1;
    rounds = 0;
    early_taken = 0;
    for (int phase = 0; phase < 30; phase++) begin
      bank_pending = 16'($urandom()) | 16'($urandom());
      bank_open    = '0;
      repeat (60) begin
        bit take;
        take = ref_req.valid && !ref_req.urgent && ($urandom_range(3, 0) == 0);
        if (take && pending_seen[int'(ref_req.bank)]) begin
          errors++;
          $display("ERROR: stk_ref per-bank early: bank %0d requested with queued work",
                   ref_req.bank);
        end
        if (take) early_taken++;
        step("per-bank early", take || ref_req.urgent);
      end
    end
    if (early_taken < 16 || rounds < 1) begin
      errors++;
      $display("ERROR: stk_ref per-bank early: %0d early REFPB, %0d rounds, owed up to %0d",
               early_taken, rounds, owed_max_seen);
    end
    $display("stk_ref: per-bank early: %0d REFPB ahead of urgency, %0d rounds, owed up to %0d",
             early_taken, rounds, owed_max_seen);

    // Every bank busy: nothing is requested before the limit
    start(1, 3, 2, 640);
    enable       = 1;
    busy         = 1;
    bank_pending = '1;
    serve_urgent("per-bank all busy", 600, 3);
    expect_range("per-bank all busy", 3, 0);

    // Flush before a power state: owed refreshes are requested while busy
    start(0, 4, 0, 40);
    enable = 1;
    busy   = 1;
    repeat (30) step("flush wait", 0);
    flush = 1;
    while (expected_owed() > 0) step("flush", 1);
    repeat (5) step("flush done", 0);
    flush = 0;

    // Self-refresh holds owed at zero and restarts the interval at exit
    start(0, 3, 2, 40);
    enable = 1;
    busy   = 1;
    serve_urgent("before self-refresh", 100, 2);
    self_refresh = 1;
    repeat (200) step("self-refresh", 0);
    self_refresh = 0;
    serve_urgent("after self-refresh", 200, 2);
    start(1, 3, 2, 640);
    enable = 1;
    repeat (80) step("per-bank before self-refresh", 1);
    self_refresh = 1;
    repeat (50) step("per-bank self-refresh", 0);
    self_refresh = 0;
    repeat (80) step("per-bank after self-refresh", 1);

    // A commit that shortens T_REFI below the phase reached (5,000 of 5,616
    // clocks, then 3,000): one credit counts from the cycle after the change,
    // and credit k of the new interval from 1 + ceil(k x 3,000 / 4) cycles
    // after it
    start(0, 8, 0, 5616);
    enable = 1;
    busy   = 1;
    repeat (1250) @(negedge clk_i);
    timing.t_refi = 16'd3000;
    for (int cycle = 0; cycle <= 1600; cycle++) begin
      int want;
      int got;
      #1;
      want = (cycle >= 1) ? 1 : 0;
      for (int k = 1; 1 + (k * 3000 + 3) / 4 <= cycle; k++) want++;
      got = int'($signed(owed));
      if (got != want || overrun === 1'b1) begin
        errors++;
        if (errors <= 10)
          $display(
              "ERROR: stk_ref shortened T_REFI: owed %0d at cycle %0d, expected %0d",
              got,
              cycle,
              want
          );
      end
      @(negedge clk_i);
    end

    // A stand-in that stops serving refresh: overrun_o pulses once when owed
    // first passes the limit plus one, not again while it stays above, and
    // again after owed has fallen back and passes it a second time
    start(0, 2, 0, 40);
    overrun_phase  = 1;
    over_seen      = 0;
    overrun_pulses = 0;
    enable         = 1;
    busy           = 1;
    repeat (70) step("overrun withheld", 0);
    repeat (30) step("overrun served", 1);
    repeat (70) step("overrun withheld again", 0);
    repeat (30) step("overrun served again", 1);
    $display("stk_ref: %0d overrun pulses, owed up to %0d", overrun_pulses, owed_max_seen);
    if (overrun_pulses != 2 || owed_max_seen < 5) begin
      errors++;
      $display("ERROR: stk_ref overrun: %0d pulses, expected 2", overrun_pulses);
    end
    overrun_phase = 0;

    // Held in reset while the other tests finish, so nothing keeps counting
    rst_n = 0;
    $display("stk_ref: %0d errors", errors);
    errors_o = errors;
    done_o   = 1;
  end

endmodule
