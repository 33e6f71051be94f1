// ============================================================================
// tb_rmw.sv
// Random test of the write buffer, merge and encode path
// ============================================================================

module tb_rmw;

  import stk_pkg::*;

  localparam stk_cfg_t CFG = STK_CFG_AXI;
  localparam int unsigned ENTRIES = CFG.queue_depth;
  localparam int unsigned SLOTS_RMW = CFG.rmw_depth;
  localparam int unsigned WL_MIN_SPEC = 4;
  localparam int unsigned WL_MAX_SPEC = 31;
  localparam int unsigned CYCLES = 12000;
  localparam int unsigned PHASE = 1500;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  // Only the test named on the command line runs and gets a clock
  bit selected;

  string test_name;


  always #5 if (selected) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ---- Device under test -----------------------------------------------------

  logic            [        4:0] wl;
  stk_wbuf_alloc_t               alloc;
  stk_wdata_t                    wdata;
  stk_rmw_fill_t                 fill;
  logic            [ENTRY_W-1:0] fill_entry;
  stk_rmw_done_t                 rmw_done;
  stk_wr_issue_t                 wr_issue;
  logic                          wr_poison;
  logic                          wr_poison_expected;
  stk_entry_evt_t                wbuf_free;
  stk_rmw_evt_t                  rmw_free;
  stk_phy_wdata_t                phy_wdata;
  logic                          idle;

  stk_rmw #(
      .CFG    (CFG),
      .wdata_t(stk_wdata_t)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .wl_i        (wl),
      .alloc_i     (alloc),
      .wdata_i     (wdata),
      .fill_i      (fill),
      .fill_entry_i(fill_entry),
      .rmw_done_o  (rmw_done),
      .wr_issue_i  (wr_issue),
      .wr_poison_o (wr_poison),
      .wbuf_free_o (wbuf_free),
      .rmw_free_o  (rmw_free),
      .phy_wdata_o (phy_wdata),
      .idle_o      (idle)
  );

  // ---- Checking read path ---------------------------------------------------
  // Every written codeword is looped back through the channel read path with
  // no erasures. A good line must come back OKAY with the merged data and a
  // poisoned one as SLVERR with a poison status.

  stk_rd_tag_t                 check_tag;
  logic                        check_push_valid;
  logic          [        1:0] check_push_port;
  stk_line_rsp_t               check_line;
  stk_ecc_evt_t                check_evt;
  stk_rmw_fill_t               check_fill;
  logic          [ENTRY_W-1:0] check_fill_entry;
  logic                        check_erasure_busy;
  logic                        check_erasure_full;
  logic                        check_missing;
  logic                        check_spurious;
  logic                        check_idle;

  assign check_tag = '0;

  stk_chan_rd #(
      .CFG  (CFG),
      .tag_t(stk_rd_tag_t),
      .rsp_t(stk_line_rsp_t)
  ) u_check (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .rd_return_valid_i(phy_wdata.valid),
      .rd_return_tag_i  (check_tag),
      .record_hit_i     (1'b0),
      .phy_rdata_i      (phy_wdata),
      .erasure_mask_i   ('0),
      .erasure_load_i   (1'b0),
      .erasure_busy_o   (check_erasure_busy),
      .erasure_full_o   (check_erasure_full),
      .phy_missing_o    (check_missing),
      .phy_spurious_o   (check_spurious),
      .ecc_evt_o        (check_evt),
      .rsp_push_valid_o (check_push_valid),
      .rsp_push_port_o  (check_push_port),
      .rsp_push_o       (check_line),
      .fill_o           (check_fill),
      .fill_entry_o     (check_fill_entry),
      .idle_o           (check_idle)
  );

  // ---- Scheduler model -------------------------------------------------------

  typedef enum int {
    ENTRY_FREE,
    ENTRY_HELD,
    ENTRY_WAIT_FILL,
    ENTRY_FILLED,
    ENTRY_ISSUED
  } entry_state_e;

  typedef struct {
    longint unsigned due;
    stk_data_t       data;
    logic            poison;
  } expect_t;

  class rmw_model;
    entry_state_e    state                   [  ENTRIES];
    stk_wdata_t      line                    [  ENTRIES];
    logic            partial                 [  ENTRIES];
    logic            scrub                   [  ENTRIES];
    logic            skip                    [  ENTRIES];
    int unsigned     slot_of                 [  ENTRIES];
    longint unsigned ready_at                [  ENTRIES];
    logic            slot_busy               [SLOTS_RMW];
    stk_data_t       old_data                [SLOTS_RMW];
    logic            old_poison              [SLOTS_RMW];
    expect_t         wire_queue              [        $];
    expect_t         decode_queue            [        $];
    int unsigned     wbuf_pending            [        $];
    int unsigned     slot_pending            [        $];
    bit              skip_slot[int unsigned];
    int unsigned     errors;
    int unsigned     writes;
    int unsigned     rmws;
    int unsigned     poisoned;
    int unsigned     scrubs;
    int unsigned     skips;

    function new();
      errors = 0;
      writes = 0;
      rmws = 0;
      poisoned = 0;
      scrubs = 0;
      skips = 0;
      clear();
    endfunction

    function void clear();
      foreach (state[i]) state[i] = ENTRY_FREE;
      foreach (slot_busy[i]) slot_busy[i] = 1'b0;
      wire_queue.delete();
      decode_queue.delete();
      wbuf_pending.delete();
      slot_pending.delete();
      skip_slot.delete();
    endfunction

    function void error(string what);
      errors++;
      if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, what);
    endfunction

    function bit quiet();
      return wire_queue.size() == 0 && decode_queue.size() == 0
          && wbuf_pending.size() == 0 && slot_pending.size() == 0 && skip_slot.size() == 0;
    endfunction

    function int pick_entry(entry_state_e wanted, longint unsigned now);
      int unsigned first = $urandom_range(ENTRIES - 1, 0);
      for (int k = 0; k < ENTRIES; k++) begin
        int unsigned e = (first + k) % ENTRIES;
        if (state[e] == wanted && ready_at[e] <= now) return e;
      end
      return -1;
    endfunction

    function int pick_free_slot();
      int unsigned first = $urandom_range(SLOTS_RMW - 1, 0);
      for (int k = 0; k < SLOTS_RMW; k++) begin
        int unsigned s = (first + k) % SLOTS_RMW;
        if (!slot_busy[s]) return s;
      end
      return -1;
    endfunction

    function expect_t merge(int unsigned e, longint unsigned due);
      expect_t result;
      result.due    = due;
      result.data   = line[e].data;
      result.poison = 1'b0;
      if (partial[e]) begin
        for (int b = 0; b < STRB_W; b++) begin
          if (scrub[e] || !line[e].strb[b]) result.data[b*8+:8] = old_data[slot_of[e]][b*8+:8];
        end
        result.poison = old_poison[slot_of[e]];
      end
      return result;
    endfunction
  endclass

  rmw_model model;

  function automatic stk_data_t random_data();
    stk_data_t data;
    for (int w = 0; w < DATA_W / 32; w++) data[w*32+:32] = $urandom();
    return data;
  endfunction

  function automatic stk_strb_t random_partial_strobe();
    stk_strb_t strb;
    case ($urandom_range(
        3, 0
    ))
      0: strb = '0;
      1: begin
        strb = '1;
        strb[$urandom_range(STRB_W-1, 0)] = 1'b0;
      end
      default: begin
        strb = {$urandom(), $urandom()};
        if (strb == '1) strb[0] = 1'b0;
      end
    endcase
    return strb;
  endfunction

  // ---- Stimulus --------------------------------------------------------------

  stk_wdata_t next_wdata;
  logic       next_wdata_valid;

  task automatic idle_inputs();
    alloc              = '0;
    fill               = '0;
    fill_entry         = '0;
    wr_issue           = '0;
    wr_poison_expected = 1'b0;
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    idle_inputs();
    wdata = '0;
    next_wdata_valid = 1'b0;
    repeat (2) @(negedge clk);
    model.clear();
    rst_n = 1'b1;
  endtask

  // Drive one cycle. Inputs are applied after the falling edge and the
  // outputs of the previous rising edge are checked.
  task automatic step(bit traffic, int unsigned alloc_pct, int unsigned issue_pct,
                      int unsigned rmw_pct);
    int e;
    int s;
    longint unsigned now;

    now = cycle;
    idle_inputs();

    // Line of last cycle's allocation
    wdata = next_wdata_valid ? next_wdata : stk_wdata_t'({$urandom(), $urandom()});
    next_wdata_valid = 1'b0;

    if (traffic && $urandom_range(99, 0) < alloc_pct) begin
      e = model.pick_entry(ENTRY_FREE, 0);
      if (e >= 0) begin
        alloc.valid = 1'b1;
        alloc.entry = ENTRY_W'(e);
        model.partial[e] = ($urandom_range(99, 0) < rmw_pct);
        // A scrub carries whatever the steered port shows, with any strobes
        model.scrub[e] = model.partial[e] && ($urandom_range(99, 0) < 25);
        alloc.scrub = model.scrub[e];
        model.line[e].data = random_data();
        model.line[e].strb = model.scrub[e] ? stk_strb_t'({$urandom(), $urandom()}) :
            model.partial[e] ? random_partial_strobe() : '1;
        model.state[e] = model.partial[e] ? ENTRY_WAIT_FILL : ENTRY_HELD;
        model.ready_at[e] = now + 1;
        next_wdata = model.line[e];
        next_wdata_valid = 1'b1;
      end
    end

    if (traffic && $urandom_range(99, 0) < 40) begin
      e = model.pick_entry(ENTRY_WAIT_FILL, now);
      s = model.pick_free_slot();
      if (e >= 0 && s >= 0) begin
        fill.valid = 1'b1;
        fill.slot = RMW_SLOT_W'(s);
        fill.data = random_data();
        fill.missing = ($urandom_range(99, 0) < 5);
        fill.status = '0;
        fill.status.ecc_class = stk_ecc_class_e'($urandom_range(3, 0));
        fill.status.outside = (fill.status.ecc_class == ECC_CORRECTED) &&
            ($urandom_range(1, 0) == 1);
        fill_entry = ENTRY_W'(e);
        model.skip[e] = model.scrub[e] && !(!fill.missing && fill.status.ecc_class == ECC_CORRECTED
                                            && fill.status.outside);
        model.slot_busy[s] = 1'b1;
        model.slot_of[e] = s;
        model.old_data[s] = fill.data;
        model.old_poison[s] = fill.missing || fill.status.ecc_class == ECC_UNCORRECTABLE
                            || fill.status.ecc_class == ECC_POISON;
        model.state[e] = ENTRY_ISSUED;
        // Waits for rmw_done before it may issue
        model.ready_at[e] = '1;
      end
    end

    if (traffic && $urandom_range(99, 0) < issue_pct) begin
      e = model.pick_entry(ENTRY_HELD, now);
      if (e < 0) e = model.pick_entry(ENTRY_FILLED, now);
      if (e >= 0) begin
        expect_t expected;
        wr_issue.valid = 1'b1;
        wr_issue.entry = ENTRY_W'(e);
        wr_issue.rmw = model.partial[e];
        wr_issue.rmw_slot = model.partial[e] ? RMW_SLOT_W'(model.slot_of[e]) : '0;
        expected = model.merge(e, now + wl);
        wr_poison_expected = expected.poison;
        if (model.scrub[e] && expected.poison) model.error("scrub write-back of a poisoned line");
        model.wire_queue.push_back(expected);
        model.decode_queue.push_back(expected);
        model.wbuf_pending.push_back(e);
        if (model.partial[e]) model.slot_pending.push_back(model.slot_of[e]);
        model.state[e] = ENTRY_ISSUED;
        model.writes++;
        if (model.scrub[e]) model.scrubs++;
        if (model.partial[e]) model.rmws++;
        if (expected.poison) model.poisoned++;
      end
    end

    @(negedge clk);
    check();
  endtask

  task automatic check();
    longint unsigned now;
    now = cycle;

    if (wr_poison !== (wr_issue.valid && wr_poison_expected)) begin
      model.error($sformatf(
                  "wr_poison %0b, expected %0b", wr_poison, wr_issue.valid && wr_poison_expected));
    end

    // A skipped scrub is retired here, as the scheduler does, with its line
    // freed and no write. Its old-data slot comes back later on rmw_free.
    if (rmw_done.valid) begin
      int unsigned e = rmw_done.entry;
      if (model.state[e] != ENTRY_ISSUED || model.ready_at[e] != '1) begin
        model.error($sformatf("rmw_done for entry %0d that was not filled", e));
      end else if (rmw_done.skip !== model.skip[e]) begin
        model.error($sformatf(
                    "rmw_done skip %0b for entry %0d, expected %0b", rmw_done.skip, e, model.skip[e]
                    ));
      end else if (rmw_done.skip) begin
        model.state[e] = ENTRY_FREE;
        model.ready_at[e] = 0;
        model.skip_slot[model.slot_of[e]] = 1'b1;
        model.skips++;
      end else begin
        model.state[e] = ENTRY_FILLED;
        model.ready_at[e] = now;
      end
    end

    if (wbuf_free.valid) begin
      if (model.wbuf_pending.size() == 0 || model.wbuf_pending[0] != wbuf_free.entry) begin
        model.error($sformatf("unexpected wbuf_free of entry %0d", wbuf_free.entry));
      end else begin
        void'(model.wbuf_pending.pop_front());
        model.state[wbuf_free.entry] = ENTRY_FREE;
        model.ready_at[wbuf_free.entry] = 0;
      end
    end

    // The release after a write's buffer read comes first, and a skipped
    // scrub's slot only in a cycle without one
    if (rmw_free.valid) begin
      if (model.slot_pending.size() != 0 && model.slot_pending[0] == rmw_free.slot) begin
        void'(model.slot_pending.pop_front());
        model.slot_busy[rmw_free.slot] = 1'b0;
      end else if (model.skip_slot.exists(rmw_free.slot)) begin
        model.skip_slot.delete(rmw_free.slot);
        model.slot_busy[rmw_free.slot] = 1'b0;
      end else begin
        model.error($sformatf("unexpected rmw_free of slot %0d", rmw_free.slot));
      end
    end

    if (phy_wdata.valid) begin
      if (model.wire_queue.size() == 0) begin
        model.error("write data with no write issued");
      end else begin
        expect_t expected = model.wire_queue.pop_front();
        if (expected.due != now) begin
          model.error($sformatf("write data at cycle %0d, due at %0d", now, expected.due));
        end
        if (phy_wdata.data[DATA_W-1:0] !== expected.data) begin
          model.error("data bytes of the codeword differ from the merged line");
        end
      end
    end else if (model.wire_queue.size() != 0 && model.wire_queue[0].due <= now) begin
      model.error($sformatf("write data due at %0d missing", model.wire_queue[0].due));
      void'(model.wire_queue.pop_front());
    end

    if (check_push_valid) begin
      if (model.decode_queue.size() == 0) begin
        model.error("looped-back line with nothing expected");
      end else begin
        expect_t expected = model.decode_queue.pop_front();
        stk_ecc_class_e wanted = expected.poison ? ECC_POISON : ECC_CLEAN;
        if (!check_evt.valid || check_evt.status.ecc_class != wanted) begin
          model.error(
              $sformatf(
              "codeword decodes as class %0d, expected %0d", check_evt.status.ecc_class, wanted));
        end
        if (check_line.resp != (expected.poison ? RESP_SLVERR : RESP_OKAY)) begin
          model.error($sformatf("looped-back line answered %0d", check_line.resp));
        end
        if (!expected.poison && check_line.data !== expected.data) begin
          model.error("codeword decodes to other data");
        end
      end
    end
    if (check_missing || check_spurious || check_fill.valid) begin
      model.error("loop-back read path saw an unexpected event");
    end
  endtask

  // ---- Sequence --------------------------------------------------------------

  task automatic run();
    int unsigned seed;
    int unsigned resets;
    int unsigned wls_seen;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new();
    resets = 0;
    wls_seen = 0;
    wl = 5'(WL_MIN_SPEC);
    apply_reset();

    for (int phase = 0; phase * PHASE < CYCLES; phase++) begin
      int unsigned alloc_pct = $urandom_range(100, 20);
      int unsigned issue_pct = $urandom_range(100, 20);
      int unsigned rmw_pct = $urandom_range(80, 0);

      // WL is static, so it changes only with the path drained
      case (phase % 4)
        0: wl = 5'(WL_MIN_SPEC);
        1: wl = 5'(WL_MAX_SPEC);
        default: wl = 5'($urandom_range(WL_MAX_SPEC, WL_MIN_SPEC));
      endcase
      wls_seen++;

      for (int k = 0; k < PHASE; k++) begin
        step(1'b1, alloc_pct, issue_pct, rmw_pct);
        if (phase == 3 && k == PHASE / 2) begin
          // Reset under traffic, then traffic in the first cycle after it
          apply_reset();
          resets++;
          if (rmw_done.valid || wbuf_free.valid || rmw_free.valid || phy_wdata.valid || !idle) begin
            model.error("outputs active after reset");
          end
        end
      end

      // Drain the issued writes, then let every entry go
      for (int k = 0; k < 80 && !model.quiet(); k++) step(1'b0, 0, 0, 0);
      if (!model.quiet()) model.error("path did not drain");
      if (!idle) model.error("idle low after drain");
      repeat (WL_MAX_SPEC + 1) step(1'b0, 0, 0, 0);
    end

    if (resets == 0) model.error("no reset was applied");
    if (model.writes < CYCLES / 10 || model.rmws < CYCLES / 40 || model.poisoned == 0) begin
      model.error($sformatf(
                  "too little traffic: %0d writes, %0d merges, %0d poisoned",
                  model.writes,
                  model.rmws,
                  model.poisoned
                  ));
    end
    if (model.scrubs == 0 || model.skips == 0) begin
      model.error($sformatf("no scrub write-back (%0d) or no skip (%0d)", model.scrubs, model.skips
                  ));
    end
    $display(
        "tb_rmw: seed %0d, %0d writes, %0d merges, %0d poisoned, %0d scrub write-backs, %0d skips, %0d errors",
        seed, model.writes, model.rmws, model.poisoned, model.scrubs, model.skips, model.errors);
    if (model.errors != 0) begin
      $display("FAIL tb_rmw");
      $fatal(1);
    end
    $display("PASS tb_rmw");
    $finish;
  endtask

  initial begin
    selected = $value$plusargs("test=%s", test_name) && (test_name == "rmw");
    if (selected) run();
  end

endmodule
