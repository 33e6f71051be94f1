// ============================================================================
// tb_walk.sv
// Scrub walker, interval, passes and record completeness
// ============================================================================

module tb_walk #(
    parameter stk_pkg::stk_cfg_t CFG   = stk_pkg::STK_CFG_AXI,
    parameter string             NAME  = "walk",
    parameter bit                WHOLE = 1'b0
);

  import stk_pkg::*;

  localparam int unsigned CHANNELS = CFG.num_channels;
  localparam int unsigned COLUMNS = 1 << CFG.col_bits;
  localparam int unsigned BANKS = CFG.banks_per_group;
  localparam int unsigned GROUPS = CFG.num_bank_groups;
  localparam logic [ROW_W-1:0] ROW_MAX = '1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  // Only the test named on the command line runs and gets a clock
  bit selected;
  string test_name;

  always #5 if (selected) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ---- Device under test -----------------------------------------------------

  logic                           enable;
  stk_scrub_cfg_t                 scrub_cfg;
  logic                           scrub_valid     [CHANNELS];
  stk_chan_req_t                  scrub_req       [CHANNELS];
  logic                           scrub_grant     [CHANNELS];
  stk_ecc_evt_t                   ecc_evt         [CHANNELS];
  logic            [CHANNELS-1:0] record_overflow;
  logic            [CHANNELS-1:0] pass_pulse;
  logic            [CHANNELS-1:0] record_complete;
  stk_elog_entry_t                elog_head;
  logic            [         5:0] elog_count;
  logic            [        31:0] elog_drops;
  logic                           elog_overflow;

  stk_scrub #(
      .CFG(CFG)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .enable_i          (enable),
      .scrub_cfg_i       (scrub_cfg),
      .scrub_valid_o     (scrub_valid),
      .scrub_req_o       (scrub_req),
      .scrub_grant_i     (scrub_grant),
      .ecc_evt_i         (ecc_evt),
      .record_overflow_i (record_overflow),
      .pass_pulse_o      (pass_pulse),
      .record_complete_o (record_complete),
      .elog_head_o       (elog_head),
      .elog_count_o      (elog_count),
      .elog_drops_o      (elog_drops),
      .elog_overflow_o   (elog_overflow),
      .elog_pop_i        (1'b1),
      .elog_drops_clear_i(1'b0)
  );

  // ---- Model -----------------------------------------------------------------
  // The model follows the scrub rules of the specification: one request a
  // SCRUB_INTERVAL cycles after enabling or after the previous grant, lines in
  // column, bank, bank group, row order, a pass counted one cycle after its
  // last result has been taken, and the record complete after a clean pass
  // over every row.

  typedef struct {
    longint unsigned due;
    stk_line_loc_t   loc;
  } pending_t;

  class walk_model;
    stk_line_loc_t             next_loc  [CHANNELS];
    int unsigned               wait_count[CHANNELS];
    bit                        due       [CHANNELS];
    bit                        draining  [CHANNELS];
    bit                        pass_good [CHANNELS];
    bit                        complete  [CHANNELS];
    longint signed             pulse_at  [CHANNELS];
    bit                        seen      [CHANNELS][longint unsigned];
    pending_t                  pending   [CHANNELS]                   [$];
    int unsigned               passes    [CHANNELS];
    int unsigned               requests  [CHANNELS];
    int unsigned               errors;
    logic          [ROW_W-1:0] row_first;
    logic          [ROW_W-1:0] row_last;

    function new();
      errors = 0;
      foreach (passes[c]) passes[c] = 0;
      foreach (requests[c]) requests[c] = 0;
      row_first = '0;
      row_last  = ROW_MAX;
      clear();
    endfunction

    function void error(string what);
      errors++;
      if (errors <= 10) $display("ERROR %s cycle %0d: %s", NAME, cycle, what);
    endfunction

    function void clear();
      row_first = '0;
      row_last  = ROW_MAX;
      foreach (next_loc[c]) begin
        next_loc[c] = '0;
        wait_count[c] = 0;
        due[c] = 1'b0;
        draining[c] = 1'b0;
        pass_good[c] = 1'b1;
        complete[c] = 1'b0;
        pulse_at[c] = -1;
        seen[c].delete();
        pending[c].delete();
      end
    endfunction

    function bit full_range();
      return row_first == '0 && row_last == ROW_MAX;
    endfunction

    function bit last_line(stk_line_loc_t loc);
      return loc.column == COL_W'(COLUMNS - 1) && loc.bank == BA_W'(BANKS - 1)
          && loc.bank_group == BG_W'(GROUPS - 1) && loc.row >= row_last;
    endfunction

    function stk_line_loc_t advance(stk_line_loc_t loc);
      stk_line_loc_t next = loc;
      if (32'(loc.column) != COLUMNS - 1) begin
        next.column++;
      end else begin
        next.column = '0;
        if (32'(loc.bank) != BANKS - 1) begin
          next.bank++;
        end else begin
          next.bank = '0;
          if (32'(loc.bank_group) != GROUPS - 1) begin
            next.bank_group++;
          end else begin
            next.bank_group = '0;
            next.row = (loc.row >= row_last) ? row_first : loc.row + 1'b1;
          end
        end
      end
      return next;
    endfunction

    function longint unsigned key(stk_line_loc_t loc);
      return longint'(loc);
    endfunction

    function void restart();
      foreach (next_loc[c]) begin
        next_loc[c] = '0;
        next_loc[c].row = row_first;
        draining[c] = 1'b0;
        pass_good[c] = full_range();
        seen[c].delete();
      end
    endfunction
  endclass

  walk_model   model;

  // ---- Checks and stimulus ---------------------------------------------------

  int unsigned interval;
  int unsigned grant_pct;
  int unsigned max_delay;
  bit          inject_missing;
  bit          inject_full_mask;
  bit          restart_pending;

  // One cycle: outputs of this cycle are checked, the inputs chosen, and the
  // model advanced over the clock edge.
  task automatic step();
    bit active;
    // Let combinational outputs settle on inputs changed since the edge
    #1;
    active = enable && scrub_cfg.enable;

    for (int unsigned c = 0; c < CHANNELS; c++) begin
      bit expected_valid;
      expected_valid = model.due[c] && !model.draining[c] && active;
      if (scrub_valid[c] !== expected_valid) begin
        model.error($sformatf(
                    "channel %0d valid %0b, expected %0b", c, scrub_valid[c], expected_valid));
      end
      if (pass_pulse[c] !== (model.pulse_at[c] == longint'(cycle))) begin
        model.error(
            $sformatf(
            "channel %0d pass pulse %0b, expected at %0d", c, pass_pulse[c], model.pulse_at[c]));
      end
      if (record_complete[c] !== (model.complete[c] && !record_overflow[c])) begin
        model.error($sformatf(
                    "channel %0d record complete %0b, expected %0b",
                    c,
                    record_complete[c],
                    model.complete[c] && !record_overflow[c]
                    ));
      end
      scrub_grant[c] = 1'b0;
      ecc_evt[c] = '0;
      // The channel queue holds at most queue_depth scrub entries
      if (scrub_valid[c] && $urandom_range(
              99, 0
          ) < grant_pct && model.pending[c].size() < CFG.queue_depth - 1) begin
        stk_line_loc_t loc;
        loc.bank_group = scrub_req[c].bank_group;
        loc.bank = scrub_req[c].bank;
        loc.row = scrub_req[c].row;
        loc.column = scrub_req[c].column;
        if (!scrub_req[c].write || !scrub_req[c].partial || !scrub_req[c].scrub
            || scrub_req[c].lc || scrub_req[c].tenant != '0 || scrub_req[c].port != '0
            || scrub_req[c].slot != '0) begin
          model.error($sformatf("channel %0d request fields wrong", c));
        end
        if (loc != model.next_loc[c]) begin
          model.error($sformatf("channel %0d scrubs %h, expected %h", c, loc, model.next_loc[c]));
        end
        if (model.seen[c].exists(model.key(loc))) begin
          model.error($sformatf("channel %0d line %h scrubbed twice in one pass", c, loc));
        end
        model.seen[c][model.key(loc)] = 1'b1;
        scrub_grant[c] = 1'b1;
        model.requests[c]++;
        model.pending[c].push_back('{due: cycle + $urandom_range(max_delay, 1), loc: loc});
      end

      // Results come back in any order, at most one per channel and cycle
      if (model.pending[c].size() != 0) begin
        int ready[$];
        int pick;
        foreach (model.pending[c][i]) if (model.pending[c][i].due <= cycle) ready.push_back(i);
        pick = (ready.size() != 0) ? ready[$urandom_range(ready.size()-1, 0)] : -1;
        if (pick >= 0) begin
          ecc_evt[c].valid = 1'b1;
          ecc_evt[c].scrub = 1'b1;
          ecc_evt[c].loc = model.pending[c][pick].loc;
          ecc_evt[c].status.ecc_class = ECC_CLEAN;
          ecc_evt[c].status.erasures = 4'd2;
          if (inject_missing && $urandom_range(999, 0) == 0) ecc_evt[c].missing = 1'b1;
          if (inject_full_mask && $urandom_range(999, 0) == 0) ecc_evt[c].status.erasures = 4'd8;
          model.pending[c].delete(pick);
        end
      end
    end

    @(negedge clk);

    // Model over the edge. A range change restarts the walk at this edge,
    // after the grant of the cycle has used the old position.
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      bit pass_done;
      pass_done = model.draining[c] && (model.pending[c].size() == 0) && !ecc_evt[c].valid
                && !restart_pending;
      if (ecc_evt[c].valid && (ecc_evt[c].missing || ecc_evt[c].status.erasures >= 4'd8)) begin
        model.pass_good[c] = 1'b0;
      end
      if (record_overflow[c]) model.complete[c] = 1'b0;
      if (pass_done) begin
        model.pulse_at[c] = longint'(cycle);
        model.passes[c]++;
        if (model.pass_good[c] && !record_overflow[c]) model.complete[c] = 1'b1;
        model.pass_good[c] = model.full_range();
        model.draining[c]  = 1'b0;
        model.seen[c].delete();
      end
      if (scrub_grant[c]) begin
        if (model.last_line(model.next_loc[c])) model.draining[c] = 1'b1;
        model.next_loc[c] = model.advance(model.next_loc[c]);
      end
      if (!active) begin
        model.wait_count[c] = 0;
      end else if (scrub_grant[c]) begin
        model.wait_count[c] = 1;
      end else if (model.wait_count[c] < 24'hFF_FFFF) begin
        model.wait_count[c]++;
      end
      model.due[c] = active && (model.wait_count[c] >= interval);
    end
    if (restart_pending) model.restart();
    restart_pending = 1'b0;
  endtask

  task automatic configure(bit on, int unsigned new_interval, logic [ROW_W-1:0] first,
                           logic [ROW_W-1:0] last);
    bit range_change;
    range_change = (first != scrub_cfg.row_first) || (last != scrub_cfg.row_last);
    scrub_cfg.enable = on;
    scrub_cfg.interval = 24'(new_interval);
    scrub_cfg.row_first = first;
    scrub_cfg.row_last = last;
    interval = new_interval;
    model.row_first = first;
    model.row_last = last;
    if (range_change) restart_pending = 1'b1;
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    enable = 1'b0;
    scrub_cfg = '0;
    scrub_cfg.row_last = ROW_MAX;
    record_overflow = '0;
    foreach (ecc_evt[c]) ecc_evt[c] = '0;
    foreach (scrub_grant[c]) scrub_grant[c] = 1'b0;
    restart_pending = 1'b0;
    repeat (2) @(negedge clk);
    model.clear();
    rst_n = 1'b1;
  endtask

  task automatic run_until_passes(int unsigned passes, longint unsigned limit);
    longint unsigned start = cycle;
    int unsigned target[CHANNELS];
    bit done;
    foreach (target[c]) target[c] = model.passes[c] + passes;
    done = 1'b0;
    while (!done && cycle - start < limit) begin
      step();
      done = 1'b1;
      foreach (target[c]) if (model.passes[c] < target[c]) done = 1'b0;
    end
    if (!done) model.error($sformatf("no %0d passes within %0d cycles", passes, limit));
    // Let the last pulses land
    repeat (3) step();
  endtask

  // ---- Sequences -------------------------------------------------------------

  task automatic run_walk();
    // Range, interval and order over small ranges, with a restart and a
    // pause in mid-pass
    enable = 1'b1;
    grant_pct = 60;
    max_delay = 40;
    inject_missing = 1'b0;
    inject_full_mask = 1'b0;

    configure(1'b1, 7, 15'd5, 15'd7);
    run_until_passes(2, 200000);

    configure(1'b1, 1, 15'd100, 15'd100);
    grant_pct = 100;
    run_until_passes(1, 100000);

    configure(1'b1, 3, 15'd20, 15'd22);
    grant_pct = 40;
    repeat (500) step();
    // Range change in mid-pass restarts every channel
    configure(1'b1, 3, 15'd30, 15'd31);
    repeat (300) step();
    // Paused and resumed in mid-pass
    configure(1'b0, 3, 15'd30, 15'd31);
    repeat (50) step();
    configure(1'b1, 3, 15'd30, 15'd31);
    run_until_passes(2, 200000);

    // Init not done holds every request back
    enable = 1'b0;
    repeat (50) step();
    enable = 1'b1;
    configure(1'b1, 2, 15'd0, 15'd1);
    repeat (200) step();

    // Reset in mid-pass, then a pass from the start
    apply_reset();
    enable = 1'b1;
    configure(1'b1, 5, 15'd40, 15'd41);
    run_until_passes(1, 100000);
  endtask

  task automatic run_whole();
    // Full-range passes decide RECORD_COMPLETE
    enable = 1'b1;
    grant_pct = 100;
    max_delay = 20;
    inject_missing = 1'b1;
    inject_full_mask = 1'b0;
    configure(1'b1, 1, '0, ROW_MAX);
    // A missing result spoils the first pass of most channels
    run_until_passes(1, 400000);
    inject_missing = 1'b0;
    run_until_passes(1, 400000);
    foreach (model.complete[c]) begin
      if (!model.complete[c]) model.error($sformatf("channel %0d not complete", c));
    end

    // An overflow clears it for good
    record_overflow[1] = 1'b1;
    run_until_passes(1, 400000);

    // Eight erased lanes spoil a pass
    apply_reset();
    enable = 1'b1;
    inject_full_mask = 1'b1;
    configure(1'b1, 1, '0, ROW_MAX);
    run_until_passes(1, 400000);

    // A partial range never makes the record complete
    apply_reset();
    enable = 1'b1;
    inject_full_mask = 1'b0;
    configure(1'b1, 1, 15'd0, 15'd9);
    run_until_passes(2, 400000);
    foreach (model.complete[c]) begin
      if (model.complete[c]) model.error($sformatf("channel %0d complete after partial range", c));
    end
  endtask

  task automatic run();
    int unsigned seed;
    int unsigned total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new();
    interval = 1;
    apply_reset();
    if (WHOLE) run_whole();
    else run_walk();
    total = 0;
    foreach (model.requests[c]) total += model.requests[c];
    $display("%s: seed %0d, %0d requests, passes %p, %0d errors", NAME, seed, total, model.passes,
             model.errors);
    if (model.errors != 0) begin
      $display("FAIL %s", NAME);
      $fatal(1);
    end
    $display("PASS %s", NAME);
    $finish;
  endtask

  initial begin
    selected = $value$plusargs("test=%s", test_name) && (test_name == NAME);
    if (selected) run();
  end

endmodule
