// ============================================================================
// tb_elog.sv
// Error-log queues, arbiter, FIFO and drop counter against a model
// ============================================================================

module tb_elog;

  import stk_pkg::*;

  localparam stk_cfg_t CFG = STK_CFG_AXI;
  localparam int unsigned CHANNELS = CFG.num_channels;
  localparam int unsigned LOG_DEPTH = 32;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned CORRECTION_CAP = 8;
  localparam int unsigned QUEUED = QUEUE_DEPTH * CHANNELS;
  localparam int unsigned FIRST_BOUND = QUEUED + (QUEUED + CORRECTION_CAP - 1) / CORRECTION_CAP + 1;
  localparam int unsigned SECOND_BOUND = QUEUED * (CORRECTION_CAP + 1) + 1;
  localparam int unsigned CYCLES = 40000;

  localparam int FIRST = 0;
  localparam int SECOND = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  // Only the test named on the command line runs and gets a clock
  bit selected;
  string test_name;

  always #5 if (selected) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ---- Device under test -----------------------------------------------------
  // Scrubbing stays disabled, so only the log is active.

  stk_scrub_cfg_t                 scrub_cfg;
  logic                           scrub_valid      [CHANNELS];
  stk_chan_req_t                  scrub_req        [CHANNELS];
  logic                           scrub_grant      [CHANNELS];
  stk_ecc_evt_t                   ecc_evt          [CHANNELS];
  logic            [CHANNELS-1:0] pass_pulse;
  logic            [CHANNELS-1:0] record_complete;
  stk_elog_entry_t                elog_head;
  logic            [         5:0] elog_count;
  logic            [        31:0] elog_drops;
  logic                           elog_overflow;
  logic                           elog_pop;
  logic                           elog_drops_clear;

  stk_scrub #(
      .CFG(CFG)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .enable_i          (1'b1),
      .scrub_cfg_i       (scrub_cfg),
      .scrub_valid_o     (scrub_valid),
      .scrub_req_o       (scrub_req),
      .scrub_grant_i     (scrub_grant),
      .ecc_evt_i         (ecc_evt),
      .record_overflow_i ('0),
      .pass_pulse_o      (pass_pulse),
      .record_complete_o (record_complete),
      .elog_head_o       (elog_head),
      .elog_count_o      (elog_count),
      .elog_drops_o      (elog_drops),
      .elog_overflow_o   (elog_overflow),
      .elog_pop_i        (elog_pop),
      .elog_drops_clear_i(elog_drops_clear)
  );

  // ---- Model -----------------------------------------------------------------
  // Written from the error-log rule of the interface specification. Every
  // logged event joins the queue of its channel and group, a full queue whose
  // head does not leave in that cycle refuses it, and one queue head per cycle
  // is taken, first group ahead of second unless the second group has been
  // passed over CORRECTION_CAP times, round robin within each group. A taken
  // event enters the log unless the log holds 32 entries.

  typedef struct {
    stk_elog_entry_t entry;
    longint unsigned staged_at;
  } item_t;

  class elog_model;
    stk_elog_entry_t log               [$];
    item_t           queue             [2] [CHANNELS] [$];
    item_t           staged            [2] [CHANNELS];
    bit              staged_valid      [2] [CHANNELS];
    int              last              [2];
    longint unsigned drops;
    logic            overflow;
    longint unsigned calls;
    int unsigned     passed;
    int unsigned     errors;

    // Stimulus measures
    int unsigned     logged;
    int unsigned     queue_drops;
    int unsigned     log_drops;
    int unsigned     cycle_drops_max;
    int unsigned     four_way;
    int unsigned     first_over_second;
    int unsigned     full_queue_take;
    int unsigned     cap_takes;
    longint unsigned wait_max          [2];

    function new();
      errors = 0;
      logged = 0;
      queue_drops = 0;
      log_drops = 0;
      cycle_drops_max = 0;
      four_way = 0;
      first_over_second = 0;
      full_queue_take = 0;
      cap_takes = 0;
      wait_max = '{0, 0};
      clear();
    endfunction

    function void clear();
      log.delete();
      for (int g = 0; g < 2; g++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          queue[g][c].delete();
          staged_valid[g][c] = 1'b0;
        end
        last[g] = -1;
      end
      drops = 0;
      overflow = 1'b0;
      calls = 0;
      passed = 0;
    endfunction

    function void error(string what);
      errors++;
      if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, what);
    endfunction

    function bit offered(int group, int channel);
      return queue[group][channel].size() != 0 || staged_valid[group][channel];
    endfunction

    // The first channel after the group's last one taken, else the first
    function int pick(int group);
      for (int k = last[group] + 1; k < CHANNELS; k++) if (offered(group, k)) return k;
      for (int k = 0; k < CHANNELS; k++) if (offered(group, k)) return k;
      return -1;
    endfunction

    static function int group_of(stk_ecc_evt_t evt);
      if (!evt.valid) return -1;
      if (evt.missing || evt.status.ecc_class inside {ECC_UNCORRECTABLE, ECC_POISON}) return FIRST;
      if (evt.status.ecc_class == ECC_CORRECTED && evt.status.outside) return SECOND;
      return -1;
    endfunction

    static function stk_elog_entry_t entry_of(stk_ecc_evt_t evt, int channel);
      stk_elog_entry_t entry;
      entry.channel = CH_W'(channel);
      entry.loc = evt.loc;
      entry.ecc_class = evt.status.ecc_class;
      entry.missing = evt.missing;
      entry.scrub = evt.scrub;
      entry.record = evt.record;
      entry.errors = evt.status.errors;
      entry.erasures = evt.status.erasures;
      return entry;
    endfunction

    // One clock edge with the inputs of the cycle before it
    function void clock(stk_ecc_evt_t events[CHANNELS], bit pop, bit clear_drops);
      int unsigned count_before;
      int unsigned dropped;
      int          group;
      int          winner;
      int unsigned arrivals;

      calls++;
      count_before = log.size();
      dropped = 0;

      arrivals = 0;
      for (int g = 0; g < 2; g++) begin
        for (int c = 0; c < CHANNELS; c++) arrivals += staged_valid[g][c];
      end
      if (arrivals == CHANNELS) four_way++;

      // Take one head
      group = -1;
      for (int g = 1; g >= 0; g--) if (pick(g) >= 0) group = g;
      if (group == FIRST && pick(SECOND) >= 0 && passed >= CORRECTION_CAP) begin
        group = SECOND;
        cap_takes++;
      end
      if (group == SECOND) passed = 0;
      else if (group == FIRST && pick(SECOND) >= 0) passed++;
      if (group >= 0) begin
        item_t           item;
        longint unsigned waited;
        winner = pick(group);
        last[group] = winner;
        if (group == FIRST && pick(SECOND) >= 0) first_over_second++;
        if (queue[group][winner].size() == QUEUE_DEPTH && staged_valid[group][winner]) begin
          full_queue_take++;
        end
        if (queue[group][winner].size() != 0) begin
          item = queue[group][winner].pop_front();
        end else begin
          item = staged[group][winner];
          staged_valid[group][winner] = 1'b0;
        end

        // Waiting bounds of the specification, in cycles after the result
        waited = calls - item.staged_at;
        if (waited > wait_max[group]) wait_max[group] = waited;
        if (waited > ((group == FIRST) ? FIRST_BOUND : SECOND_BOUND)) begin
          error($sformatf(
                "%s-group event of channel %0d taken %0d cycles after its result",
                (group == FIRST) ? "first" : "second",
                winner,
                waited
                ));
        end

        if (count_before < LOG_DEPTH) begin
          log.push_back(item.entry);
          logged++;
        end else begin
          dropped++;
          log_drops++;
        end
      end

      // Arrivals, after the head has left
      for (int g = 0; g < 2; g++) begin
        for (int c = 0; c < CHANNELS; c++) begin
          if (staged_valid[g][c]) begin
            if (queue[g][c].size() < QUEUE_DEPTH) begin
              queue[g][c].push_back(staged[g][c]);
            end else begin
              dropped++;
              queue_drops++;
            end
            staged_valid[g][c] = 1'b0;
          end
        end
      end

      if (pop && count_before > 0) void'(log.pop_front());
      if (clear_drops) drops = 0;
      drops += dropped;
      if (drops > 64'hFFFF_FFFF) drops = 64'hFFFF_FFFF;
      overflow = dropped != 0;
      if (dropped > cycle_drops_max) cycle_drops_max = dropped;

      // Register stage
      foreach (events[c]) begin
        int g;
        g = group_of(events[c]);
        if (g >= 0) begin
          staged[g][c].entry = entry_of(events[c], c);
          staged[g][c].staged_at = calls;
          staged_valid[g][c] = 1'b1;
        end
      end
    endfunction

    function int unsigned queued();
      queued = 0;
      for (int g = 0; g < 2; g++) begin
        for (int c = 0; c < CHANNELS; c++) queued += queue[g][c].size() + staged_valid[g][c];
      end
    endfunction
  endclass

  elog_model model;

  // ---- Stimulus --------------------------------------------------------------

  function automatic stk_ecc_evt_t random_event(int unsigned event_pct, int unsigned urgent_pct);
    stk_ecc_evt_t evt;
    evt = '0;
    evt.valid = $urandom_range(99, 0) < event_pct;
    evt.loc = stk_line_loc_t'($urandom());
    evt.status.erasures = 4'($urandom_range(8, 0));
    if ($urandom_range(99, 0) < urgent_pct) begin
      case ($urandom_range(
          2, 0
      ))
        0: evt.status.ecc_class = ECC_UNCORRECTABLE;
        1: begin
          evt.status.ecc_class = ECC_POISON;
          evt.record = $urandom_range(1, 0);
        end
        default: begin
          evt.missing = 1'b1;
          evt.status.ecc_class = stk_ecc_class_e'($urandom_range(3, 0));
        end
      endcase
    end else begin
      // Clean, erased-lane-only and outside corrections
      evt.status.ecc_class = stk_ecc_class_e'($urandom_range(1, 0));
      if (evt.status.ecc_class == ECC_CORRECTED) begin
        evt.status.outside = $urandom_range(1, 0);
        evt.status.errors  = evt.status.outside ? 4'($urandom_range(4, 1)) : '0;
      end
    end
    return evt;
  endfunction

  // A logged event of one group whose row names it
  function automatic stk_ecc_evt_t tagged_event(int group, int unsigned tag);
    stk_ecc_evt_t evt;
    evt = '0;
    evt.valid = 1'b1;
    evt.loc.row = ROW_W'(tag);
    if (group == FIRST) begin
      case (tag % 3)
        0: evt.status.ecc_class = ECC_UNCORRECTABLE;
        1: evt.status.ecc_class = ECC_POISON;
        default: evt.missing = 1'b1;
      endcase
    end else begin
      evt.status.ecc_class = ECC_CORRECTED;
      evt.status.outside = 1'b1;
      evt.status.errors = 4'd1;
    end
    return evt;
  endfunction

  task automatic apply_reset();
    rst_n = 1'b0;
    foreach (ecc_evt[c]) ecc_evt[c] = '0;
    elog_pop = 1'b0;
    elog_drops_clear = 1'b0;
    repeat (2) @(negedge clk);
    model.clear();
    rst_n = 1'b1;
  endtask

  task automatic check();
    if (elog_count != 6'(model.log.size())) begin
      model.error($sformatf("count %0d, model %0d", elog_count, model.log.size()));
    end else if (model.log.size() != 0 && elog_head !== model.log[0]) begin
      model.error($sformatf("head %h, model %h", elog_head, model.log[0]));
    end
    if (elog_drops != 32'(model.drops)) begin
      model.error($sformatf("drops %0d, model %0d", elog_drops, model.drops));
    end
    if (elog_overflow !== model.overflow) begin
      model.error($sformatf("overflow %0b, model %0b", elog_overflow, model.overflow));
    end
    foreach (scrub_valid[c]) begin
      if (scrub_valid[c] !== 1'b0) model.error("scrub request while scrubbing is disabled");
    end
  endtask

  // One cycle with the given inputs, then the model's edge and the comparison
  task automatic cycle_with(stk_ecc_evt_t events[CHANNELS], bit pop, bit clear_drops);
    ecc_evt = events;
    elog_pop = pop;
    elog_drops_clear = clear_drops;
    @(negedge clk);
    model.clock(events, pop, clear_drops);
    check();
  endtask

  task automatic idle(int unsigned cycles, bit pop);
    stk_ecc_evt_t none[CHANNELS];
    foreach (none[c]) none[c] = '0;
    repeat (cycles) cycle_with(none, pop, 1'b0);
  endtask

  // Waits for the queues to empty, then pops the whole log and returns it
  task automatic drain(output stk_elog_entry_t seen[$]);
    seen.delete();
    idle(2 * QUEUED + CHANNELS + 8, 1'b0);
    if (model.queued() != 0) model.error("queues not empty before the drain");
    while (elog_count != 0 && seen.size() <= LOG_DEPTH) begin
      seen.push_back(elog_head);
      idle(1, 1'b1);
    end
    idle(1, 1'b0);
  endtask

  // The drained log against entries expected from the rule by hand
  task automatic expect_log(string what, stk_elog_entry_t seen[$], stk_elog_entry_t expected[$]);
    if (seen.size() != expected.size()) begin
      model.error($sformatf("%s: %0d entries, expected %0d", what, seen.size(), expected.size()));
      return;
    end
    foreach (expected[k]) begin
      if (seen[k] !== expected[k]) begin
        model.error($sformatf(
                    "%s: entry %0d channel %0d row %0d, expected channel %0d row %0d",
                    what,
                    k,
                    seen[k].channel,
                    seen[k].loc.row,
                    expected[k].channel,
                    expected[k].loc.row
                    ));
        return;
      end
    end
  endtask

  task automatic expect_drops(string what, int unsigned drops);
    if (elog_drops != drops) begin
      model.error($sformatf("%s: ELOG_DROPS %0d, expected %0d", what, elog_drops, drops));
    end
  endtask

  task automatic step(int unsigned event_pct, int unsigned urgent_pct, int unsigned pop_pct);
    stk_ecc_evt_t events[CHANNELS];
    foreach (events[c]) events[c] = random_event(event_pct, urgent_pct);
    cycle_with(events, $urandom_range(99, 0) < pop_pct, $urandom_range(999, 0) < 2);
  endtask

  // ---- Directed cases ----------------------------------------------------------

  // Two cycles with both groups on all four channels, on an empty log. Every
  // event is logged, the first group in round-robin order across both cycles,
  // then the second group.
  task automatic both_groups();
    stk_ecc_evt_t    cycle_a [CHANNELS];
    stk_ecc_evt_t    cycle_b [CHANNELS];
    stk_elog_entry_t seen    [       $];
    stk_elog_entry_t expected[       $];
    apply_reset();
    foreach (cycle_a[c]) begin
      cycle_a[c] = tagged_event((c % 2 == 0) ? FIRST : SECOND, 16 + c);
      cycle_b[c] = tagged_event((c % 2 == 0) ? SECOND : FIRST, 32 + c);
    end
    cycle_with(cycle_a, 1'b0, 1'b0);
    cycle_with(cycle_b, 1'b0, 1'b0);
    drain(seen);
    expected = '{
        elog_model::entry_of(cycle_a[0], 0),
        elog_model::entry_of(cycle_b[1], 1),
        elog_model::entry_of(cycle_a[2], 2),
        elog_model::entry_of(cycle_b[3], 3),
        elog_model::entry_of(cycle_b[0], 0),
        elog_model::entry_of(cycle_a[1], 1),
        elog_model::entry_of(cycle_b[2], 2),
        elog_model::entry_of(cycle_a[3], 3)
    };
    expect_log("both groups", seen, expected);
    expect_drops("both groups", 0);
  endtask

  // Six cycles of first-group events on all four channels. The queues of
  // channels 2 and 3 are full, and not served, when their sixth events
  // arrive, so exactly those two are dropped.
  task automatic full_queue();
    stk_ecc_evt_t    events  [CHANNELS];
    stk_elog_entry_t seen    [       $];
    stk_elog_entry_t expected[       $];
    apply_reset();
    for (int k = 0; k < 6; k++) begin
      foreach (events[c]) events[c] = tagged_event(FIRST, 8 * k + c);
      cycle_with(events, 1'b0, 1'b0);
      for (int c = 0; c < CHANNELS; c++) begin
        if (!(k == 5 && c >= 2)) expected.push_back(elog_model::entry_of(events[c], c));
      end
    end
    idle(1, 1'b0);
    expect_drops("full queue, after the sixth cycle", 2);
    drain(seen);
    expect_log("full queue", seen, expected);
    expect_drops("full queue", 2);
  endtask

  // A correction on channel 0 under a first-group event on channel 1 in every
  // cycle. Eight first-group takes pass it over, so it is the ninth entry,
  // taken nine cycles after its result, and the first-group events follow.
  task automatic correction_cap();
    stk_ecc_evt_t    events  [CHANNELS];
    stk_ecc_evt_t    none    [CHANNELS];
    stk_elog_entry_t seen    [       $];
    stk_elog_entry_t expected[       $];
    stk_elog_entry_t held;
    apply_reset();
    model.wait_max = '{0, 0};
    foreach (none[c]) none[c] = '0;
    for (int k = 0; k < 12; k++) begin
      events = none;
      events[1] = tagged_event(FIRST, 700 + k);
      if (k == 0) begin
        events[0] = tagged_event(SECOND, 600);
        held = elog_model::entry_of(events[0], 0);
      end
      cycle_with(events, 1'b0, 1'b0);
      if (k == CORRECTION_CAP) expected.push_back(held);
      expected.push_back(elog_model::entry_of(events[1], 1));
    end
    drain(seen);
    expect_log("correction cap", seen, expected);
    expect_drops("correction cap", 0);
    if (model.wait_max[SECOND] != CORRECTION_CAP + 1) begin
      model.error($sformatf(
                  "correction cap: correction taken %0d cycles after its result, expected %0d",
                  model.wait_max[SECOND],
                  CORRECTION_CAP + 1
                  ));
    end
  endtask

  // A full log: a take is dropped, also in the cycle of a pop, and one cycle
  // can drop an event of every channel plus the head taken.
  task automatic full_log();
    stk_ecc_evt_t    events       [CHANNELS];
    stk_ecc_evt_t    none         [CHANNELS];
    stk_elog_entry_t seen         [       $];
    stk_elog_entry_t expected     [       $];
    int unsigned     drops_before;
    apply_reset();
    foreach (none[c]) none[c] = '0;

    // Fill
    for (int k = 0; k < LOG_DEPTH; k++) begin
      events = none;
      events[0] = tagged_event(SECOND, 100 + k);
      cycle_with(events, 1'b0, 1'b0);
      if (k != 0) expected.push_back(elog_model::entry_of(events[0], 0));
    end
    idle(1, 1'b0);
    if (elog_count != LOG_DEPTH) model.error($sformatf("log holds %0d after the fill", elog_count));

    // Taken into a full log
    events = none;
    events[1] = tagged_event(FIRST, 200);
    cycle_with(events, 1'b0, 1'b0);
    idle(1, 1'b0);
    expect_drops("full log", 1);

    // Taken into a full log in the cycle of a pop
    events = none;
    events[2] = tagged_event(FIRST, 201);
    cycle_with(events, 1'b0, 1'b0);
    idle(1, 1'b1);
    expect_drops("full log with a pop", 2);
    if (elog_count != LOG_DEPTH - 1) model.error("pop in the cycle of a drop not taken");
    events = none;
    events[3] = tagged_event(FIRST, 202);
    cycle_with(events, 1'b0, 1'b0);
    expected.push_back(elog_model::entry_of(events[3], 3));
    idle(1, 1'b0);
    expect_drops("full log refilled", 2);

    // Every queue full: first group for six cycles, then second group
    for (int k = 0; k < 6; k++) begin
      foreach (events[c]) events[c] = tagged_event(FIRST, 300 + 8 * k + c);
      cycle_with(events, 1'b0, 1'b0);
    end
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      foreach (events[c]) events[c] = tagged_event(SECOND, 400 + 8 * k + c);
      cycle_with(events, 1'b0, 1'b0);
    end

    // Four refused arrivals and the head dropped by the log in one cycle
    foreach (events[c]) events[c] = tagged_event(SECOND, 500 + c);
    cycle_with(events, 1'b0, 1'b0);
    drops_before = elog_drops;
    foreach (events[c]) events[c] = tagged_event(SECOND, 510 + c);
    cycle_with(events, 1'b0, 1'b0);
    if (elog_drops != drops_before + CHANNELS + 1 || !elog_overflow) begin
      model.error($sformatf(
                  "full log and queues: %0d drops in one cycle, expected %0d",
                  elog_drops - drops_before,
                  CHANNELS + 1
                  ));
    end

    // A clear meets the drops of its own cycle
    cycle_with(none, 1'b0, 1'b1);
    expect_drops("clear in a cycle of drops", CHANNELS + 1);

    drain(seen);
    expect_log("full log", seen, expected);
  endtask

  // ---- Sequence --------------------------------------------------------------

  task automatic run();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new();
    scrub_cfg = '0;
    scrub_cfg.interval = 24'd1;
    scrub_cfg.row_last = '1;
    foreach (scrub_grant[c]) scrub_grant[c] = 1'b0;

    both_groups();
    full_queue();
    correction_cap();
    full_log();
    model.wait_max = '{0, 0};

    apply_reset();
    for (int phase = 0; phase < 8; phase++) begin
      int unsigned event_pct = (phase % 4 == 0) ? 100 : $urandom_range(90, 5);
      int unsigned urgent_pct = $urandom_range(60, 0);
      int unsigned pop_pct = (phase % 4 == 1) ? 0 : $urandom_range(100, 10);
      for (int k = 0; k < CYCLES / 8; k++) begin
        step(event_pct, urgent_pct, pop_pct);
        if (phase == 5 && k == CYCLES / 16) begin
          // Reset under traffic, then events in the first cycle after it
          apply_reset();
          check();
        end
      end
    end

    // Saturation of the drop counter is not reached in simulation time
    if (model.four_way == 0 || model.queue_drops == 0 || model.log_drops == 0
        || model.first_over_second == 0 || model.full_queue_take == 0
        || model.cap_takes == 0 || model.cycle_drops_max < CHANNELS + 1) begin
      model.error($sformatf(
                  "weak stimulus: %0d four-event cycles, %0d queue drops, %0d log drops",
                  model.four_way,
                  model.queue_drops,
                  model.log_drops
                  ));
      model.error($sformatf(
                  "weak stimulus: %0d first over second, %0d full-queue takes, %0d drops in a cycle",
                  model.first_over_second,
                  model.full_queue_take,
                  model.cycle_drops_max
                  ));
      model.error($sformatf("weak stimulus: %0d takes by the correction cap", model.cap_takes));
    end
    $display("tb_elog: seed %0d, %0d logged, %0d queue drops, %0d log drops, %0d four-event cycles",
             seed, model.logged, model.queue_drops, model.log_drops, model.four_way);
    $display("tb_elog: longest wait %0d cycles (first group, bound %0d), %0d (second, bound %0d)",
             model.wait_max[FIRST], FIRST_BOUND, model.wait_max[SECOND], SECOND_BOUND);
    $display(
        "tb_elog: %0d first-group takes over a waiting second group, %0d by the cap, %0d errors",
        model.first_over_second, model.cap_takes, model.errors);
    if (model.errors != 0) begin
      $display("FAIL tb_elog");
      $fatal(1);
    end
    $display("PASS tb_elog");
    $finish;
  endtask

  initial begin
    selected = $value$plusargs("test=%s", test_name) && (test_name == "elog");
    if (selected) run();
  end

endmodule
