// ============================================================================
// stk_power_tb.sv
// Power-down and self-refresh entry and exit test
// ============================================================================

module stk_power_tb
  import stk_pkg::*;
  import stk_bank_tb_pkg::*;
(
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  logic                             rst_n;
  logic                             enable;
  stk_power_cfg_t                   cfg;
  stk_chan_ctrl_t                   ctrl;
  logic                             enq_valid;
  logic                             idle;
  logic                             hold;
  logic                             flush;
  logic                             self_refresh;
  stk_row_cmd_t                     power_cmd;
  stk_row_cmd_t                     tb_row;
  stk_row_cmd_t                     row_cmd;
  stk_col_cmd_t                     col_cmd;
  stk_power_state_e                 state;
  stk_timing_t                      timing;
  stk_bank_state_t                  bank_state     [NUM_BANKS];
  stk_bank_ready_t                  ready_now      [NUM_BANKS];
  stk_bank_ready_t                  ready_next     [NUM_BANKS];
  stk_chan_ready_t                  chan_now;
  stk_chan_ready_t                  chan_next;
  stk_ref_req_t                     ref_req;
  logic             [          4:0] owed;
  logic                             overrun;
  logic                             bank_hold;
  logic                             commit_req;
  logic                             commit_allow;
  logic                             commit_pending;
  stk_timing_t                      shadow;
  logic             [NUM_BANKS-1:0] bank_open;

  localparam int QUIET = 9;

  assign row_cmd = power_cmd.valid ? power_cmd : tb_row;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) bank_open[b] = bank_state[b].open;
  end

  stk_bank #(
      .CFG(STK_CFG_AXI)
  ) u_bank (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .timing_shadow_i (shadow),
      .commit_req_i    (commit_req),
      .commit_allow_i  (commit_allow),
      .commit_pending_o(commit_pending),
      .hold_o          (bank_hold),
      .timing_o        (timing),
      .row_cmd_i       (row_cmd),
      .col_cmd_i       (col_cmd),
      .bank_state_o    (bank_state),
      .ready_now_o     (ready_now),
      .ready_next_o    (ready_next),
      .chan_now_o      (chan_now),
      .chan_next_o     (chan_next)
  );

  stk_ref #(
      .CFG(STK_CFG_AXI)
  ) u_ref (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .enable_i      (enable),
      .timing_i      (timing),
      .ctrl_i        (ctrl),
      .busy_i        (!idle),
      .flush_i       (flush),
      .self_refresh_i(self_refresh),
      .bank_pending_i('0),
      .bank_open_i   (bank_open),
      .row_cmd_i     (row_cmd),
      .ref_req_o     (ref_req),
      .owed_o        (owed),
      .overrun_o     (overrun)
  );

  stk_power u_power (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .enable_i      (enable),
      .commit_i      (commit_pending),
      .cfg_i         (cfg),
      .quiet_cycles_i(6'(QUIET)),
      .enq_valid_i   (enq_valid),
      .idle_i        (idle),
      .col_valid_i   (col_cmd.valid),
      .ref_req_i     (ref_req),
      .owed_i        (owed),
      .bank_state_i  (bank_state),
      .ready_now_i   (ready_now),
      .chan_now_i    (chan_now),
      .hold_o        (hold),
      .flush_o       (flush),
      .self_refresh_o(self_refresh),
      .cmd_o         (power_cmd),
      .state_o       (state)
  );

  // As in the channel, a commit is copied with no refresh owed and outside
  // power-down
  assign commit_allow = ($signed(owed) <= 5'sd0) && (state != POWER_DOWN);

  // ---- Conversion --------------------------------------------------------------

  function automatic cmd_t from_row(stk_row_cmd_t row);
    cmd_t cmd;
    cmd.valid    = row.valid;
    cmd.bank     = int'({row.bank_group, row.bank});
    cmd.slot     = int'(row.slot);
    cmd.row      = int'(row.addr[ROW_W-1:0]);
    cmd.auto_pre = 0;
    case (row.op)
      ROW_ACT:   cmd.kind = K_ACT;
      ROW_PRE:   cmd.kind = K_PRE;
      ROW_PREA:  cmd.kind = K_PREA;
      ROW_REFAB: cmd.kind = K_REFAB;
      ROW_REFPB: cmd.kind = K_REFPB;
      ROW_MRS:   cmd.kind = K_MRS;
      ROW_PDE:   cmd.kind = K_PDE;
      ROW_PDX:   cmd.kind = K_PDX;
      ROW_SRE:   cmd.kind = K_SRE;
      default:   cmd.kind = K_SRX;
    endcase
    return cmd;
  endfunction

  function automatic cmd_t from_col(stk_col_cmd_t col);
    cmd_t cmd;
    cmd.valid    = col.valid;
    cmd.bank     = int'({col.bank_group, col.bank});
    cmd.slot     = int'(col.slot);
    cmd.row      = 0;
    cmd.auto_pre = (col.op == COL_RDA) || (col.op == COL_WRA);
    cmd.kind     = (col.op == COL_RD || col.op == COL_RDA) ? K_RD : K_WR;
    return cmd;
  endfunction

  // ---- Checks ------------------------------------------------------------------

  bank_model model;
  int        errors;
  longint    cycle;
  int        work;
  int        work_bank;
  int        pd_count;
  int        sr_count;
  int        since_col;
  bit        expect_hold;
  longint    wake_cycle;
  int        entries_pd;
  int        entries_sr;
  int        exits_pd;
  int        exits_sr;
  int        aborts;
  int        entry_refreshes;
  int        wakes_in_exit;
  int        worst_wake;
  int        self_cycles;
  bit        target_self;
  int        commit_period;
  stk_timing_t commit_set;
  int        commits;
  int        commit_wait;
  int        worst_commit;
  int        drain_refreshes;
  int        drain_preas;
  int        commit_exits;
  longint    commit_start;
  int        owed_before;
  int        entry_credits;
  int        drain_refi;
  int        seed;
  bit        request_q;
  bit        hold_q;
  bit        wake;
  bit        entry_by_request;
  bit        request_at_entry;
  longint    entry_start;
  int        entries_kept;
  int        ends_first;
  int        wake_exits;

  // ---- Random stream -----------------------------------------------------------
  // The tests of this build share one simulator stream, so this test draws
  // from its own xorshift generator. A change to its draws then leaves the
  // draws of the other tests unchanged.

  longint unsigned random_state;

  function automatic int draw(int high, int low);
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 7);
    random_state = random_state ^ (random_state << 17);
    return low + int'(random_state % longint'(high - low + 1));
  endfunction
  bit        sweep_commit;
  bit        spec_on;
  longint    spec_start;
  longint    spec_refi;
  int        spec_issued;
  int        spec_peak;
  longint    spec_slack;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR: stk_power cycle %0d: %s", cycle, message);
  endfunction

  // Scheduler stand-in: one job is an ACT and an RDA to one bank. Refresh is
  // served at once when urgent, or when idle. Nothing issues while held.
  task automatic schedule();
    bit any_open;
    tb_row   = '0;
    col_cmd  = '0;
    any_open = (bank_open != '0);
    if (hold || commit_pending) return;
    if (ref_req.valid && (ref_req.urgent || work == 0)) begin
      if (!ref_req.per_bank && any_open && chan_now.prea.ok) begin
        tb_row.valid = 1;
        tb_row.op    = ROW_PREA;
        tb_row.slot  = chan_now.prea.slot;
      end else if (!ref_req.per_bank && !any_open && chan_now.refab.ok) begin
        tb_row.valid = 1;
        tb_row.op    = ROW_REFAB;
        tb_row.slot  = chan_now.refab.slot;
      end else if (ref_req.per_bank && bank_open[ref_req.bank] &&
                   ready_now[ref_req.bank].pre.ok) begin
        tb_row.valid      = 1;
        tb_row.op         = ROW_PRE;
        tb_row.bank_group = ref_req.bank[BANK_ID_W-1:BA_W];
        tb_row.bank       = ref_req.bank[BA_W-1:0];
        tb_row.slot       = ready_now[ref_req.bank].pre.slot;
      end else if (ref_req.per_bank && !bank_open[ref_req.bank] &&
                   ready_now[ref_req.bank].refpb.ok) begin
        tb_row.valid      = 1;
        tb_row.op         = ROW_REFPB;
        tb_row.bank_group = ref_req.bank[BANK_ID_W-1:BA_W];
        tb_row.bank       = ref_req.bank[BA_W-1:0];
        tb_row.slot       = ready_now[ref_req.bank].refpb.slot;
      end
      if (ref_req.urgent) return;
    end
    if (work > 0 && !tb_row.valid) begin
      if (!bank_open[work_bank] && ready_now[work_bank].act.ok) begin
        tb_row.valid      = 1;
        tb_row.op         = ROW_ACT;
        tb_row.bank_group = BG_W'(work_bank / 4);
        tb_row.bank       = BA_W'(work_bank % 4);
        tb_row.addr       = CMD_ADDR_W'(draw(32767, 0));
        tb_row.slot       = ready_now[work_bank].act.slot;
      end
    end
    if (work > 0 && bank_open[work_bank] && ready_now[work_bank].rd.ok) begin
      col_cmd.valid      = 1;
      col_cmd.op         = COL_RDA;
      col_cmd.bank_group = BG_W'(work_bank / 4);
      col_cmd.bank       = BA_W'(work_bank % 4);
      col_cmd.slot       = ready_now[work_bank].rd.slot;
    end
  endtask

  // One cycle. A request may arrive; the model checks the commands and the
  // entry timing from its own idle count.
  task automatic step(bit request);
    bit   idle_cycle;
    bit   trigger;
    bit   was_enter;
    bit   self_at_start;
    bit   sr_auto;
    bit   exit_legal;
    cmd_t row;
    cmd_t col;

    enq_valid  = request;
    idle       = (work == 0);
    commit_req = 0;
    if (sweep_commit) begin
      shadow       = commit_set;
      commit_req   = 1;
      commit_start = cycle;
      sweep_commit = 0;
    end else if (commit_period != 0 && !commit_pending && draw(commit_period - 1, 0) == 0) begin
      shadow       = (draw(1, 0) == 0) ? STK_TIMING_REF : commit_set;
      commit_req   = 1;
      commit_start = cycle;
      commits++;
    end
    #1;
    schedule();
    #1;

    // A request in the cycle of PDE or SRE. The admission is registered in
    // the power unit, so the command must stand.
    if (request_at_entry && power_cmd.valid && power_cmd.op inside {ROW_PDE, ROW_SRE}) begin
      stk_row_op_e entry_op;
      entry_op         = power_cmd.op;
      request          = 1;
      enq_valid        = 1;
      request_at_entry = 0;
      #1;
      if (!power_cmd.valid || power_cmd.op != entry_op)
        fail("entry withdrawn by a request in its cycle");
    end

    // Hold follows the model's idle count exactly
    if (hold !== expect_hold) fail($sformatf("hold %0b, expected %0b", hold, expect_hold));
    // The device refreshes itself, so owed is held at zero from the cycle
    // after SRE
    self_at_start = (model.power == POWER_SELF);
    self_cycles   = self_at_start ? self_cycles + 1 : 0;
    if (self_cycles >= 2 && int'($signed(owed)) != 0)
      fail($sformatf("owed %0d in self-refresh", int'($signed(owed))));
    if ((state == POWER_SELF) != self_at_start || (state == POWER_DOWN) != (model.power == POWER_DOWN))
      fail("power state differs from the model");
    if (overrun) fail("refresh overrun");
    if (spec_on) check_owed();
    if (commit_pending !== model.pending) fail("commit pending differs from the model");
    was_enter = hold && state == POWER_ACTIVE;
    if (hold && !hold_q) entry_start = cycle;
    hold_q = hold;

    // The power unit sees a request from the cycle after its admission
    idle_cycle = enable && idle && !request_q && !self_at_start;
    sr_auto    = cfg.sr_enable && idle_cycle && (sr_count + 1 >= int'(cfg.sr_idle));
    // A credit that lands during entry must be refreshed before PDE or SRE
    if (was_enter && int'($signed(owed)) > owed_before && int'($signed(owed)) > 0) entry_credits++;
    owed_before = int'($signed(owed));

    // Commands on both lanes
    row = from_row(row_cmd);
    col = from_col(col_cmd);
    if (power_cmd.valid && (tb_row.valid || col_cmd.valid)) fail("power command beside another");

    // A request ends an entry in the next cycle, with no command
    if (was_enter && request_q && !cfg.sr_request) begin
      aborts++;
      if (cycle == entry_start) ends_first++;
      if (power_cmd.valid) fail("command in the cycle a request ends the entry");
    end

    // After a request, PDX or SRX issues in the first cycle the timing allows
    if (wake && (model.power == POWER_DOWN || model.power == POWER_SELF)) begin
      kind_e exit_kind;
      exit_kind  = (model.power == POWER_DOWN) ? K_PDX : K_SRX;
      exit_legal = model.state_ok(exit_kind, 0) && (model.earliest(exit_kind, 0) <= 4 * cycle + 3) &&
          !(exit_kind == K_SRX && cfg.sr_request);
      if (exit_legal && !(power_cmd.valid && row.kind == exit_kind))
        fail($sformatf("%s not issued in its first legal cycle after a request",
                       kind_name(exit_kind)));
      if (exit_legal) wake_exits++;
    end

    // The drain of a commit issues only refresh work, and only while a
    // refresh is owed, unless an entry is under way
    if (commit_pending && (row.valid || col.valid)) begin
      if (col.valid || !(row.kind inside {K_PREA, K_REFAB, K_REFPB, K_PDX}))
        fail($sformatf("%s while a commit is pending", kind_name(row.kind)));
      if (!hold && int'($signed(owed)) <= 0) fail("drain command with no refresh owed");
      if (!hold && row.kind inside {K_REFAB, K_REFPB}) drain_refreshes++;
      if (!hold && row.kind == K_PREA) drain_preas++;
      if (row.kind == K_PDX) commit_exits++;
    end
    if (commit_pending) begin
      commit_wait = int'(cycle - commit_start);
      if (commit_wait > worst_commit) worst_commit = commit_wait;
      if (commit_wait > 4000) fail("commit not applied in 4000 cycles");
    end
    if (power_cmd.valid) begin
      case (row.kind)
        K_PDE, K_SRE: begin
          if (int'($signed(owed)) > 0) fail("entry with refresh owed");
          if (since_col < QUIET)
            fail($sformatf("entry %0d cycles after a column command", since_col));
          if (request_q && !(cfg.sr_request && row.kind == K_SRE))
            fail("entry in the cycle after a request");
          if (request) entries_kept++;
          if (row.kind == K_PDE) entries_pd++;
          else entries_sr++;
        end
        K_PDX: begin
          exits_pd++;
          if (!wake && !ref_req.urgent && !cfg.sr_request && cfg.pd_enable && !commit_pending &&
              !sr_auto)
            fail("PDX with no exit condition");
        end
        K_SRX: begin
          exits_sr++;
          if (cfg.sr_request) fail("self-refresh left while requested");
          if (!wake && !entry_by_request) fail("SRX with no exit condition");
        end
        K_REFAB, K_REFPB: entry_refreshes++;
        default: ;
      endcase
      if ((row.kind == K_PDX || row.kind == K_SRX) && wake_cycle >= 0) begin
        if (int'(cycle - wake_cycle) > worst_wake) worst_wake = int'(cycle - wake_cycle);
      end
    end
    model.issue(row, col, cycle);
    if (spec_on && row.valid && row.kind == ((ctrl.ref_mode == REF_PER_BANK) ? K_REFPB : K_REFAB))
      spec_refresh();
    if (tb_row.valid && tb_row.op == ROW_ACT) work_bank = int'({tb_row.bank_group, tb_row.bank});
    if (col_cmd.valid) begin
      work--;
      work_bank = draw(15, 0);
      since_col = 0;
    end else if (since_col < 1000) begin
      since_col++;
    end
    if (model.power == POWER_ACTIVE) wake = 0;
    if (request) begin
      work++;
      if (model.power == POWER_DOWN || (model.power == POWER_SELF && !cfg.sr_request)) begin
        wake = 1;
        if (wake_cycle < 0) wake_cycle = cycle;
      end
      if (!hold && model.chan_last[K_PDX] >= 4 * (cycle - 4)) wakes_in_exit++;
    end

    // Expected hold in the next cycle
    pd_count = idle_cycle ? pd_count + 1 : 0;
    sr_count = idle_cycle ? sr_count + 1 : 0;
    if (!hold) begin
      trigger = enable && (cfg.sr_request ||
                           (cfg.sr_enable && idle_cycle && sr_count >= int'(cfg.sr_idle)) ||
                           (cfg.pd_enable && idle_cycle && pd_count >= int'(cfg.pd_idle)));
      expect_hold = trigger;
      target_self = cfg.sr_request || (cfg.sr_enable && idle_cycle && sr_count >= int'(cfg.sr_idle));
      entry_by_request = cfg.sr_request;
    end else if (was_enter && request_q && !cfg.sr_request) begin
      expect_hold = 0;
    end else if (power_cmd.valid && (row.kind == K_PDX || row.kind == K_SRX)) begin
      expect_hold = 0;
      wake_cycle  = -1;
    end else if (was_enter && !target_self && !cfg.pd_enable) begin
      expect_hold = 0;
    end

    @(posedge clk_i);
    model.end_cycle(cycle, commit_req, row.valid || col.valid, shadow, commit_allow);
    @(negedge clk_i);
    cycle++;
    enq_valid = 0;
    request_q = request;
  endtask

  task automatic run(int cycles, int request_percent_x10);
    repeat (cycles) step(draw(999, 0) < request_percent_x10);
  endtask

  // ---- Owed count of the specification -----------------------------------------
  // Credit k of the interval counts from cycle ceil(k x T_REFI / step), where
  // the step is 4 DRAM clocks a cycle in all-bank mode and 64 in per-bank
  // mode, and a refresh counts from the cycle after it issues. T_REFI must
  // not change while the count runs.

  function automatic longint credit_step();
    return (ctrl.ref_mode == REF_PER_BANK) ? longint'(SLOTS * NUM_BANKS) : longint'(SLOTS);
  endfunction

  function automatic void check_owed();
    int want;
    want = int'((cycle - spec_start) * credit_step() / spec_refi) - spec_issued;
    if (want > spec_peak) spec_peak = want;
    if (want != int'($signed(owed)))
      fail($sformatf("owed %0d, the specification counts %0d", int'($signed(owed)), want));
    if (want > int'(ctrl.ref_postpone_max) + 1)
      fail($sformatf("owed %0d passes POSTPONE_MAX + 1 = %0d", want, ctrl.ref_postpone_max + 1));
  endfunction

  // A refresh issued at POSTPONE_MAX + 1 owed records the cycles left before
  // the next credit would have passed the limit
  function automatic void spec_refresh();
    longint elapsed;
    longint next_credit;
    int     want;
    elapsed = cycle - spec_start;
    want = int'(elapsed * credit_step() / spec_refi) - spec_issued;
    if (want > int'(ctrl.ref_postpone_max)) begin
      next_credit = elapsed * credit_step() / spec_refi + 1;
      next_credit = (next_credit * spec_refi + credit_step() - 1) / credit_step();
      if (next_credit - elapsed - 1 < spec_slack) spec_slack = next_credit - elapsed - 1;
    end
    spec_issued++;
  endfunction

  // ---- Commit phase sweep ------------------------------------------------------
  // The set at the restart edge of the refresh rule is committed under
  // constant work at POSTPONE_MAX 1, once at every cycle offset of a credit
  // period before a credit. All-bank mode uses T_REFI 623 with T_XS 1,127
  // (2 x 623 = 1,127 + 103 + 16), per-bank mode the reference T_REFI with
  // T_XS 583 (8 x (583 + 103 + 16) = 5,616). The edge set is taken before the
  // interval starts, so T_REFI stays fixed while the owed count is checked.

  task automatic sweep_commits(bit per_bank);
    stk_timing_t edge_set;
    longint      period;
    longint      credit;
    longint      target;
    int          offsets;
    int          at_limit;
    int          peak;

    edge_set = STK_TIMING_REF;
    if (per_bank) begin
      edge_set.t_xs = 12'd583;
    end else begin
      edge_set.t_refi = 16'd623;
      edge_set.t_xs   = 12'd1127;
    end

    rst_n = 0;
    repeat (2) @(negedge clk_i);
    model.reset();
    enable                = 0;
    work                  = 0;
    pd_count              = 0;
    sr_count              = 0;
    expect_hold           = 0;
    since_col             = 1000;
    commit_period         = 0;
    cfg.pd_enable         = 0;
    cfg.sr_enable         = 0;
    cfg.sr_request        = 0;
    ctrl.ref_mode         = per_bank ? REF_PER_BANK : REF_ALL_BANK;
    ctrl.ref_postpone_max = 4'd1;
    ctrl.ref_pullin_max   = 4'd0;
    shadow                = STK_TIMING_REF;
    commit_set            = edge_set;
    rst_n                 = 1;

    // Edge set before the interval
    sweep_commit = 1;
    run(200, 0);
    if (commit_pending || timing != edge_set) fail("edge set not taken before the interval");

    // Constant work, so refresh issues only when urgent
    enable      = 1;
    work        = 1 << 30;
    spec_on     = 1;
    spec_start  = cycle;
    spec_refi   = longint'(edge_set.t_refi);
    spec_issued = 0;
    spec_peak   = 0;
    spec_slack  = 1 << 20;
    period      = (spec_refi + credit_step() - 1) / credit_step();
    run(int'(4 * period), 0);

    offsets  = 0;
    at_limit = 0;
    peak     = 0;
    for (longint offset = 0; offset < period; offset++) begin
      credit = (cycle + 2 * period - spec_start) * credit_step() / spec_refi + 1;
      target = spec_start + (credit * spec_refi + credit_step() - 1) / credit_step() - offset;
      while (cycle < target) step(0);
      spec_peak    = 0;
      sweep_commit = 1;
      step(0);
      if (!commit_pending) fail("sweep commit not pending");
      for (int waited = 0; commit_pending; waited++) begin
        if (waited == 4000) begin
          fail("sweep commit not applied in 4000 cycles");
          break;
        end
        step(0);
      end
      run(int'(3 * period), 0);
      offsets++;
      if (spec_peak > peak) peak = spec_peak;
      if (spec_peak > int'(ctrl.ref_postpone_max)) at_limit++;

      // A failed offset ends the sweep, so a commit that never applies
      // cannot hold the run past its cycle bound
      if (errors != 0) break;
    end

    spec_on = 0;
    work    = 0;
    run(int'(2 * period), 0);
    $display("stk_power: %s commit sweep, %0d offsets of a %0d-cycle credit period, owed up to %0d, %0d offsets at POSTPONE_MAX + 1, %0d cycles to spare at least",
             per_bank ? "per-bank" : "all-bank", offsets, period, peak, at_limit, spec_slack);
    if (at_limit == 0) fail("commit sweep did not reach POSTPONE_MAX + 1 at any offset");
  endtask

  // ---- Scenarios ---------------------------------------------------------------

  initial begin
    model                 = new();
    errors                = 0;
    done_o                = 0;
    cycle                 = 0;
    work                  = 0;
    work_bank             = 0;
    pd_count              = 0;
    sr_count              = 0;
    since_col             = 1000;
    expect_hold           = 0;
    wake_cycle            = -1;
    entries_pd            = 0;
    entries_sr            = 0;
    exits_pd              = 0;
    exits_sr              = 0;
    aborts                = 0;
    entry_refreshes       = 0;
    wakes_in_exit         = 0;
    worst_wake            = 0;
    self_cycles           = 0;
    target_self           = 0;
    commit_period         = 0;
    commit_set            = STK_TIMING_REF;
    commits               = 0;
    worst_commit          = 0;
    drain_refreshes       = 0;
    drain_preas           = 0;
    commit_exits          = 0;
    commit_start          = 0;
    commit_req            = 0;
    owed_before           = 0;
    entry_credits         = 0;
    request_q             = 0;
    hold_q                = 0;
    wake                  = 0;
    entry_by_request      = 0;
    request_at_entry      = 0;
    entry_start           = -1;
    entries_kept          = 0;
    ends_first            = 0;
    wake_exits            = 0;
    sweep_commit          = 0;
    spec_on               = 0;
    spec_start            = 0;
    spec_refi             = 1;
    spec_issued           = 0;
    spec_peak             = 0;
    spec_slack            = 0;
    if (!$value$plusargs("drain_refi=%d", drain_refi)) drain_refi = 4096;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    random_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    shadow                = STK_TIMING_REF;
    rst_n                 = 0;
    enable                = 0;
    enq_valid             = 0;
    idle                  = 1;
    tb_row                = '0;
    col_cmd               = '0;
    cfg                   = '0;
    cfg.pd_idle           = 16'd64;
    cfg.sr_idle           = 24'd65536;
    ctrl                  = '0;
    ctrl.ref_mode         = REF_ALL_BANK;
    ctrl.ref_postpone_max = 4'd4;
    ctrl.ref_pullin_max   = 4'd0;
    repeat (3) @(negedge clk_i);
    rst_n = 1;

    // Before init completes no entry starts, even with SR_REQ and PD_EN set
    // and the channel idle. The model expects no hold while enable is low.
    cfg.sr_request = 1;
    cfg.pd_enable  = 1;
    cfg.pd_idle    = 16'd2;
    run(200, 0);
    if (entries_pd != 0 || entries_sr != 0) fail("power-state entry before init completed");
    cfg.sr_request = 0;
    cfg.pd_enable  = 0;
    cfg.pd_idle    = 16'd64;
    enable         = 1;

    // Power-down after an idle time, left on requests that arrive at random,
    // some of them during entry or exit
    cfg.pd_enable = 1;
    cfg.pd_idle = 16'd24;
    run(6000, 6);
    run(3000, 40);

    // A request in the last idle cycle of the count starts an entry that it
    // ends in the first cycle. A first request wakes the channel, so that
    // the count starts again from zero.
    for (int i = 0; i < 8; i++) begin
      int wait_cycles;
      wait_cycles = 0;
      step(1);
      while (!(pd_count == int'(cfg.pd_idle) - 1 && !hold && work == 0) && wait_cycles < 2000) begin
        step(0);
        wait_cycles++;
      end
      if (wait_cycles >= 2000) fail("idle count never reached the limit");
      step(1);
      run(40, 0);
    end

    // A request in the cycle of PDE, then of SRE. The entry command stands
    // and the exit follows as soon as its timing allows.
    for (int target = 0; target < 2; target++) begin
      cfg.pd_enable = (target == 0);
      cfg.sr_enable = (target == 1);
      cfg.sr_idle   = 24'd150;
      for (int i = 0; i < 6; i++) begin
        int wait_cycles;
        step(1);
        request_at_entry = 1;
        wait_cycles      = 0;
        while (request_at_entry && wait_cycles < 4000) begin
          step(0);
          wait_cycles++;
        end
        if (request_at_entry) fail("no entry command for the request to meet");
        request_at_entry = 0;
        run(300, 0);
      end
    end
    cfg.pd_enable = 1;
    cfg.sr_enable = 0;
    cfg.sr_idle   = 24'd65536;
    run(500, 6);

    // Power-down then self-refresh after the longer idle time, left on a
    // request
    cfg.sr_enable = 1;
    cfg.sr_idle   = 24'd400;
    for (int i = 0; i < 6; i++) begin
      run(1400, 0);
      step(1);
      run(300, 10);
    end

    // Software request: entered with work queued, requests do not wake it,
    // left when the request clears
    cfg.sr_enable = 0;
    cfg.pd_enable = 0;
    run(50, 300);
    cfg.sr_request = 1;
    run(900, 4);
    cfg.sr_request = 0;
    run(600, 20);

    // Per-bank refresh owed at entry is issued by the power unit first
    rst_n = 0;
    repeat (2) @(negedge clk_i);
    model.reset();
    work                  = 0;
    pd_count              = 0;
    sr_count              = 0;
    expect_hold           = 0;
    since_col             = 1000;
    request_q             = 0;
    hold_q                = 0;
    wake                  = 0;
    ctrl.ref_mode         = REF_PER_BANK;
    ctrl.ref_postpone_max = 4'd6;
    rst_n                 = 1;
    cfg.pd_enable         = 1;
    cfg.pd_idle           = 16'd200;
    run(8000, 8);
    // A long idle spell: refresh turns urgent in power-down, and the entry
    // that follows issues the owed refreshes itself
    run(3000, 0);

    // Timing commits at random under traffic and power states, at the
    // smallest postponement limit. Every other commit takes the longest T_XS
    // that the refresh rule accepts with the reference T_REFI, 583 in
    // per-bank mode (8 x (583 + 103 + 16) = 5,616) and 4,095 in all-bank
    // mode. No refresh overrun may follow.
    for (int mode = 0; mode < 2; mode++) begin
      rst_n = 0;
      repeat (2) @(negedge clk_i);
      model.reset();
      work                  = 0;
      pd_count              = 0;
      sr_count              = 0;
      expect_hold           = 0;
      since_col             = 1000;
      request_q             = 0;
      hold_q                = 0;
      wake                  = 0;
      ctrl.ref_mode         = (mode == 0) ? REF_PER_BANK : REF_ALL_BANK;
      ctrl.ref_postpone_max = 4'd1;
      commit_set            = STK_TIMING_REF;
      commit_set.t_xs       = (mode == 0) ? 12'd583 : 12'd4095;
      shadow                = STK_TIMING_REF;
      rst_n                 = 1;
      cfg.pd_enable         = 1;
      cfg.pd_idle           = 16'd60;
      cfg.sr_enable         = 0;
      commit_period         = 300;
      run(9000, 30);
      run(3000, 3);
      cfg.pd_enable = 0;
      run(6000, 150);
      cfg.sr_enable = 1;
      cfg.sr_idle   = 24'd150;
      run(4000, 4);
      cfg.sr_enable = 0;
      commit_period = 0;
      run(1500, 0);
    end

    // A busy per-bank channel with commits of a set at the edge of the rule's
    // copy window (T_RFC_PB 232, T_REFI 16 x (232 + 8 + 16) = 4,096). Every
    // drain must end, which the 4,000-cycle commit check enforces.
    rst_n = 0;
    repeat (2) @(negedge clk_i);
    model.reset();
    work                  = 0;
    pd_count              = 0;
    sr_count              = 0;
    expect_hold           = 0;
    since_col             = 1000;
    request_q             = 0;
    hold_q                = 0;
    wake                  = 0;
    ctrl.ref_mode         = REF_PER_BANK;
    ctrl.ref_postpone_max = 4'd1;
    commit_set            = STK_TIMING_REF;
    commit_set.t_rfc_ab   = 12'd232;
    commit_set.t_rfc_pb   = 12'd232;
    commit_set.t_xs       = 12'd232;
    commit_set.t_refi     = 16'(drain_refi);
    shadow                = STK_TIMING_REF;
    rst_n                 = 1;
    cfg.pd_enable         = 0;
    cfg.sr_enable         = 0;
    commit_period         = 200;
    run(20000, 400);
    commit_period = 0;
    run(1500, 0);

    $display(
        "stk_power: %0d PDE, %0d PDX, %0d SRE, %0d SRX, %0d entries left on a request, %0d requests in the exit window, %0d refreshes before entry, longest wake %0d cycles",
        entries_pd, exits_pd, entries_sr, exits_sr, aborts, wakes_in_exit, entry_refreshes,
        worst_wake);
    if (entries_pd < 10 || exits_pd < 10 || entries_sr < 4 || exits_sr < 4)
      fail("too few power-state entries and exits");
    if (aborts == 0) fail("no request during entry");
    if (wakes_in_exit == 0) fail("no request during exit");
    if (entry_refreshes == 0) fail("no refresh issued at entry");
    $display(
        "stk_power: %0d entries ended in their first cycle, %0d PDE or SRE in the cycle of a request, %0d exits checked in their first legal cycle",
        ends_first, entries_kept, wake_exits);
    if (ends_first == 0 || entries_kept == 0 || wake_exits == 0)
      fail("a case of the registered admission was not reached");
    $display("stk_power: %0d credits landed during an entry", entry_credits);
    if (entry_credits == 0) fail("no credit landed during an entry");
    $display(
        "stk_power: %0d timing commits, %0d drain refreshes, %0d drain PREA, %0d PDX for a commit, longest commit %0d cycles",
        commits, drain_refreshes, drain_preas, commit_exits, worst_commit);
    if (commits < 50 || drain_refreshes == 0 || drain_preas == 0 || commit_exits == 0)
      fail("too few commits, drain refreshes or exits for a commit");

    // Commits at every phase of the credit at the restart edge of the rule
    sweep_commits(0);
    sweep_commits(1);

    errors_o = errors + model.violations;
    $display("stk_power: %0d errors, %0d timing violations", errors, model.violations);
    rst_n  = 0;
    done_o = 1;
  end

endmodule
