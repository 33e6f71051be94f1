// ============================================================================
// stk_tb_tests.svh
// Top-level tests, selected by +test=NAME
// ============================================================================

class stk_tb_tests;
  stk_tb_env   env;
  stk_tb_rng   rng;
  int unsigned txns;

  function new(stk_tb_env env, longint unsigned seed);
    this.env = env;
    rng = new(seed ^ 64'h7E57);
    if (!$value$plusargs("txns=%d", txns)) txns = 300;
  endfunction

  // ---- Helpers -------------------------------------------------------------------

  // A burst of full lines from a given line, tenant taken from AxUSER or
  // the port register as configured.
  function stk_tb_axi_txn make(int unsigned port, bit write, int unsigned tenant,
                               longint unsigned line, int unsigned len = 0,
                               int unsigned partial_percent = 0, bit [7:0] id = 0);
    stk_tb_axi_txn txn;
    txn = new();
    txn.port  = port;
    txn.write = write;
    txn.id    = id;
    txn.user  = 8'(tenant);
    txn.addr  = line << 6;
    txn.len   = len;
    txn.size  = 6;
    txn.burst = AXI_BURST_INCR;
    txn.plan(env.map, rng, partial_percent);
    return txn;
  endfunction

  function longint unsigned line_at(int unsigned tenant, int unsigned channel,
                                    int unsigned bank_group, int unsigned bank,
                                    int unsigned row_offset, int unsigned column);
    longint unsigned line;
    if (!env.map.encode_line(tenant, channel, bank_group, bank, row_offset, column, line)) begin
      stk_tb_log::error($sformatf(
                        "test setup: no line of tenant %0d at ch%0d bg%0d ba%0d row+%0d col %0d",
                        tenant,
                        channel,
                        bank_group,
                        bank,
                        row_offset,
                        column
                        ));
    end
    return line;
  endfunction

  task wait_done(stk_tb_axi_txn txn, int unsigned limit = 20000);
    for (int i = 0; i < int'(limit) && !txn.done; i++) @(env.clock.tick);
    if (!txn.done) stk_tb_log::error({"not completed in time: ", txn.text()});
  endtask

  task run_txn(stk_tb_axi_txn txn);
    env.axi[txn.port].push(txn);
    wait_done(txn);
  endtask

  function void expect_rresp(stk_tb_axi_txn txn, stk_resp_e expected, string what);
    if (txn.rresp.size() != txn.len + 1) begin
      stk_tb_log::error($sformatf(
                        "%s: %0d R beats seen, expected %0d", what, txn.rresp.size(), txn.len + 1));
    end
    foreach (txn.rresp[i]) begin
      if (txn.rresp[i] != expected) begin
        stk_tb_log::error(
            $sformatf(
            "%s: RRESP %s on beat %0d, expected %s", what, txn.rresp[i].name(), i, expected.name()
            ));
        break;
      end
    end
  endfunction

  task expect_counter(int unsigned channel, int unsigned which, longint expected, string what);
    bit [31:0] value;
    env.apb.read(REG_CNT + 'h10 * channel + 4 * which, value);
    if (value != expected) begin
      stk_tb_log::error($sformatf(
                        "%s: ch%0d counter 0x%03h is %0d, expected %0d",
                        what,
                        channel,
                        REG_CNT + 'h10 * channel + 4 * which,
                        value,
                        expected
                        ));
    end
  endtask

  function void set_backpressure(int unsigned ready_percent, int unsigned gap_percent);
    foreach (env.axi[p]) begin
      env.axi[p].b_ready_percent = ready_percent;
      env.axi[p].r_ready_percent = ready_percent;
      env.axi[p].aw_gap_percent  = gap_percent;
      env.axi[p].ar_gap_percent  = gap_percent;
      env.axi[p].w_gap_percent   = gap_percent;
    end
  endfunction

  task run_traffic(int unsigned count);
    foreach (env.axi[p]) env.start_traffic(p, count);
    env.drain("traffic");
  endtask

  // Writes every line of a tenant's region once with full lines, so later
  // reads of it carry known data.
  task fill(int unsigned tenant, longint unsigned first, longint unsigned count,
            int unsigned port = 0);
    stk_tb_axi_txn txn;
    for (longint unsigned line = 0; line < count; line += 16) begin
      txn = make(port, 1, tenant, env.setup.tenant[tenant].base_line + first + line, 15);
      env.axi[port].push(txn);
      while (env.axi[port].outstanding() > 16) @(env.clock.tick);
    end
    env.drain("fill");
  endtask

  // Resets the block with an APB read of ID, an AR and an AW queued, so all
  // three are presented from the first cycle after the release. The APB
  // read must complete without a wait state, and the AXI requests must wait
  // for init.
  task reset_with_first_access(int unsigned cycles, output stk_tb_axi_txn write_txn,
                               output stk_tb_axi_txn read_txn);
    stk_tb_apb_op id_read;
    fork
      env.reset(cycles, 0);
      begin
        env.clock.wait_cycles(1);
        id_read = new();
        id_read.addr = REG_ID;
        env.apb.queue.push_back(id_read);
        write_txn = make(0, 1, 0, env.setup.tenant[0].base_line + 1000);
        read_txn  = make(1, 0, 0, env.setup.tenant[0].base_line + 3);
        env.axi[0].push(write_txn);
        env.axi[1].push(read_txn);
      end
    join
    while (!id_read.done) @(env.clock.tick);
    if (id_read.rdata != ID_VALUE || id_read.slverr) begin
      stk_tb_log::error(
          $sformatf("APB read of ID in the first cycle after reset returned 0x%08h", id_read.rdata
          ));
    end
  endtask

  // ---- Dispatcher ------------------------------------------------------------------

  task run(string name);
    case (name)
      "smoke":                    smoke();
      "random":                   random_traffic();
      "random_hot":               random_hot();
      "r1_busy_channel":          r1_busy_channel();
      "r2_aw_before_w":           r2_aw_before_w();
      "r3_conflict":              r3_conflict();
      "r6_refresh_limit":         r6_refresh_limit();
      "r7_read_valid":            r7_read_valid();
      "r8_partial_poison":        r8_partial_poison();
      "r9_erasure_commit":        r9_erasure_commit();
      "r10_stream":               r10_stream();
      "erasure_errors":           erasure_errors();
      "timing_commit":            timing_commit();
      "reset_mid":                reset_mid();
      "init_fail":                init_fail();
      "map_rules":                map_rules();
      "m1_slot_order":            m1_slot_order();
      "m2_scrub_race":            m2_scrub_race();
      "m3_partial_uncorrectable": m3_partial_uncorrectable();
      "m4_b_after_admission":     m4_b_after_admission();
      "m5_rmw_then_read":         m5_rmw_then_read();
      "p1_release_compare":       p1_release_compare();
      "p2_rowhit_enqueue":        p2_rowhit_enqueue();
      "p3_pre_rowhit":            p3_pre_rowhit();
      "p4_pre_after_rda":         p4_pre_after_rda();
      "fair_share":               fair_share();
      "lc_isolation":             lc_isolation();
      "random_util":              random_util();
      "pwr_down":                 pwr_down();
      "pwr_self":                 pwr_self();
      "scrub_correct":            scrub_correct();
      "r5_elog":                  r5_elog();
      "erasure8_refused":         erasure8_refused();
      "poison_record":            poison_record();
      "poison_record_clean":      poison_record_clean();
      "poison_record_overflow":   poison_record_overflow();
      "poison_record_scrub":      poison_record_scrub();
      "v1_record_race":           v1_record_race();
      "qos_commit":               qos_commit();
      "qos_regs":                 qos_regs();
      "qos_entry_cap":            qos_entry_cap();
      "lc_throttled":             lc_throttled();
      "lc_row_bound":             lc_row_bound();
      "starve_cap_progress":      starve_cap_progress();
      "r13_counters":             r13_counters();
      "refresh_overrun":          refresh_overrun();
      "reset_apb_mid":            reset_apb_mid();
      "tenant_r_isolation":       tenant_isolation(0);
      "tenant_w_isolation":       tenant_isolation(1);
      "reset_first_cycle":        reset_first_cycle();
      "commit_urgent_refresh":    commit_urgent_refresh(1);
      "commit_urgent_refresh_all_bank": commit_urgent_refresh(0);
      "commit_urgent_copy_window": commit_urgent_refresh(1, 1);
      "commit_rule_edges":        commit_rule_edges();
      "commit_before_init":       commit_before_init();
      "self_refresh_long_xs":     self_refresh_long_xs(1);
      "self_refresh_long_xs_all_bank": self_refresh_long_xs(0);
      "self_refresh_quiet_entry": self_refresh_long_xs(1, 1);
      "tracker_hold":             tracker_hold();
      "self_refresh_hold":        self_refresh_hold();
      "pullin_zero_per_bank":     pullin_zero(1);
      "pullin_zero_all_bank":     pullin_zero(0);
      "commit_while_pending":     commit_while_pending();
      "map_settle":               map_settle();
      "init_start_repeat":        init_start_repeat();
      "id_tenant_switch":         id_tenant_switch();
      "erasure_commit_held":      erasure_commit_held();
      "window_straddle":          window_straddle();
      "write_trackers_full":      write_trackers_full();
      "apb_write_read":           apb_write_read();
      "apb_back_to_back":         apb_back_to_back();
      "apb_counter_snapshot":     apb_counter_snapshot();
      "apb_errors":               apb_errors();
      "apb_setup_value":          apb_setup_value();
      default: begin
        stk_tb_log::error({"unknown test ", name});
      end
    endcase
  endtask

  // ---- smoke -----------------------------------------------------------------------

  task smoke();
    stk_tb_axi_txn txn;
    stk_tb_axi_txn early_write;
    stk_tb_axi_txn early_read;
    longint unsigned line;
    bit [31:0] value;
    foreach (env.axi[p]) begin
      env.axi[p].aw_gap_percent = 0;
      env.axi[p].ar_gap_percent = 0;
    end
    reset_with_first_access(5, early_write, early_read);
    env.bring_up();
    wait_done(early_write);
    wait_done(early_read);
    line = env.setup.tenant[0].base_line + 5;

    txn  = make(0, 1, 0, line);
    run_txn(txn);
    txn = make(0, 0, 0, line);
    run_txn(txn);
    expect_rresp(txn, RESP_OKAY, "smoke read");

    // unwritten line, then a partial write over it
    txn = make(1, 0, 0, line + 100);
    run_txn(txn);
    expect_rresp(txn, RESP_OKAY, "smoke fresh read");
    txn = make(1, 1, 0, line + 100, 0, 100);
    run_txn(txn);
    txn = make(2, 0, 0, line + 100);
    run_txn(txn);
    expect_rresp(txn, RESP_OKAY, "smoke read after partial write");

    // outside every window
    txn = make(3, 0, 0, env.setup.tenant[0].base_line + env.setup.tenant[0].lines());
    run_txn(txn);
    expect_rresp(txn, RESP_DECERR, "smoke read outside the window");

    // unmapped register
    env.apb.read('hFF0, value, 1);
    if (value != 0) stk_tb_log::error("unmapped APB read returned data");
    env.quiesce();
  endtask

  // ---- random ----------------------------------------------------------------------

  task random_traffic();
    env.setup.port_from_user[3] = 0;
    env.setup.port_tenant[3] = 3;
    env.bring_up();
    foreach (env.traffic[p]) begin
      env.traffic[p].region_lines = 512;
      env.traffic[p].partial_percent = 20;
    end
    set_backpressure(70, 15);
    run_traffic(txns);
    env.quiesce();
    env.stats.report();
  endtask

  // ---- random_hot: every port on a few lines ---------------------------------------
  // Same-line writes from several ports, partial writes over them and reads
  // in between, so that the order rules and the RMW atomicity decide most
  // values.

  task random_hot();
    env.bring_up();
    foreach (env.traffic[p]) begin
      env.traffic[p].tenants = '{2};
      env.traffic[p].region_start = 40;
      env.traffic[p].region_lines = 24;
      env.traffic[p].partial_percent = 40;
      env.traffic[p].max_len = 3;
      env.traffic[p].outside_percent = 0;
    end
    set_backpressure(80, 20);
    run_traffic(txns);
    env.quiesce();
  endtask

  // ---- R1: one channel held busy while the same port streams to the others ---

  task r1_busy_channel();
    stk_tb_axi_txn first;
    env.setup.postpone_max = 1;
    env.bring_up();

    // ports 1 to 3 flood channel 0 with row misses
    for (int p = 1; p < 4; p++) begin
      for (int i = 0; i < int'(txns); i++) begin
        stk_tb_axi_txn txn;
        txn = make(
            p,
            rng.chance(
                50
            ),
            p,
            line_at(
                p, 0, rng.below(4), rng.below(4), rng.below(16), rng.below(16))
        );
        env.axi[p].push(txn);
      end
    end
    env.clock.wait_cycles(300);

    // port 0: oldest read on channel 0, then long bursts to channels 1 to 3
    first = make(0, 0, 0, line_at(0, 0, 1, 1, 3, 0), 3);
    env.axi[0].push(first);
    for (int i = 0; i < int'(txns); i++) begin
      env.axi[0].push(make(
                      0,
                      0,
                      0,
                      line_at(
                          0, 1 + i % 3, rng.below(4), rng.below(4), rng.below(16), 0
                      ),
                      15,
                      0,
                      8'(i % 4)
                      ));
    end
    env.drain("r1");
    if (first.t_first_r < 0) stk_tb_log::error("r1: oldest read never returned");
    stk_tb_log::info($sformatf(
                     "r1: oldest read on the busy channel returned after %0d cycles",
                     first.t_first_r - first.t_addr
                     ));
    env.quiesce();
  endtask

  // ---- R2: AW long before W, reads to the same channel in between -------------

  task r2_aw_before_w();
    stk_tb_axi_txn writes[$];
    stk_tb_axi_txn reads [$];
    env.bring_up();
    env.axi[0].hold_w = 1;
    for (int i = 0; i < 8; i++) begin
      stk_tb_axi_txn txn;
      txn = make(0, 1, 0, line_at(0, 1, i % 4, 0, i, 0), 3, (i % 2) ? 50 : 0, 8'(i));
      writes.push_back(txn);
      env.axi[0].push(txn);
    end
    for (int i = 0; i < 200 && env.axi[0].aw_queue.size() != 0; i++) @(env.clock.tick);
    if (env.axi[0].aw_queue.size() != 0) stk_tb_log::error("r2: AW not accepted without W data");

    for (int i = 0; i < 24; i++) begin
      stk_tb_axi_txn txn;
      txn = make(0, 0, 0, line_at(0, 1, i % 4, 1, i % 8, i % 16), 1, 0, 8'(32 + i % 4));
      reads.push_back(txn);
      env.axi[0].push(txn);
    end
    // the same lines as the writes, order free
    reads.push_back(make(0, 0, 0, writes[0].lines[0].line, 0, 0, 8'h40));
    env.axi[0].push(reads[$]);
    foreach (reads[i]) wait_done(reads[i], 4000);
    foreach (writes[i]) begin
      if (writes[i].done) stk_tb_log::error("r2: B before any W beat");
    end
    stk_tb_log::info("r2: reads completed while W was held");

    env.clock.wait_cycles(500);
    env.axi[0].hold_w = 0;
    foreach (writes[i]) wait_done(writes[i]);
    foreach (writes[i]) begin
      stk_tb_axi_txn txn;
      txn = make(1, 0, 0, writes[i].lines[0].line, 3);
      run_txn(txn);
      expect_rresp(txn, RESP_OKAY, "r2 read back");
    end
    env.quiesce();
  endtask

  // ---- R3: conflict-heavy traffic under the timing checker ---------------------

  task r3_conflict();
    longint unsigned row_line;
    env.setup.shared_windows(12);
    env.setup.idle_close = 2;
    env.setup.postpone_max = 1;
    env.setup.refresh_per_bank = $test$plusargs("all_bank") ? 0 : 1;
    env.bring_up();
    foreach (env.traffic[p]) begin
      env.traffic[p].region_lines = 4096;
      env.traffic[p].partial_percent = 25;
      env.traffic[p].max_len = 3;
    end
    set_backpressure(90, 20);
    run_traffic(txns);

    // Row hits that arrive around the idle-close time of their row
    for (int i = 0; i < 120; i++) begin
      stk_tb_axi_txn txn;
      row_line = line_at(1, i % 4, 2, 3, 1, rng.below(16));
      txn = make(0, rng.chance(30), 1, row_line);
      env.axi[0].push(txn);
      env.clock.wait_cycles(rng.below(env.setup.idle_close * 2 + 12));
    end
    env.drain("r3 row hits");
    env.quiesce();
    env.report_bus("r3");
  endtask

  // ---- R6: refresh at its postponement limit while one tenant floods one bank --
  // Every port sends 16-line bursts to one row of the flooded bank, so the
  // bank always holds queued hits and refresh is deferred to its limit. The
  // PHY model fails the run if the owed count passes POSTPONE_MAX + 1. The
  // run also fails if refresh never reached its limit on channel 0, or if the
  // flooding tenant completes no burst for longer than one refresh stall: a
  // row closed, refreshed and opened again, plus the read path.

  task r6_refresh_limit();
    int unsigned   cycles;
    stk_tb_axi_txn live        [$];
    longint        last_done;
    longint        worst_gap;
    longint        stall_bound;
    int unsigned   completed;
    int unsigned   owed_peak;
    env.setup.postpone_max = 1;
    env.setup.refresh_per_bank = $test$plusargs("per_bank");
    env.setup.tenant[0].channel_mask = 2'b11;
    env.setup.tenant[0].channel_value = 2'b00;
    env.setup.tenant[0].bank_mask = 4'hF;
    env.setup.tenant[0].bank_value = 4'h5;
    env.setup.tenant[0].row_base = 16384;
    env.bring_up();
    env.start_window();
    if (!$value$plusargs("periods=%d", cycles)) cycles = 4;
    cycles = cycles * env.setup.timing[T_REFI] / SLOTS;
    stall_bound = (env.setup.timing[T_WR2PRE] + env.setup.timing[T_RP] +
                   (env.setup.refresh_per_bank ? env.setup.timing[T_RFC_PB] :
                                                 env.setup.timing[T_RFC_AB]) +
                   env.setup.timing[T_RCD_RD]) / SLOTS + 256;
    foreach (env.axi[p]) begin
      env.axi[p].r_ready_percent = 100;
      env.axi[p].ar_gap_percent  = 0;
    end
    last_done = env.clock.cycle;
    worst_gap = 0;
    completed = 0;
    while (env.clock.cycle < env.init_done_cycle + cycles) begin
      foreach (env.axi[p]) begin
        if (env.axi[p].queued() < 4) begin
          live.push_back(make(
                         p, p == 3 && rng.chance(20), 0, line_at(0, 0, 1, 1, 0, 0), 15, 0, 8'(p)));
          env.axi[p].push(live[$]);
        end
      end
      @(env.clock.tick);
      for (int i = live.size() - 1; i >= 0; i--) begin
        if (live[i].done) begin
          live.delete(i);
          completed++;
          last_done = env.clock.cycle;
        end
      end
      if (env.clock.cycle - last_done > worst_gap) worst_gap = env.clock.cycle - last_done;
    end
    env.drain("r6");
    env.report_bus("r6");
    owed_peak = env.setup.refresh_per_bank ? env.phy.chan[0].owed_refpb_peak :
                                             env.phy.chan[0].owed_peak;
    stk_tb_log::info($sformatf(
                     "r6: %0d bursts of the flooding tenant, longest wait for one %0d cycles (bound %0d), ch0 peak owed %0d",
                     completed,
                     worst_gap,
                     stall_bound,
                     owed_peak
                     ));
    if (worst_gap > stall_bound)
      stk_tb_log::error($sformatf(
                        "r6: the flooding tenant completed nothing for %0d cycles", worst_gap));
    if (owed_peak < env.setup.postpone_max)
      stk_tb_log::error($sformatf(
                        "r6: ch0 owed at most %0d refreshes, the postponement limit %0d was not reached",
                        owed_peak,
                        env.setup.postpone_max
                        ));
    env.quiesce();
  endtask

  // ---- R7: the PHY drops and inserts a read-valid ------------------------------

  task r7_read_valid();
    stk_tb_axi_txn txn;
    longint unsigned lines[4];
    bit [31:0] value;
    env.bring_up();
    foreach (lines[c]) begin
      lines[c] = line_at(0, c, 0, 0, 0, 0);
      run_txn(make(0, 1, 0, lines[c], 3));
    end
    env.quiesce();

    // missing read-valid
    env.phy.chan[0].drop_next = 1;
    txn = make(0, 0, 0, lines[0]);
    run_txn(txn);
    expect_rresp(txn, RESP_SLVERR, "r7 read with missing read-valid");
    for (int i = 0; i < 4; i++) begin
      txn = make(0, 0, 0, lines[0] + i);
      run_txn(txn);
      if (i > 0) expect_rresp(txn, RESP_OKAY, "r7 read after missing read-valid");
    end
    env.apb.expect_read(REG_PHY_ERROR, 32'h01, 32'hFF, "r7 PHY_ERROR after a missing read-valid");
    env.apb.expect_read(REG_IRQ_STATUS, 1 << IRQ_PHY_ERROR, 1 << IRQ_PHY_ERROR,
                        "r7 IRQ_STATUS.PHY_ERROR");
    if (env.irq !== 1'b1) stk_tb_log::error("r7: irq_o low with PHY_ERROR enabled and set");
    expect_counter(0, 3, 1, "r7 CNT_PHY_ERROR");
    env.apb.write(REG_PHY_ERROR, 32'hFF);
    env.apb.write(REG_IRQ_STATUS, 32'h73);
    env.apb.expect_read(REG_PHY_ERROR, 32'h0, 32'hFF, "r7 PHY_ERROR after clear");
    env.clock.wait_cycles(2);
    if (env.irq !== 1'b0) stk_tb_log::error("r7: irq_o high after IRQ_STATUS was cleared");

    // read-valid with no read expected
    env.phy.chan[1].spurious_next = 1;
    env.clock.wait_cycles(20);
    env.apb.expect_read(REG_PHY_ERROR, 32'h20, 32'hFF, "r7 PHY_ERROR after a spurious read-valid");
    for (int i = 0; i < 4; i++) begin
      txn = make(0, 0, 0, lines[1] + i);
      run_txn(txn);
      expect_rresp(txn, RESP_OKAY, "r7 read after spurious read-valid");
    end

    // a drop in the middle of streaming reads; every other line keeps its data
    env.apb.write(REG_PHY_ERROR, 32'hFF);
    foreach (env.axi[p]) begin
      for (int i = 0; i < 40; i++) begin
        env.axi[p].push(make(p, 0, 0, lines[i%4] + (i / 4) % 4, 0, 0, 8'(i % 3)));
      end
    end
    env.clock.wait_cycles(20);
    env.phy.chan[2].drop_next = 1;
    env.clock.wait_cycles(10);
    env.phy.chan[3].spurious_next = 1;
    env.drain("r7 stream");
    if (env.sb.count_error_beats != env.sb.count_fault_beats) begin
      stk_tb_log::error("r7: SLVERR on a line the PHY returned intact");
    end
    if (env.sb.count_fault_beats < 2) begin
      stk_tb_log::error($sformatf(
                        "r7: %0d SLVERR beats for dropped read-valids, expected at least 2",
                        env.sb.count_fault_beats
                        ));
    end
    env.apb.expect_read(REG_PHY_ERROR, 32'h84, 32'hFF, "r7 PHY_ERROR after the stream");
    env.quiesce();
  endtask

  // ---- R8: partial write to an uncorrectable line ------------------------------

  task r8_partial_poison();
    stk_tb_axi_txn   txn;
    longint unsigned line;
    stk_tb_phys_t    phys;
    int unsigned     key;
    env.bring_up();
    line = line_at(0, 1, 2, 1, 0, 7);
    phys = env.map.decode_line(0, line);
    key  = stk_tb_key(phys.bank_group, phys.bank, phys.row, phys.column);
    run_txn(make(0, 1, 0, line));
    env.quiesce();

    env.phy.chan[1].corrupt(key, 9);
    env.sb.mark_uncorrectable(0, line);
    txn = make(0, 0, 0, line);
    run_txn(txn);
    expect_rresp(txn, RESP_SLVERR, "r8 read of the uncorrectable line");

    txn = make(0, 1, 0, line, 0, 100);
    if (txn.lines[0].mask == '1) txn.wstrb[0][0] = 0;
    txn.lines[0].mask = txn.wstrb[0];
    run_txn(txn);
    if (txn.bresp != RESP_OKAY) stk_tb_log::error("r8: partial write BRESP not OKAY");
    env.quiesce();
    if (!env.phy.chan[1].stored_poison.exists(key)) begin
      stk_tb_log::error("r8: merged line was not stored with the poison pattern");
    end
    txn = make(1, 0, 0, line);
    run_txn(txn);
    expect_rresp(txn, RESP_SLVERR, "r8 read after the partial write");
    expect_counter(1, 1, 2, "r8 CNT_UNCORRECTABLE (read and RMW read)");
    expect_counter(1, 2, 1, "r8 CNT_POISON");
    env.apb.expect_read(REG_IRQ_STATUS, (1 << IRQ_UNCORRECTABLE) | (1 << IRQ_POISON),
                        (1 << IRQ_UNCORRECTABLE) | (1 << IRQ_POISON), "r8 IRQ_STATUS");

    run_txn(make(2, 1, 0, line));
    txn = make(3, 0, 0, line);
    run_txn(txn);
    expect_rresp(txn, RESP_OKAY, "r8 read after a full write");
    env.quiesce();
  endtask

  // ---- R9: erasure commit under streaming reads with correctable errors --------

  task commit_erasure(bit [71:0] mask);
    for (int c = 0; c < 4; c++) begin
      env.apb.write(REG_ERASURE_MASK + 'h10 * c, mask[31:0]);
      env.apb.write(REG_ERASURE_MASK + 'h10 * c + 4, mask[63:32]);
      env.apb.write(REG_ERASURE_MASK + 'h10 * c + 8, {24'd0, mask[71:64]});
    end
    env.apb.write(REG_COMMIT, 32'hF0);
  endtask

  task r9_erasure_commit();
    env.bring_up();
    fill(0, 0, 1024);
    env.quiesce();
    foreach (env.phy.chan[c]) begin
      env.phy.chan[c].garbage_lanes = 72'(1) << 5;
      env.phy.chan[c].error_percent = 40;
      env.phy.chan[c].error_max = 3;
    end
    foreach (env.traffic[p]) begin
      env.traffic[p].read_percent = 100;
      env.traffic[p].tenants = '{0};
      env.traffic[p].region_lines = 1024;
      env.traffic[p].outside_percent = 0;
    end
    set_backpressure(100, 0);
    foreach (env.axi[p]) env.start_traffic(p, txns);
    env.clock.wait_cycles(400);
    commit_erasure(72'(1) << 5);
    env.clock.wait_cycles(400);
    commit_erasure(72'(1) << 5 | 72'(1) << 66);
    env.clock.wait_cycles(300);
    commit_erasure('0);
    env.drain("r9");
    env.wait_status_clear(ST_ERASURE_PEND, 200, "r9 erasure commit");
    foreach (env.phy.chan[c]) begin
      expect_counter(c, 1, 0, "r9 CNT_UNCORRECTABLE");
      expect_counter(c, 0, env.phy.chan[c].count_corrupted, "r9 CNT_CORRECTED");
    end
    if (env.sb.count_error_beats != 0) stk_tb_log::error("r9: SLVERR under correctable errors");
    env.quiesce();
  endtask

  // ---- R10: four ports streaming reads over four channels ---------------------

  task r10_stream();
    real         worst;
    int unsigned cycles;
    int unsigned burst  [4];
    if (!$value$plusargs("window=%d", cycles)) cycles = 6000;
    env.setup.refresh_per_bank = 1;
    env.bring_up();
    fill(0, 0, 4096, 0);
    env.quiesce();
    set_backpressure(100, 0);

    // Each port keeps six 64-line bursts outstanding, which is more than its
    // 128 response slots, and walks the region from its own start.
    foreach (burst[p]) burst[p] = p * 16;
    for (int n = 0; n < int'(cycles) + 1000; n++) begin
      if (n == 1000) env.start_window();
      foreach (env.axi[p]) begin
        if (env.axi[p].outstanding() < 6) begin
          env.axi[p].push(make(
                          p,
                          0,
                          0,
                          env.setup.tenant[0].base_line + (burst[p] * 64) % 4096,
                          63,
                          0,
                          8'(burst[p] % 8)
                          ));
          burst[p]++;
        end
      end
      @(env.clock.tick);
    end
    env.report_bus("r10 streaming reads");
    worst = 1.0;
    foreach (env.phy.chan[c]) if (env.bus_utilization(c) < worst) worst = env.bus_utilization(c);
    stk_tb_log::info($sformatf(
                     "r10: lowest channel data-bus utilization %.1f%% over %0d cycles, target 85%%",
                     100.0 * worst,
                     cycles
                     ));
    if (worst < 0.85) stk_tb_log::error("r10: streaming-read utilization below the 85% target");
    env.stats.report();
    env.drain("r10");
    env.quiesce();
  endtask

  // ---- Erased lanes with random symbol errors ---------------------------------

  task erasure_errors();
    bit [71:0] mask;
    env.bring_up();
    mask = 72'(1) << 3 | 72'(1) << 70;
    commit_erasure(mask);
    env.wait_status_clear(ST_ERASURE_PEND, 200, "erasure commit");
    foreach (env.phy.chan[c]) begin
      env.phy.chan[c].garbage_lanes = mask;
      env.phy.chan[c].error_percent = 30;
      env.phy.chan[c].error_max = 3;
    end
    foreach (env.traffic[p]) begin
      env.traffic[p].region_lines = 256;
      env.traffic[p].partial_percent = 30;
    end
    set_backpressure(80, 10);
    run_traffic(txns);
    env.quiesce();
    foreach (env.phy.chan[c]) begin
      expect_counter(c, 1, 0, "erasure CNT_UNCORRECTABLE");
      expect_counter(c, 0, env.phy.chan[c].count_corrupted, "erasure CNT_CORRECTED");
    end
    if (env.sb.count_error_beats != 0)
      stk_tb_log::error("erasure: SLVERR under correctable errors");

    // A mask of nine lanes is refused and the active mask stays
    env.apb.write(REG_ERASURE_MASK, 32'h0000_01FF);
    env.apb.write(REG_COMMIT, 32'h10, 1);
    env.apb.expect_read(REG_STATUS, 32'h0, 32'hFF0, "STATUS after a refused erasure commit");

    // Exactly eight erased lanes, all garbage, still decode. Every line was
    // written since reset, so POISON_CTRL.CLEAN may state the record complete.
    env.apb.write(REG_POISON_CTRL, 32'h0000_000F);
    mask = 72'hFF << 20;
    for (int c = 0; c < 4; c++) begin
      env.apb.write(REG_ERASURE_MASK + 'h10 * c, mask[31:0]);
      env.apb.write(REG_ERASURE_MASK + 'h10 * c + 4, mask[63:32]);
      env.apb.write(REG_ERASURE_MASK + 'h10 * c + 8, {24'd0, mask[71:64]});
    end
    env.apb.write(REG_COMMIT, 32'hF0);
    env.wait_status_clear(ST_ERASURE_PEND, 200, "eight-lane erasure commit");
    env.apb.expect_read(REG_STATUS, 'hF << ST_ERASURE_FULL, 'hF << ST_ERASURE_FULL,
                        "STATUS.ERASURE_FULL with eight lanes");
    env.apb.expect_read(REG_IRQ_STATUS, 1 << IRQ_ERASURE_FULL, 1 << IRQ_ERASURE_FULL,
                        "IRQ_STATUS.ERASURE_FULL");
    foreach (env.phy.chan[c]) begin
      env.phy.chan[c].garbage_lanes = mask;
      env.phy.chan[c].error_percent = 0;
    end
    foreach (env.traffic[p]) env.traffic[p].read_percent = 70;
    run_traffic(txns / 4);
    env.quiesce();
    if (env.sb.count_error_beats != 0) stk_tb_log::error("erasure: SLVERR with eight erased lanes");
  endtask

  // ---- Timing commit under traffic ---------------------------------------------

  task commit_timing(stk_tb_timing_t timing, string what);
    foreach (timing[i]) env.apb.write(REG_TIMING + 4 * i, timing[i]);
    foreach (env.phy.chan[c]) env.phy.chan[c].open_commit(timing);
    env.apb.write(REG_COMMIT, 32'h1);
    env.wait_status_clear(ST_TIMING_PENDING, 2000, what);
    foreach (env.phy.chan[c]) env.phy.chan[c].close_commit(env.status_clear_cycle);
    stk_tb_log::info({what, " applied"});
  endtask

  task timing_commit();
    stk_tb_timing_t longer;
    env.bring_up();
    foreach (env.traffic[p]) begin
      env.traffic[p].region_lines = 2048;
      env.traffic[p].max_len = 3;
    end
    set_backpressure(90, 10);
    foreach (env.axi[p]) env.start_traffic(p, txns * 3);
    env.clock.wait_cycles(1500);
    longer = TIMING_REFERENCE;
    longer[T_RC] = 100;
    longer[T_RAS] = 70;
    longer[T_RCD_RD] = 30;
    longer[T_FAW] = 40;
    longer[T_RRD_L] = 16;
    commit_timing(longer, "lengthened timing");
    env.clock.wait_cycles(2500);
    commit_timing(TIMING_REFERENCE, "reference timing");
    env.drain("timing commit");
    env.quiesce();
  endtask

  // ---- Reset in mid-traffic ------------------------------------------------------

  task reset_mid();
    stk_tb_axi_txn early_write;
    stk_tb_axi_txn early_read;
    env.bring_up();
    fill(0, 0, 256);
    env.quiesce();

    foreach (env.traffic[p]) begin
      env.traffic[p].tenants = '{1, 2, 3};
      env.traffic[p].region_lines = 512;
    end
    foreach (env.axi[p]) env.start_traffic(p, 100000);
    env.clock.wait_cycles(800 + rng.below(400));
    for (int p = 0; p < 2; p++) begin
      env.axi[p].aw_gap_percent = 0;
      env.axi[p].ar_gap_percent = 0;
      env.axi[p].w_gap_percent  = 0;
    end

    // reset with traffic in flight
    stk_tb_log::info("asserting reset with traffic in flight");
    reset_with_first_access(20, early_write, early_read);

    // reset again during training
    env.program_registers();
    env.apb.write(REG_CTRL, 32'h1);
    env.clock.wait_cycles(10);
    stk_tb_log::info("asserting reset during training");
    reset_with_first_access(5, early_write, early_read);
    env.bring_up();
    wait_done(early_write);
    wait_done(early_read);
    expect_rresp(early_read, RESP_OKAY, "read presented from the first cycle after reset");

    // data from before the reset is still there, and traffic works again
    for (int i = 0; i < 256; i += 16) begin
      stk_tb_axi_txn txn;
      txn = make(2, 0, 0, env.setup.tenant[0].base_line + i, 15);
      run_txn(txn);
      expect_rresp(txn, RESP_OKAY, "read of data written before the reset");
    end
    run_traffic(txns / 2);
    env.quiesce();
  endtask

  // ---- Map rules at the top level --------------------------------------------------

  task map_rules();
    stk_tb_axi_txn        txn;
    bit            [31:0] value;
    env.bring_up();

    // refused while a request is outstanding
    for (int i = 0; i < 8; i++)
      env.axi[0].push(make(0, 0, 0, env.setup.tenant[0].base_line + 16 * i, 15));
    while (env.axi[0].r_queue.size() == 0) @(env.clock.tick);
    env.apb.write(REG_WIN_CTRL + 'h20 * 7, 1, 1);
    env.drain("map_rules reads");
    env.quiesce();
    env.apb.write(REG_WIN_CTRL + 'h20 * 7, 1);

    // a window base not aligned to the window size
    env.apb.write(REG_WIN_BASE_LO + 'h20 * 7, 32'h40, 1);
    env.apb.expect_read(REG_WIN_BASE_LO + 'h20 * 7, env.setup.tenant[7].base_byte(), '1,
                        "WIN_BASE_LO after a refused write");

    // two tenants on the same rows of a shared cell close the ports
    env.apb.write(REG_ROW_BASE + 'h20 * 1, env.setup.tenant[0].row_base);
    env.apb.expect_read(REG_STATUS, 32'h1000, 32'h1000,
                        "STATUS.MAP_CONFLICT with overlapping rows");
    txn = make(0, 0, 0, env.setup.tenant[0].base_line + 5);
    env.axi[0].push(txn);
    env.clock.wait_cycles(200);
    if (env.axi[0].ar_queue.size() == 0)
      stk_tb_log::error("map_rules: AR accepted with MAP_CONFLICT set");
    env.apb.write(REG_ROW_BASE + 'h20 * 1, env.setup.tenant[1].row_base);
    begin
      longint fixed;
      longint seen;
      fixed = env.clock.cycle;
      for (int i = 0; i < 100; i++) begin
        env.apb.read_at(REG_STATUS, value, seen);
        if (!value[ST_MAP_CONFLICT]) break;
      end
      // The specification gives no latency for STATUS, so the bound is loose
      // and the measured lag is printed.
      stk_tb_log::info(
          $sformatf("map_rules: MAP_CONFLICT seen clear %0d cycles after the fix", seen - fixed));
      if (value[ST_MAP_CONFLICT] || seen - fixed > 16) begin
        stk_tb_log::error(
            $sformatf(
            "map_rules: MAP_CONFLICT cleared %0d cycles after the overlap was removed", seen - fixed
            ));
      end
    end
    wait_done(txn);
    expect_rresp(txn, RESP_OKAY, "map_rules read after the conflict cleared");
    env.quiesce();
  endtask

  // ---- Training failure and time-out ----------------------------------------------

  task init_fail();
    stk_tb_axi_txn txn;
    bit [31:0] value;
    env.phy.fail_training = 1;
    env.program_registers();
    env.start_init(1);
    env.apb.expect_read(REG_STATUS, 1 << ST_INIT_FAIL, INIT_BITS, "STATUS after training error");
    env.apb.expect_read(REG_IRQ_STATUS, 1 << IRQ_INIT_FAIL, 1 << IRQ_INIT_FAIL,
                        "IRQ_STATUS.INIT_FAIL");
    if (env.irq !== 1'b1) stk_tb_log::error("init_fail: irq_o low after training error");
    txn = make(0, 0, 0, env.setup.tenant[0].base_line);
    env.axi[0].push(txn);
    env.clock.wait_cycles(200);
    if (env.axi[0].ar_queue.size() == 0)
      stk_tb_log::error("init_fail: AR accepted after INIT_FAIL");

    // time-out: the PHY never answers
    env.reset(5);
    env.phy.fail_training   = 0;
    env.phy.hang_training   = 1;
    env.setup.train_timeout = 300;
    env.program_registers();
    env.start_init(1);
    env.apb.expect_read(REG_STATUS, 1 << ST_INIT_FAIL, INIT_BITS, "STATUS after training time-out");
    env.phy.hang_training = 0;

    // a good bring-up still follows
    env.reset(5);
    env.setup.train_timeout = 2000;
    env.bring_up();
    txn = make(0, 0, 0, env.setup.tenant[0].base_line);
    run_txn(txn);
    env.quiesce();
  endtask

  // ---- Test groups -------------------------------------------------------------------

  `include "stk_tb_tests_apb.svh"
  `include "stk_tb_tests_order.svh"
  `include "stk_tb_tests_perf.svh"
  `include "stk_tb_tests_power.svh"
  `include "stk_tb_tests_scrub.svh"
  `include "stk_tb_tests_race.svh"
  `include "stk_tb_tests_qos.svh"
  `include "stk_tb_tests_refresh.svh"
  `include "stk_tb_tests_refresh_rule.svh"
  `include "stk_tb_tests_review.svh"
  `include "stk_tb_tests_rules.svh"
  `include "stk_tb_tests_write.svh"
endclass
