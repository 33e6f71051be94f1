// ============================================================================
// tb_rfm_tests.svh
// Phases of the refresh-management unit test
// ============================================================================

class rfm_test extends rfm_env;

  function new(virtual tb_rfm_if vif);
    super.new(vif);
  endfunction

  // ---- Settings -----------------------------------------------------------------

  // Writes in an order that no level check refuses
  task automatic set_levels(int unsigned imt, int unsigned mmt, int unsigned ref_dec,
                         int unsigned rfm_dec, int unsigned threshold, int unsigned slack,
                         int unsigned radius);
    if (mmt >= model.imt) begin
      write_reg(RFM_RAA_MMT, mmt);
      write_reg(RFM_RAA_IMT, imt);
    end else begin
      write_reg(RFM_RAA_IMT, imt);
      write_reg(RFM_RAA_MMT, mmt);
    end
    write_reg(RFM_RAA_REF_DEC, ref_dec);
    write_reg(RFM_RAA_RFM_DEC, rfm_dec);
    write_reg(RFM_TRACK_THRESHOLD, threshold);
    write_reg(RFM_TRACK_SLACK, slack);
    if (radius != model.radius) set_tracking(model.window_log2, radius);
  endtask

  // TRACK_WINDOW and BLAST_RADIUS take a write with ENABLE clear
  task automatic set_tracking(int unsigned log2, int unsigned radius);
    bit was_enabled = model.enable;
    if (was_enabled) write_reg(RFM_CTRL, 0);
    if (log2 != model.window_log2) write_reg(RFM_TRACK_WINDOW, log2);
    if (radius != model.radius) write_reg(RFM_BLAST_RADIUS, radius);
    if (was_enabled) write_reg(RFM_CTRL, 1);
  endtask

  function void standins_default();
    foreach (standin[c]) begin
      standin[c].defaults();
      forced[c].delete();
    end
    apb_random_percent = 0;
    apb_go_percent     = 60;
  endfunction

  function void set_refresh(int unsigned refab, int unsigned refpb);
    foreach (standin[c]) standin[c].set_refresh(refab, refpb, now);
  endfunction

  // Runs until every bank's post-reset RFMs are out
  task automatic settle_after_reset();
    int unsigned waited = 0;
    bit owing = 1'b1;
    while (owing && waited < 20000) begin
      cycle();
      waited++;
      owing = 1'b0;
      foreach (standin[c]) foreach (standin[c].owed[b]) owing |= standin[c].owed[b] > 0;
    end
    check(!owing, "stand-in", "post-reset RFMs not issued in 20,000 cycles");
  endtask

  // W all-bank refreshes refresh every row of every bank in the stack's
  // order, so that every victim has a known last refresh after the window
  // and enable changes of the phase's start
  task automatic refresh_sweep();
    run_cycles(4);
    for (int i = 0; i < (1 << model.window_log2); i++) begin
      foreach (forced[c]) begin
        forced[c].push_back(rfm_standin::command(ROW_PREA, 0, 0));
        forced[c].push_back(rfm_standin::command(ROW_REFAB, 0, 0));
      end
    end
    while (forced[0].size() > 0) cycle();
    stack.rebase_aggressors(now);
  endtask

  task automatic fresh_start(int unsigned window_log2, int unsigned radius = 1);
    logic [11:0] none[$];
    standins_default();
    reset_unit(3, none);
    settle_after_reset();
    if (window_log2 != model.window_log2 || radius != model.radius) set_tracking(window_log2, radius);
    if (window_log2 <= 8) refresh_sweep();
  endtask

  function void hammer_pattern(int unsigned c, int unsigned bank, int unsigned rows[$]);
    standin[c].hammer(bank, rows);
  endfunction

  // ==========================================================================
  // Reset values, early access and the register map
  // ==========================================================================

  task automatic test_registers();
    logic [11:0] early[$] = '{RFM_ID, RFM_RAA_COUNT + 12'h044, RFM_CTRL};
    logic [31:0] data;
    phase_begin("reset_and_map");
    standins_default();
    reset_unit(4, early);
    for (int i = 0; i < 3; i++) cycle();
    settle_after_reset();

    // Every offset of the page once, and misaligned and unmapped ones
    for (int offset = 0; offset < 12'h400; offset += 4) read_reg(offset, data);
    for (int i = 0; i < 40; i++) read_reg(12'($urandom_range(4095, 0)), data);
    read_reg(12'h0FFC, data);
    read_reg(12'h001, data);
    read_reg(12'h10C, data);
    write_expect(12'h044, 32'h1, WRITE_UNMAPPED);
    write_expect(12'h0A0, 32'h1, WRITE_UNMAPPED);
    write_expect(12'h022, 32'h10, WRITE_UNMAPPED);
    write_expect(12'h310, 32'h1, WRITE_UNMAPPED);

    // Reserved bits are ignored, and RAA_REF_DEC and TRACK_SLACK may be 0
    write_expect(RFM_RAA_IMT, 32'hFFFF_0050, WRITE_OK);
    write_expect(RFM_TRACK_SLACK, 32'h0000_0100, WRITE_OK);
    write_expect(RFM_RAA_REF_DEC, 32'h0, WRITE_OK);
    write_expect(RFM_CTRL, 32'hFFFF_FFFE, WRITE_OK);
    write_expect(RFM_CTRL, 32'h0000_0001, WRITE_OK);
    for (int offset = 0; offset < 12'h044; offset += 4) read_reg(offset, data);

    // RAA_COUNT read with its setup phase in the cycle after an ACT
    foreach (standin[c]) standin[c].act_percent = 0;
    run_cycles(5);
    for (int i = 0; i < 3; i++) begin
      int unsigned tag;
      logic [31:0] expected;
      forced[0].push_back(rfm_standin::command(ROW_ACT, 3, 77));
      cycle();
      apb_go_percent = 100;
      tag = apb_push(1'b0, RFM_RAA_COUNT + 12'h00C, '0);
      expected = model.raa[0][3];
      apb_wait(tag);
      apb_go_percent = 60;
      $display("RAA_COUNT after an ACT: read %0d, model %0d", apb_result[tag], expected);
      run_cycles(3);
    end
    phase_end();
  endtask

  // Every write of the refused list, with traffic on every channel
  task automatic test_refused_writes();
    logic [11:0] read_only[$] = '{RFM_ID, RFM_CONFIG, RFM_STATUS, 12'h100, 12'h104, 12'h108,
                                  12'h174, 12'h200, 12'h2FC, 12'h300, 12'h30C};
    logic [31:0] data;
    phase_begin("refused_writes");
    fresh_start(13);
    apb_random_percent = 50;
    foreach (standin[c]) standin[c].row_span = 16;
    run_cycles(300);
    write_expect(RFM_RAA_IMT, 32'h0, WRITE_IMT_ZERO);
    write_expect(RFM_RAA_IMT, 32'h1_0000, WRITE_IMT_ZERO);
    write_expect(RFM_RAA_MMT, 32'h0, WRITE_MMT_ZERO);
    write_expect(RFM_TRACK_THRESHOLD, 32'h0, WRITE_THRESHOLD_ZERO);
    write_expect(RFM_TRACK_THRESHOLD, 32'hABCD_0000, WRITE_THRESHOLD_ZERO);
    write_expect(RFM_RAA_IMT, 193, WRITE_IMT_ABOVE_MMT);
    write_expect(RFM_RAA_MMT, 63, WRITE_MMT_BELOW_IMT);
    write_expect(RFM_RAA_IMT, 192, WRITE_OK);
    write_expect(RFM_RAA_MMT, 191, WRITE_MMT_BELOW_IMT);
    write_expect(RFM_RAA_MMT, 192, WRITE_OK);
    write_expect(RFM_RAA_IMT, 64, WRITE_OK);
    write_expect(RFM_RAA_RFM_DEC, 32'h0, WRITE_RFM_DEC_ZERO);
    write_expect(RFM_RAA_RFM_DEC, 32'hFFFF_0000, WRITE_RFM_DEC_ZERO);

    // RAA_STACK_LIMIT caps RAA_MMT, reserved bits aside
    write_expect(RFM_RAA_MMT, 32'(RAA_STACK_LIMIT) + 1, WRITE_MMT_ABOVE_LIMIT);
    write_expect(RFM_RAA_MMT, 32'hFFFF, WRITE_MMT_ABOVE_LIMIT);
    write_expect(RFM_RAA_MMT, 32'hFFFF_0000 | 32'(RAA_STACK_LIMIT), WRITE_OK);
    write_expect(RFM_RAA_MMT, 192, WRITE_OK);

    // Radius and window only with ENABLE clear, each legal value refused
    write_expect(RFM_BLAST_RADIUS, 32'h2, WRITE_RADIUS_ENABLED);
    write_expect(RFM_BLAST_RADIUS, 32'h1, WRITE_RADIUS_ENABLED);
    write_expect(RFM_BLAST_RADIUS, 32'h0, WRITE_RADIUS_ENABLED);
    write_expect(RFM_TRACK_WINDOW, 32'h5, WRITE_WINDOW_ENABLED);
    write_expect(RFM_TRACK_WINDOW, 32'hD, WRITE_WINDOW_ENABLED);
    write_expect(RFM_CTRL, 32'h0, WRITE_OK);
    write_expect(RFM_BLAST_RADIUS, 32'h0, WRITE_RADIUS_ZERO);
    write_expect(RFM_BLAST_RADIUS, 32'h4, WRITE_RADIUS_ZERO);
    write_expect(RFM_BLAST_RADIUS, 32'h3, WRITE_RADIUS_THREE);
    write_expect(RFM_BLAST_RADIUS, 32'h2, WRITE_OK);
    write_expect(RFM_BLAST_RADIUS, 32'h1, WRITE_OK);
    write_expect(RFM_TRACK_WINDOW, 32'hF, WRITE_OK);
    write_expect(RFM_TRACK_WINDOW, 32'hD, WRITE_OK);
    write_expect(RFM_CTRL, 32'h1, WRITE_OK);
    foreach (read_only[i]) write_expect(read_only[i], $urandom, WRITE_RO);
    run_cycles(200);

    // Raising RAA_IMT past RAA_MMT takes RAA_MMT first
    write_expect(RFM_RAA_MMT, 400, WRITE_OK);
    write_expect(RFM_RAA_IMT, 300, WRITE_OK);
    write_expect(RFM_TRACK_WINDOW, 32'h4, WRITE_WINDOW_ENABLED);
    write_expect(RFM_CTRL, 32'h0, WRITE_OK);
    write_expect(RFM_TRACK_WINDOW, 32'hFFFF_FFF6, WRITE_OK);
    write_expect(RFM_CTRL, 32'h1, WRITE_OK);
    run_cycles(200);
    for (int offset = 0; offset < 12'h044; offset += 4) read_reg(offset, data);
    phase_end();
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  function void random_levels(output int unsigned imt, output int unsigned mmt,
                              output int unsigned ref_dec, output int unsigned rfm_dec,
                              output int unsigned threshold, output int unsigned slack);
    imt       = $urandom_range(120, 8);
    mmt       = imt + $urandom_range(150, 0);
    ref_dec   = $urandom_range(3, 0) == 0 ? 0 : $urandom_range(64, 1);
    rfm_dec   = $urandom_range(96, 1);
    threshold = $urandom_range(200, 2);
    slack     = $urandom_range(3, 0) == 0 ? 0 : $urandom_range(40, 1);
  endfunction

  task automatic test_random(longint unsigned length);
    int unsigned imt, mmt, ref_dec, rfm_dec, threshold, slack;
    phase_begin("random");
    fresh_start(6);
    random_levels(imt, mmt, ref_dec, rfm_dec, threshold, slack);
    set_levels(imt, mmt, ref_dec, rfm_dec, threshold, slack, 1);
    apb_random_percent = 30;
    set_refresh(0, 60);
    foreach (standin[c]) begin
      standin[c].row_span = (c % 2 == 0) ? 24 : ROW_COUNT;
      standin[c].act_percent = 85;
    end
    run_cycles(length);
    phase_end();
  endtask

  // ==========================================================================
  // Hammer patterns
  // ==========================================================================

  typedef enum int {
    SINGLE_SIDED,
    DOUBLE_SIDED,
    MANY_SIDED,
    RADIUS_TWO,
    EVICTION_LOOP
  } pattern_e;

  function void plant(pattern_e pattern, int unsigned banks_per_channel, int unsigned random_percent);
    foreach (standin[c]) begin
      standin[c].random_percent = random_percent;
      standin[c].row_span       = 256;
      for (int i = 0; i < banks_per_channel; i++) begin
        int unsigned bank = (c * 5 + i * 3) % NUM_BK;
        int unsigned victim = 100 + 37 * c + 1000 * i;
        int unsigned rows[$];
        case (pattern)
          SINGLE_SIDED: rows = '{victim + 1};
          DOUBLE_SIDED: rows = '{victim - 1, victim + 1};
          RADIUS_TWO: rows = '{victim - 2, victim - 1, victim + 1, victim + 2};
          MANY_SIDED: begin
            // More aggressors than table entries
            for (int k = 0; k < NUM_ENTRIES + 4; k++) rows.push_back(victim + 2 * k);
          end
          default: begin
            // One row mitigated, eight that churn through the rest of the table
            for (int k = 0; k < NUM_ENTRIES + 1; k++) begin
              rows.push_back(victim);
              rows.push_back(victim + 3 + 2 * k);
            end
          end
        endcase
        standin[c].hammer(bank, rows);
      end
    end
  endfunction

  task automatic test_hammer(string name, pattern_e pattern, int unsigned window_log2,
                             int unsigned threshold, int unsigned slack, int unsigned radius,
                             int unsigned refab, int unsigned refpb, longint unsigned length);
    phase_begin(name);
    fresh_start(window_log2, radius);
    set_levels(64, 192, 32, 64, threshold, slack, radius);
    set_refresh(refab, refpb);
    plant(pattern, 3, 10);
    foreach (standin[c]) standin[c].act_percent = 90;
    apb_random_percent = 10;
    run_cycles(length);
    phase_end();
  endtask

  // ==========================================================================
  // Refresh at every rate
  // ==========================================================================

  task automatic test_refresh_rates(longint unsigned length);
    string names[5] = '{"refresh_none", "refresh_slow_all", "refresh_fast_all",
                        "refresh_slow_bank", "refresh_fast_bank"};
    int unsigned refab[5] = '{0, 400, 30, 0, 0};
    int unsigned refpb[5] = '{0, 0, 0, 80, 6};
    for (int i = 0; i < 5; i++) begin
      phase_begin(names[i]);
      fresh_start(i == 0 ? 6 : 3);
      set_levels(40, 120, $urandom_range(48, 8), 48, 48, 8, 1);
      set_refresh(refab[i], refpb[i]);
      plant(i % 2 == 0 ? DOUBLE_SIDED : SINGLE_SIDED, 2, 30);
      foreach (standin[c]) standin[c].act_percent = 85;
      apb_random_percent = 10;
      run_cycles(length);
      phase_end();
    end
  endtask

  // ==========================================================================
  // Table clears inside a hammer
  // ==========================================================================

  task automatic test_window_clear(longint unsigned length);
    phase_begin("window_clear");
    fresh_start(1);
    set_levels(64, 192, 16, 64, 60, 6, 1);
    set_refresh(0, 12);
    plant(MANY_SIDED, 2, 5);
    plant(DOUBLE_SIDED, 1, 5);
    foreach (standin[c]) standin[c].act_percent = 95;
    run_cycles(length);
    phase_end();
  endtask

  // ==========================================================================
  // Level writes under traffic
  // ==========================================================================

  task automatic test_level_writes(longint unsigned length);
    phase_begin("level_writes");
    fresh_start(5);
    set_levels(48, 160, 24, 48, 80, 10, 1);
    set_refresh(0, 40);
    plant(DOUBLE_SIDED, 2, 30);
    foreach (standin[c]) standin[c].act_percent = 85;
    apb_random_percent = 20;
    for (longint unsigned i = 0; i < length; i += 150) begin
      case ($urandom_range(7, 0))
        0: write_reg(RFM_RAA_IMT, $urandom_range(model.mmt, 1));
        1: write_reg(RFM_RAA_MMT, $urandom_range(model.imt + 200, model.imt));
        2: write_reg(RFM_TRACK_THRESHOLD, $urandom_range(160, 2));
        3: write_reg(RFM_TRACK_SLACK, $urandom_range(30, 0));
        4: write_reg(RFM_RAA_REF_DEC, $urandom_range(64, 0));
        5: write_reg(RFM_RAA_RFM_DEC, $urandom_range(80, 1));
        6: begin
          // Refused while enabled, taken in a disable window
          int unsigned radius = $urandom_range(2, 1);
          write_expect(RFM_BLAST_RADIUS, radius, WRITE_RADIUS_ENABLED);
          write_reg(RFM_CTRL, 0);
          run_cycles($urandom_range(20, 0));
          write_expect(RFM_BLAST_RADIUS, radius, WRITE_OK);
          write_reg(RFM_CTRL, 1);
        end
        default: write_reg(12'($urandom_range(12'h3F, 12'h20) & 12'hFFC), $urandom);
      endcase
      run_cycles(150);
    end
    phase_end();
  endtask

  // ==========================================================================
  // Lowered levels: a second row of a held bank first, then RAA_MMT
  // ==========================================================================

  task automatic hammer_rows_directed(int unsigned c, int unsigned bank, int unsigned row,
                                      int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      stk_rfm_obs_t act = rfm_standin::command(ROW_ACT, bank, row);
      act.tenant = stk_tenant_t'(i % NUM_TEN);
      forced[c].push_back(act);
      forced[c].push_back('0);
      forced[c].push_back('0);
    end
    while (forced[c].size() > 0) cycle();
  endtask

  task automatic test_lowered_levels();
    int unsigned bank = 5;
    int unsigned row_a = 1000;
    int unsigned row_b = 2000;
    int unsigned waited;
    bit held_after_first;
    phase_begin("lowered_levels");
    fresh_start(6);
    set_levels(RAA_STACK_LIMIT, RAA_STACK_LIMIT, 32, 16, 100, 60, 1);
    foreach (standin[c]) begin
      if (c == 0) standin[c].act_percent = 0;
      else plant(DOUBLE_SIDED, 2, 20);
    end
    standin[0].serve_blocked[bank] = 1'b1;

    // Row A past T, its request left waiting, then row B further
    hammer_rows_directed(0, bank, row_a, 120);
    run_cycles(5);
    check(model.out_req[0][bank].kind == RFM_REQ_DRFM && model.out_req[0][bank].row == row_a,
          "setup", "lowered_levels: no DRFM request for row A");
    hammer_rows_directed(0, bank, row_b, 140);
    run_cycles(5);

    // T + S falls below both rows. The request still names A, so A goes
    // first, and the bank must stay held for B.
    write_reg(RFM_TRACK_THRESHOLD, 60);
    waited = 0;
    while (standin[0].served_drfm == 0 && waited < 200) begin
      cycle();
      waited++;
    end
    run_cycles(3);
    held_after_first = model.out_hold[0][bank];
    if (held_after_first) cover_count[COV_SECOND_ROW_HELD]++;
    check(held_after_first, "setup", "lowered_levels: bank released after the first of two DRFMs");
    run_cycles(100);
    check(!model.out_hold[0][bank] && standin[0].served_drfm >= 2, "setup",
          "lowered_levels: bank still held after both DRFMs");

    // RAA_MMT below a count: held until RFMs bring the count below it
    bank = 6;
    hammer_rows_directed(0, bank, 3000 + $urandom_range(100, 0), 100);
    write_reg(RFM_RAA_IMT, 40);
    write_reg(RFM_RAA_MMT, 60);
    run_cycles(3);
    if (model.out_hold[0][bank]) cover_count[COV_MMT_LOWERED_HELD]++;
    check(model.out_hold[0][bank], "setup", "lowered_levels: RAA_MMT below the count holds nothing");
    run_cycles(200);
    check(!model.out_hold[0][bank] && model.raa[0][bank] < 60, "setup",
          "lowered_levels: bank still held after RFMs");
    standin[0].serve_blocked[5] = 1'b0;
    standin[0].act_percent = 70;
    plant(SINGLE_SIDED, 2, 30);
    run_cycles(3000);
    phase_end();
  endtask

  // ==========================================================================
  // Enable and disable under traffic
  // ==========================================================================

  // With ENABLE clear the RAA requests and hold go on, and the stand-ins
  // have only hold_o to keep the stack's count legal
  task automatic test_enable_toggle(longint unsigned length);
    longint unsigned held_before;
    longint unsigned served_before;
    longint unsigned withdrawn_before;
    phase_begin("enable_toggle");
    fresh_start(5);
    set_levels(32, 96, 16, 32, 40, 4, 1);
    set_refresh(0, 50);
    plant(DOUBLE_SIDED, 2, 30);
    foreach (standin[c]) standin[c].act_percent = 85;
    apb_random_percent = 10;
    held_before      = model.cov_hold_disabled;
    served_before    = cover_count[COV_RFM_SERVED_DISABLED];
    withdrawn_before = model.cov_drfm_withdrawn;
    for (longint unsigned i = 0; i < length; i += 600) begin
      write_reg(RFM_CTRL, model.enable ? 0 : 1);
      run_cycles($urandom_range(900, 300));
    end
    if (!model.enable) write_reg(RFM_CTRL, 1);
    run_cycles(500);
    check(model.cov_hold_disabled > held_before, "setup", "enable_toggle: no hold with ENABLE clear");
    check(cover_count[COV_RFM_SERVED_DISABLED] > served_before, "setup",
          "enable_toggle: no RFM request served with ENABLE clear");
    check(model.cov_drfm_withdrawn > withdrawn_before, "setup",
          "enable_toggle: no DRFM request withdrawn by a disable");
    phase_end();
  endtask

  // ==========================================================================
  // Window restart by a TRACK_WINDOW write under traffic
  // ==========================================================================

  // A write with its setup phase in the next cycle. The caller has emptied
  // the APB queue, so the cycles of the transfer are known.
  task automatic write_now(logic [11:0] offset, logic [31:0] data);
    int unsigned saved = apb_go_percent;
    int unsigned tag;
    apb_go_percent = 100;
    tag = apb_push(1'b1, offset, data);
    apb_wait(tag);
    apb_go_percent = saved;
  endtask

  task automatic test_window_restart(longint unsigned length);
    longint unsigned restarts_before;
    phase_begin("window_restart");
    fresh_start(3);
    set_levels(40, 120, 16, 48, 30, 6, 1);
    set_refresh(0, 20);
    plant(DOUBLE_SIDED, 2, 20);
    plant(MANY_SIDED, 1, 20);
    foreach (standin[c]) standin[c].act_percent = 90;
    restarts_before = model.cov_restarts_loaded;
    for (longint unsigned i = 0; i < length; i += 1000) begin
      int unsigned log2 = $urandom_range(4, 1);
      run_cycles($urandom_range(1200, 600));
      while (apb_phase != 0 || apb_queue.size() > 0) cycle();
      write_reg(RFM_CTRL, 0);
      run_cycles($urandom_range(10, 0));
      while (apb_phase != 0 || apb_queue.size() > 0) cycle();

      // Setup, access, then the restart cycle. A refresh lands in the
      // restart cycle on half the channels and counts in the new window.
      foreach (forced[c]) begin
        forced[c].push_back(rfm_standin::command(ROW_PREA, 0, 0));
        forced[c].push_back('0);
        if (c % 2 == 0) forced[c].push_back(rfm_standin::command(ROW_REFAB, 0, 0));
      end
      write_now(RFM_TRACK_WINDOW, log2);
      cycle();
      check(model.restart_now, "setup", "window_restart: the write did not restart the windows");
      write_reg(RFM_CTRL, 1);
    end
    run_cycles(500);
    check(model.cov_restarts_loaded > restarts_before, "setup",
          "window_restart: no loaded table cleared by a restart");
    phase_end();
  endtask

  // ==========================================================================
  // A held bank shows no request in the cycle after a DRFM
  // ==========================================================================

  // A DRFM request is left waiting while a second row takes the count to
  // RAA_MMT. The held bank's DRFM then leaves the RFM for the next cycle.
  task automatic test_drfm_none();
    int unsigned bank = 11;
    int unsigned row = 4321;
    longint unsigned seen_before;
    phase_begin("drfm_none");
    fresh_start(13);
    standin[0].act_percent = 0;
    set_levels(40, 40, 32, 64, 8, 200, 1);
    plant(DOUBLE_SIDED, 1, 30);
    standin[0].serve_blocked[bank] = 1'b1;
    for (int round = 0; round < 3; round++) begin
      seen_before = model.cov_held_none_after_drfm;
      hammer_rows_directed(0, bank, row + round, 8);
      run_cycles(3);
      check(model.out_req[0][bank].kind == RFM_REQ_DRFM && model.out_req[0][bank].row == row + round,
            "setup", "drfm_none: no DRFM request for the row");
      // Exactly up to RAA_MMT, as the forced ACTs do not look at hold_o
      hammer_rows_directed(0, bank, row + 100 + round, model.mmt - model.raa[0][bank]);
      run_cycles(40);
      check(model.cov_held_none_after_drfm > seen_before, "setup",
            "drfm_none: the held bank's DRFM was not followed by a cycle without a request");
      check(!model.out_hold[0][bank], "setup", "drfm_none: bank still held");

      // The second row's request is served before the next round
      standin[0].serve_blocked[bank] = 1'b0;
      run_cycles(200);
      standin[0].serve_blocked[bank] = 1'b1;
    end
    standin[0].serve_blocked[bank] = 1'b0;
    standin[0].act_percent = 70;
    run_cycles(1000);
    phase_end();
  endtask

  // ==========================================================================
  // Reset in mid-traffic
  // ==========================================================================

  task automatic test_reset_mid_traffic(longint unsigned length);
    logic [11:0] early[$] = '{RFM_STATUS, RFM_RAA_COUNT, RFM_HOLD};
    phase_begin("reset_mid_traffic");
    fresh_start(5);
    set_levels(48, 150, 16, 40, 50, 6, 1);
    set_refresh(0, 40);
    plant(DOUBLE_SIDED, 2, 30);
    foreach (standin[c]) standin[c].act_percent = 90;
    apb_random_percent = 10;
    for (int i = 0; i < 3; i++) begin
      run_cycles(length);
      reset_unit($urandom_range(4, 1), early);
      // The page keeps its reference settings, and the stand-ins keep
      // hammering once their RFMs are out
      set_refresh(0, 40);
    end
    run_cycles(length);
    phase_end();
  endtask

  // ==========================================================================
  // Tenant counts, snapshots, DRFM limits
  // ==========================================================================

  longint unsigned interval_acts[NUM_TEN];
  longint unsigned interval_rfms[NUM_TEN];
  longint unsigned interval_drfms[NUM_TEN];

  task automatic read_snapshot(output longint unsigned acts[NUM_TEN],
                               output longint unsigned rfms[NUM_TEN],
                               output longint unsigned drfms[NUM_TEN]);
    logic [31:0] data;
    for (int i = 0; i < NUM_TEN; i++) begin
      read_reg(12'h100 + 16 * i, data);
      acts[i] = data;
      read_reg(12'h104 + 16 * i, data);
      rfms[i] = data;
      read_reg(12'h108 + 16 * i, data);
      drfms[i] = data;
    end
  endtask

  task automatic test_counters(longint unsigned length);
    longint unsigned acts[NUM_TEN], rfms[NUM_TEN], drfms[NUM_TEN];
    longint unsigned sum_acts[NUM_TEN];
    longint unsigned base_acts[NUM_TEN];
    longint unsigned total_rfms = 0;
    longint unsigned total_drfms = 0;
    phase_begin("tenant_counts");
    fresh_start(4);
    set_levels(24, 80, 16, 32, 20, 4, 1);
    set_refresh(0, 30);
    plant(DOUBLE_SIDED, 3, 40);
    foreach (standin[c]) standin[c].act_percent = 95;
    write_reg(RFM_DRFM_LIMIT + 4 * 2, 3);
    write_reg(RFM_DRFM_LIMIT + 4 * 5, 0);
    write_reg(RFM_DRFM_LIMIT + 4 * 7, 40);
    write_reg(RFM_IRQ_ENABLE, 7);

    // The intervals between clearing snapshots must add up to the ACTs that
    // the stand-ins issued from the access phase of the first one
    write_reg(RFM_CNT_CTRL, 3);
    foreach (sum_acts[t]) begin
      sum_acts[t]  = 0;
      base_acts[t] = acts_at_clear[t];
    end
    for (longint unsigned i = 0; i < length; i += 400) begin
      int unsigned kind = $urandom_range(5, 0);
      run_cycles($urandom_range(400, 100));
      if (kind <= 2) begin
        write_reg(RFM_CNT_CTRL, 3);
        read_snapshot(acts, rfms, drfms);
        foreach (acts[t]) begin
          sum_acts[t] += acts[t];
          total_rfms += rfms[t];
          total_drfms += drfms[t];
        end
      end else if (kind == 3) begin
        write_reg(RFM_CNT_CTRL, 1);
        read_snapshot(acts, rfms, drfms);
      end else if (kind == 4) begin
        write_reg(RFM_CNT_CTRL, 2);
        write_reg(RFM_TENANT_STATUS, $urandom);
        write_reg(RFM_IRQ_STATUS, 1);
      end else begin
        logic [31:0] data;
        read_reg(RFM_TENANT_STATUS, data);
        read_reg(RFM_IRQ_STATUS, data);
        write_reg(RFM_DRFM_LIMIT + 4 * $urandom_range(7, 0), $urandom_range(20, 0));
      end
    end
    write_reg(RFM_CNT_CTRL, 3);
    read_snapshot(acts, rfms, drfms);
    foreach (acts[t]) begin
      sum_acts[t] += acts[t];
      total_rfms += rfms[t];
      total_drfms += drfms[t];
      check(sum_acts[t] == acts_at_clear[t] - base_acts[t], "ACTS", $sformatf(
            "tenant %0d: the snapshots add up to %0d ACTs, the stand-ins issued %0d", t,
            sum_acts[t], acts_at_clear[t] - base_acts[t]));
    end
    $display("tenant_counts: %0d RFM and %0d DRFM triggers over the intervals", total_rfms,
             total_drfms);
    check(total_drfms > 0 && total_rfms > 0, "setup", "tenant_counts: no triggers counted");
    phase_end();
  endtask

  // ==========================================================================
  // TRACK_THRESHOLD of 1: every row that enters the table is a trigger
  // ==========================================================================

  task automatic test_threshold_one();
    longint unsigned acts[NUM_TEN], rfms[NUM_TEN], drfms[NUM_TEN];
    longint unsigned takeovers_before = model.cov_takeover_triggers;
    phase_begin("threshold_one");
    fresh_start(13);
    standin[0].act_percent = 0;
    set_levels(64, 192, 32, 64, 1, 4, 1);
    plant(DOUBLE_SIDED, 1, 30);
    write_reg(RFM_CNT_CTRL, 3);

    // Eight rows fill the table of bank 3 and four more take entries over
    for (int i = 0; i < NUM_ENTRIES + 4; i++) begin
      stk_rfm_obs_t act = rfm_standin::command(ROW_ACT, 3, 600 + 5 * i);
      act.tenant = stk_tenant_t'(i % NUM_TEN);
      forced[0].push_back(act);
      repeat (3) forced[0].push_back('0);
    end
    while (forced[0].size() > 0) cycle();
    run_cycles(200);
    write_reg(RFM_CNT_CTRL, 3);
    read_snapshot(acts, rfms, drfms);
    check(model.cov_takeover_triggers > takeovers_before, "setup", "threshold_one: no trigger of a row taking over an entry");
    standin[0].act_percent = 70;
    run_cycles(2000);
    phase_end();
  endtask

  // ==========================================================================
  // Forwarding: table commands to one bank in consecutive cycles
  // ==========================================================================

  task automatic test_forward();
    stk_rfm_obs_t act;
    phase_begin("forward");
    fresh_start(13);
    set_levels(64, 192, 32, 64, 6, 2, 1);
    foreach (standin[c]) standin[c].act_percent = 0;

    // Unit disabled: back-to-back ACTs and DRFM then ACT
    write_reg(RFM_CTRL, 0);
    for (int c = 0; c < NUM_CH; c++) begin
      for (int i = 0; i < 12; i++) begin
        act = rfm_standin::command(ROW_ACT, 2, 500 + (i % 3));
        act.tenant = stk_tenant_t'(c);
        forced[c].push_back(act);
      end
      forced[c].push_back(rfm_standin::command(ROW_PRE, 2, 0));
      forced[c].push_back(rfm_standin::command(ROW_DRFM, 2, 500));
      forced[c].push_back(rfm_standin::command(ROW_ACT, 2, 500));
      forced[c].push_back(rfm_standin::command(ROW_ACT, 2, 501));
    end
    run_cycles(30);
    write_reg(RFM_CTRL, 1);
    run_cycles(200);

    // Enabled, the three-cycle rule broken on purpose in bank 9 of channel 1
    act = rfm_standin::command(ROW_ACT, 9, 700);
    for (int i = 0; i < 4; i++) forced[1].push_back(act);
    stack.note_spacing_break(NUM_BK + 9, now + 10);
    run_cycles(200);
    foreach (standin[c]) standin[c].act_percent = 70;
    run_cycles(500);
    phase_end();
  endtask

  // ==========================================================================
  // Saturation
  // ==========================================================================

  // Directed case: the stand-ins ignore hold_o and the requests, and
  // hammer one bank per channel back to back. A count stays below
  // RAA_STACK_LIMIT while the channel obeys the hold, so only such a channel
  // can saturate it. The stack refuses the ACTs past its limit, and counts
  // them and the ACTs past RAA_MMT as the expected result of the case.
  task automatic test_raa_saturation();
    logic [31:0] data;
    longint unsigned start = model.cov_raa_saturated;
    longint unsigned violations = stack.expected_violations;
    phase_begin("raa_saturation");
    fresh_start(13);
    write_reg(RFM_RAA_REF_DEC, 0);
    write_reg(RFM_IRQ_ENABLE, 32'h2);
    write_reg(RFM_CTRL, 0);
    foreach (standin[c]) begin
      standin[c].act_percent    = 100;
      standin[c].random_percent = 0;
      standin[c].min_spacing    = 1;
      standin[c].noise_percent  = 0;
      standin[c].ignore_hold    = 1'b1;
      standin[c].hammer(c + 1, '{42});
      stack.disobeying[c*NUM_BK+c+1] = 1'b1;
    end
    while (model.cov_raa_saturated < start + NUM_CH && now < phase_start + 80000) cycle();
    check(model.cov_raa_saturated >= start + NUM_CH, "setup", "raa_saturation: no saturated count");
    check(stack.expected_violations > violations, "setup",
          "raa_saturation: the stack saw no ACT past its limit");
    foreach (standin[c]) begin
      standin[c].act_percent = 0;
      standin[c].ignore_hold = 1'b0;
    end
    read_reg(RFM_SAT_STATUS, data);
    read_reg(RFM_IRQ_STATUS, data);
    write_reg(RFM_SAT_STATUS, 32'h0F);
    write_reg(RFM_IRQ_STATUS, 32'h2);
    read_reg(RFM_SAT_STATUS, data);
    write_reg(RFM_CTRL, 1);
    run_cycles(300);
    foreach (standin[c]) stack.disobeying[c*NUM_BK+c+1] = 1'b0;
    phase_end();
  endtask

  // 2^22 - 1 ACTs to one row of bank 0 of every channel, the tracker
  // disabled, no refresh and the longest window. The count hold stays on,
  // so the stand-ins serve each RFM request at RAA_IMT at once, and
  // RAA_RFM_DEC at its largest lets one RFM empty the count.
  task automatic test_est_saturation();
    logic [31:0] data;
    longint unsigned start = model.cov_est_saturated;
    longint unsigned rfms_before = 0;
    longint unsigned rfms_after = 0;
    phase_begin("estimate_saturation");
    fresh_start(15);
    set_levels(64, 192, 0, 65535, 65535, 255, 1);
    write_reg(RFM_CTRL, 0);
    foreach (standin[c]) begin
      standin[c].act_percent    = 100;
      standin[c].random_percent = 0;
      standin[c].min_spacing    = 1;
      standin[c].noise_percent  = 0;
      standin[c].short_delay    = 0;
      standin[c].long_percent   = 0;
      standin[c].hammer(0, '{7 + c});
      rfms_before += standin[c].served_rfm;
    end
    while (model.cov_est_saturated < start + NUM_CH && now < phase_start + 4600000) cycle();
    check(model.cov_est_saturated >= start + NUM_CH, "setup", "estimate_saturation: no saturated estimate");
    foreach (standin[c]) begin
      standin[c].act_percent = 0;
      rfms_after += standin[c].served_rfm;
    end
    check(rfms_after > rfms_before, "setup", "estimate_saturation: no RFM request served with ENABLE clear");
    run_cycles(10);
    read_reg(RFM_SAT_STATUS, data);
    read_reg(RFM_IRQ_STATUS, data);
    write_reg(RFM_IRQ_STATUS, 32'h4);
    write_reg(RFM_CTRL, 1);
    run_cycles(100);
    phase_end();
  endtask

  // ==========================================================================
  // All phases
  // ==========================================================================

  // +only=<phase> runs one group of phases, after the register phase
  function bit wanted(string name);
    string only;
    if (!$value$plusargs("only=%s", only)) return 1'b1;
    return only == name;
  endfunction

  task automatic run(bit long_run);
    longint unsigned scale = long_run ? 4 : 1;
    test_registers();
    if (wanted("refused_writes")) test_refused_writes();
    if (wanted("random")) test_random(60000 * scale);
    if (wanted("refresh")) test_refresh_rates(12000 * scale);
    if (wanted("single_sided")) test_hammer("single_sided", SINGLE_SIDED, 6, 64, 8, 1, 0, 50, 25000 * scale);
    if (wanted("double_sided")) test_hammer("double_sided", DOUBLE_SIDED, 6, 64, 8, 1, 0, 50, 25000 * scale);
    if (wanted("many_sided")) test_hammer("many_sided", MANY_SIDED, 6, 48, 4, 1, 0, 50, 30000 * scale);
    if (wanted("radius_two")) test_hammer("radius_two", RADIUS_TWO, 5, 40, 8, 2, 0, 40, 25000 * scale);
    if (wanted("eviction_loop")) test_hammer("eviction_loop", EVICTION_LOOP, 8, 40, 2, 1, 0, 200, 40000 * scale);
    if (wanted("window_clear")) test_window_clear(25000 * scale);
    if (wanted("level_writes")) test_level_writes(30000 * scale);
    if (wanted("lowered_levels")) test_lowered_levels();
    if (wanted("enable_toggle")) test_enable_toggle(20000 * scale);
    if (wanted("window_restart")) test_window_restart(15000 * scale);
    if (wanted("drfm_none")) test_drfm_none();
    if (wanted("reset_mid_traffic")) test_reset_mid_traffic(6000 * scale);
    if (wanted("tenant_counts")) test_counters(20000 * scale);
    if (wanted("threshold_one")) test_threshold_one();
    if (wanted("forward")) test_forward();
    if (wanted("raa_saturation")) test_raa_saturation();
    if (wanted("estimate_saturation")) test_est_saturation();
  endtask

endclass
