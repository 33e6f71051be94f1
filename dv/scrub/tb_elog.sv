// ============================================================================
// tb_elog.sv
// Error-log arbiter, FIFO and drop counter against a model
// ============================================================================

module tb_elog;

  import stk_pkg::*;

  localparam stk_cfg_t CFG = STK_CFG_AXI;
  localparam int unsigned CHANNELS = CFG.num_channels;
  localparam int unsigned LOG_DEPTH = 32;
  localparam int unsigned CYCLES = 40000;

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

  class elog_model;
    stk_elog_entry_t log                   [       $];
    stk_elog_entry_t staged                [CHANNELS];
    logic            staged_log            [CHANNELS];
    logic            staged_high           [CHANNELS];
    int              last_winner;
    longint unsigned drops;
    logic            overflow;
    int unsigned     errors;
    int unsigned     logged;
    int unsigned     dropped;
    int unsigned     four_way;
    int unsigned     urgent_over_corrected;

    function new();
      errors = 0;
      logged = 0;
      dropped = 0;
      four_way = 0;
      urgent_over_corrected = 0;
      clear();
    endfunction

    function void clear();
      log.delete();
      foreach (staged_log[c]) begin
        staged_log[c]  = 1'b0;
        staged_high[c] = 1'b0;
      end
      last_winner = -1;
      drops = 0;
      overflow = 1'b0;
    endfunction

    function void error(string what);
      errors++;
      if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, what);
    endfunction

    // Round robin: the first requester after the last winner, else the first
    function int pick(logic candidates[CHANNELS]);
      for (int k = last_winner + 1; k < CHANNELS; k++) if (candidates[k]) return k;
      for (int k = 0; k < CHANNELS; k++) if (candidates[k]) return k;
      return -1;
    endfunction

    // One clock edge with the inputs of the cycle before it
    function void clock(stk_ecc_evt_t events[CHANNELS], bit pop, bit clear_drops);
      logic        candidates   [CHANNELS];
      bit          any_high;
      int unsigned events_in;
      int          winner;
      bit          stored;
      int unsigned count_before;

      count_before = log.size();
      any_high = 1'b0;
      events_in = 0;
      foreach (staged_log[c]) begin
        any_high |= staged_high[c];
        events_in += staged_log[c];
      end
      foreach (candidates[c]) candidates[c] = any_high ? staged_high[c] : staged_log[c];
      if (events_in == CHANNELS) four_way++;
      winner = pick(candidates);
      stored = 1'b0;
      if (winner >= 0) begin
        last_winner = winner;
        if (any_high && events_in > 0) begin
          foreach (staged_log[c]) if (staged_log[c] && !staged_high[c]) urgent_over_corrected++;
        end
        if (count_before < LOG_DEPTH) begin
          stored = 1'b1;
          log.push_back(staged[winner]);
          logged++;
        end
      end
      if (pop && count_before > 0) void'(log.pop_front());
      dropped += events_in - stored;
      if (clear_drops) drops = 0;
      drops += events_in - stored;
      if (drops > 64'hFFFF_FFFF) drops = 64'hFFFF_FFFF;
      overflow = (events_in - stored) != 0;

      foreach (events[c]) begin
        bit high;
        bit corrected;
        high = events[c].missing || events[c].status.ecc_class inside {ECC_UNCORRECTABLE, ECC_POISON};
        corrected = events[c].status.ecc_class == ECC_CORRECTED && events[c].status.outside;
        staged_log[c] = events[c].valid && (high || corrected);
        staged_high[c] = events[c].valid && high;
        staged[c].channel = CH_W'(c);
        staged[c].loc = events[c].loc;
        staged[c].ecc_class = events[c].status.ecc_class;
        staged[c].missing = events[c].missing;
        staged[c].scrub = events[c].scrub;
        staged[c].record = events[c].record;
        staged[c].errors = events[c].status.errors;
        staged[c].erasures = events[c].status.erasures;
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

  task automatic step(int unsigned event_pct, int unsigned urgent_pct, int unsigned pop_pct);
    stk_ecc_evt_t events[CHANNELS];
    foreach (events[c]) events[c] = random_event(event_pct, urgent_pct);
    ecc_evt = events;
    elog_pop = $urandom_range(99, 0) < pop_pct;
    elog_drops_clear = $urandom_range(999, 0) < 2;
    @(negedge clk);
    model.clock(events, elog_pop, elog_drops_clear);
    check();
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
    apply_reset();

    // Four events in one cycle, two urgent and two corrections, on an empty log
    begin
      stk_ecc_evt_t events[CHANNELS];
      foreach (events[c]) begin
        events[c] = '0;
        events[c].valid = 1'b1;
        events[c].loc = stk_line_loc_t'(c + 1);
        events[c].status.ecc_class = (c % 2 == 1) ? ECC_UNCORRECTABLE : ECC_CORRECTED;
        events[c].status.outside = (c % 2 == 0);
        events[c].status.errors = 4'd1;
      end
      ecc_evt = events;
      @(negedge clk);
      model.clock(events, 1'b0, 1'b0);
      check();
      foreach (ecc_evt[c]) ecc_evt[c] = '0;
      @(negedge clk);
      model.clock(ecc_evt, 1'b0, 1'b0);
      check();
      if (elog_count != 6'd1 || elog_head.channel != 2'd1 || elog_drops != 32'd3
          || !elog_overflow) begin
        model.error($sformatf(
                    "four-event case: count %0d, channel %0d, drops %0d",
                    elog_count,
                    elog_head.channel,
                    elog_drops
                    ));
      end
    end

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
    if (model.four_way == 0 || model.dropped == 0 || model.urgent_over_corrected == 0) begin
      model.error($sformatf(
                  "weak stimulus: %0d four-event cycles, %0d drops, %0d urgent first",
                  model.four_way,
                  model.dropped,
                  model.urgent_over_corrected
                  ));
    end
    $display("tb_elog: seed %0d, %0d logged, %0d dropped, %0d four-event cycles, %0d errors", seed,
             model.logged, model.dropped, model.four_way, model.errors);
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
