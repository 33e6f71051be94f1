// ============================================================================
// stk_bank_tb.sv
// Random traffic and commit test of stk_bank
// ============================================================================

module stk_bank_tb
  import stk_pkg::*;
  import stk_bank_tb_pkg::*;
(
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  logic            rst_n;
  stk_timing_t     shadow;
  logic            commit_req;
  logic            commit_allow;
  logic            commit_pending;
  logic            hold;
  stk_timing_t     timing;
  stk_row_cmd_t    row_cmd;
  stk_col_cmd_t    col_cmd;
  stk_bank_state_t bank_state     [NUM_BANKS];
  stk_bank_ready_t ready_now      [NUM_BANKS];
  stk_bank_ready_t ready_next     [NUM_BANKS];
  stk_chan_ready_t chan_now;
  stk_chan_ready_t chan_next;

  stk_bank #(
      .CFG(STK_CFG_AXI)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .timing_shadow_i (shadow),
      .commit_req_i    (commit_req),
      .commit_allow_i  (commit_allow),
      .commit_pending_o(commit_pending),
      .hold_o          (hold),
      .timing_o        (timing),
      .row_cmd_i       (row_cmd),
      .col_cmd_i       (col_cmd),
      .bank_state_o    (bank_state),
      .ready_now_o     (ready_now),
      .ready_next_o    (ready_next),
      .chan_now_o      (chan_now),
      .chan_next_o     (chan_next)
  );

  // ---- Port conversion ---------------------------------------------------------

  function automatic void put(ref ready_t view, input kind_e kind, input int bank,
                              input stk_slot_t now_slot, input stk_slot_t next_slot);
    view.ok[kind][bank]      = now_slot.ok;
    view.slot[kind][bank]    = int'(now_slot.slot);
    view.next_ok[kind][bank] = next_slot.ok;
  endfunction

  function automatic ready_t sample ();
    ready_t view;
    foreach (view.ok[k, b]) begin
      view.ok[k][b]      = 0;
      view.slot[k][b]    = 0;
      view.next_ok[k][b] = 0;
    end
    for (int b = 0; b < BANKS; b++) begin
      put(view, K_ACT, b, ready_now[b].act, ready_next[b].act);
      put(view, K_PRE, b, ready_now[b].pre, ready_next[b].pre);
      put(view, K_RD, b, ready_now[b].rd, ready_next[b].rd);
      put(view, K_WR, b, ready_now[b].wr, ready_next[b].wr);
      put(view, K_REFPB, b, ready_now[b].refpb, ready_next[b].refpb);
    end
    put(view, K_PREA, 0, chan_now.prea, chan_next.prea);
    put(view, K_REFAB, 0, chan_now.refab, chan_next.refab);
    put(view, K_MRS, 0, chan_now.mrs, chan_next.mrs);
    put(view, K_PDE, 0, chan_now.pde, chan_next.pde);
    put(view, K_PDX, 0, chan_now.pdx, chan_next.pdx);
    put(view, K_SRE, 0, chan_now.sre, chan_next.sre);
    put(view, K_SRX, 0, chan_now.srx, chan_next.srx);
    return view;
  endfunction

  function automatic stk_row_cmd_t to_row(cmd_t cmd);
    stk_row_cmd_t out;
    out            = '0;
    out.valid      = cmd.valid;
    out.bank_group = BG_W'(cmd.bank / BANKS_PER_GROUP);
    out.bank       = BA_W'(cmd.bank % BANKS_PER_GROUP);
    out.slot       = SLOT_W'(cmd.slot);
    out.addr       = CMD_ADDR_W'(cmd.row);
    case (cmd.kind)
      K_ACT:   out.op = ROW_ACT;
      K_PRE:   out.op = ROW_PRE;
      K_PREA:  out.op = ROW_PREA;
      K_REFAB: out.op = ROW_REFAB;
      K_REFPB: out.op = ROW_REFPB;
      K_MRS:   out.op = ROW_MRS;
      K_PDE:   out.op = ROW_PDE;
      K_PDX:   out.op = ROW_PDX;
      K_SRE:   out.op = ROW_SRE;
      default: out.op = ROW_SRX;
    endcase
    if (!cmd.valid) out = '0;
    return out;
  endfunction

  function automatic stk_col_cmd_t to_col(cmd_t cmd);
    stk_col_cmd_t out;
    out            = '0;
    out.valid      = cmd.valid;
    out.bank_group = BG_W'(cmd.bank / BANKS_PER_GROUP);
    out.bank       = BA_W'(cmd.bank % BANKS_PER_GROUP);
    out.slot       = SLOT_W'(cmd.slot);
    out.column     = COL_W'($urandom_range(15, 0));
    if (cmd.kind == K_RD) out.op = cmd.auto_pre ? COL_RDA : COL_RD;
    else out.op = cmd.auto_pre ? COL_WRA : COL_WR;
    if (!cmd.valid) out = '0;
    return out;
  endfunction

  // ---- Checker self-test -------------------------------------------------------
  // Finds a command whose bank state allows it but whose timing is not yet
  // met, issues it at the latest clock still too early, and expects the
  // model to flag it.

  function automatic bit find_early(bank_model model, longint cycle, output cmd_t cmd);
    for (int k = 0; k < BANK_KINDS; k++) begin
      for (int b = 0; b < BANKS; b++) begin
        longint bound;
        if (!model.state_ok(kind_e'(k), b)) continue;
        bound = model.earliest(kind_e'(k), b);
        if (bound <= 4 * cycle) continue;
        cmd.valid    = 1;
        cmd.kind     = kind_e'(k);
        cmd.bank     = b;
        cmd.slot     = (bound > 4 * cycle + 3) ? 3 : int'(bound - 4 * cycle - 1);
        cmd.row      = 0;
        cmd.auto_pre = 0;
        return 1;
      end
    end
    return 0;
  endfunction

  // ---- Test --------------------------------------------------------------------

  initial begin
    bank_model   model;
    bank_gen     gen;
    longint      cycle;
    longint      last_issue;
    int          cycles;
    int          reset_cycle;
    int          next_commit;
    int          commit_scale;
    int          lengthened;
    int          shortened;
    int          recommits;
    int          resets;
    int          mismatches;
    bit          inject;
    bit          injected;
    bit          flagged;
    stk_timing_t committed;
    cmd_t        last_col;
    int          col_pairs    [3];
    int          col_slot0;
    int          drain_issued;
    int          refused_copies;

    model        = new();
    gen          = new();
    errors_o     = 0;
    done_o       = 0;
    cycle        = 0;
    last_issue   = 0;
    lengthened   = 0;
    shortened    = 0;
    recommits    = 0;
    resets       = 0;
    mismatches   = 0;
    commit_scale = 0;
    inject       = $test$plusargs("inject");
    injected     = 0;
    flagged      = 0;
    if (!$value$plusargs("bank_cycles=%d", cycles)) cycles = 32000;
    reset_cycle = cycles / 2 + 17;
    next_commit = 900;
    committed = timing_set::reference();
    last_col.valid = 0;
    foreach (col_pairs[r]) col_pairs[r] = 0;
    col_slot0  = 0;
    drain_issued = 0;
    refused_copies = 0;
    commit_allow = 1;

    rst_n      = 0;
    shadow     = timing_set::reference();
    commit_req = 0;
    row_cmd    = '0;
    col_cmd    = '0;
    repeat (3) @(negedge clk_i);
    rst_n = 1;

    while (cycle < longint'(cycles)) begin
      ready_t dut_view;
      cmd_t   row_pick;
      cmd_t   col_pick;
      bit     open_now [BANKS];

      // Reset in mid-traffic; the next cycle is checked as the first after it
      if (cycle == longint'(reset_cycle)) begin
        rst_n      = 0;
        row_cmd    = '0;
        col_cmd    = '0;
        commit_req = 0;
        shadow     = timing_set::reference();
        repeat (2) @(negedge clk_i);
        rst_n = 1;
        model.reset();
        committed = timing_set::reference();
        last_col.valid = 0;
        resets++;
        cycle += 2;
        last_issue = cycle;
      end

      // The channel withholds the copy at times, as it does while a refresh
      // is owed
      if ($urandom_range(63, 0) == 0) commit_allow = ($urandom_range(7, 0) != 0);

      dut_view = sample ();
      model.compare(cycle, dut_view);
      if (hold !== model.pending || commit_pending !== model.pending) begin
        model.fail($sformatf("cycle %0d: hold %0b, model pending %0b", cycle, hold, model.pending));
      end
      if (timing !== model.tm) begin
        model.fail($sformatf("cycle %0d: active timing differs from the model", cycle));
      end
      for (int b = 0; b < BANKS; b++) begin
        open_now[b] = bank_state[b].open;
        if (bank_state[b].open !== model.open[b] ||
            (model.open[b] && int'(bank_state[b].row) != model.row[b])) begin
          model.fail($sformatf("cycle %0d: bank %0d state differs from the model", cycle, b));
        end
      end

      gen.pick(dut_view, open_now, row_pick, col_pick);

      // While a commit drains, the commands of its refresh drain are ready.
      // As in the channel, they are issued only while the copy is withheld,
      // here in one such cycle of four.
      if (model.pending && row_pick.valid) begin
        if (!commit_allow && $urandom_range(3, 0) == 0) drain_issued++;
        else row_pick.valid = 0;
      end

      if (inject && cycle >= 3000) begin
        cmd_t early;
        col_pick.valid = 0;
        if (find_early(model, cycle, early)) begin
          int prior;
          prior = model.violations;
          $display("Injecting %s to bank %0d at cycle %0d slot %0d, one ERROR expected", kind_name(
                   early.kind), early.bank, cycle, early.slot);
          void'(model.check(early, cycle));
          injected = 1;
          flagged  = (model.violations != prior);
          break;
        end
      end

      // Column commands in consecutive cycles, by relation of their banks
      if (col_pick.valid && last_col.valid) begin
        col_pairs[model.relation(last_col.bank, col_pick.bank)]++;
        if (col_pick.slot == 0) col_slot0++;
      end
      last_col = col_pick;

      row_cmd  = to_row(row_pick);
      col_cmd  = to_col(col_pick);
      model.issue(row_pick, col_pick, cycle);
      if (row_pick.valid || col_pick.valid) last_issue = cycle;
      if (cycle - last_issue > 2000) begin
        model.fail($sformatf("cycle %0d: nothing issued for 2000 cycles", cycle));
        break;
      end

      // Commits under traffic, rotating through the reference set and short,
      // window-limited and long random sets. Some get a second request with
      // another shadow while the first one drains.
      commit_req = 0;
      if (!model.pending && cycle >= longint'(next_commit)) begin
        int old_weight;
        old_weight   = timing_set::weight(committed);
        commit_scale = (commit_scale + 1) % 4;
        case (commit_scale)
          0: shadow = timing_set::reference();
          1: shadow = timing_set::random_set(0);
          2: shadow = timing_set::random_set(3);
          default: shadow = timing_set::random_set($urandom_range(2, 1));
        endcase
        committed = shadow;
        if (timing_set::weight(shadow) > old_weight) lengthened++;
        else shortened++;
        commit_req  = 1;
        next_commit = int'(cycle) + $urandom_range(2200, 1200);
      end else if (model.pending && $urandom_range(199, 0) == 0) begin
        shadow     = timing_set::random_set($urandom_range(2, 0));
        committed  = shadow;
        commit_req = 1;
        recommits++;
      end
      if (model.pending && !commit_allow && !row_pick.valid && !col_pick.valid) refused_copies++;
      model.end_cycle(cycle, commit_req, row_pick.valid || col_pick.valid, shadow, commit_allow);

      @(negedge clk_i);
      cycle++;
    end
    row_cmd    = '0;
    col_cmd    = '0;
    commit_req = 0;

    // The self-test passes only when the model flagged the early command
    if (inject) begin
      if (!injected) $display("ERROR: no early command found to inject");
      else if (!flagged) $display("ERROR: early command not flagged by the model");
      errors_o = (injected && flagged) ? 0 : 1;
      done_o   = 1;
    end else begin
      // Summary and coverage
      $display(
          "stk_bank: %0d cycles, %0d commits (%0d longer, %0d shorter, %0d re-requested), %0d reset",
          cycles, model.copies, lengthened, shortened, recommits, resets);
      for (int k = 0; k < KINDS; k++) begin
        $display("stk_bank: issued %-5s %0d", kind_name(kind_e'(k)), model.issued[k]);
        if (model.issued[k] == 0) model.fail($sformatf("no %s issued", kind_name(kind_e'(k))));
      end
      $display("stk_bank: %0d auto-precharges, %0d ACTs held back by the four-activate window",
               model.auto_pre, model.faw_bound);
      $display(
          "stk_bank: pessimism: %0d ready_now and %0d ready_next views later than legal, %0d waits of 8 cycles or more",
          model.pessimistic_now, model.pessimistic_next, model.long_waits);
      $display(
          "stk_bank: %0d column streams, back-to-back column commands: %0d same bank, %0d same group, %0d other group (%0d at slot 0)",
          gen.stream_periods, col_pairs[REL_BANK], col_pairs[REL_GROUP], col_pairs[REL_OTHER],
          col_slot0);
      // The checker is exact, so any view later than the model is a fault
      if (model.pessimistic_now != 0 || model.pessimistic_next != 0)
        model.fail("readiness later than legal");
      if (gen.stream_periods == 0 || col_pairs[REL_GROUP] < 1000 || col_pairs[REL_OTHER] < 1000)
        model.fail("too few back-to-back column commands");
      if (model.auto_pre == 0) model.fail("no auto-precharge issued");
      if (model.faw_bound == 0) model.fail("no ACT held back by the four-activate window");
      $display("stk_bank: %0d drain commands while a commit was pending, %0d held cycles without the copy allowed",
               drain_issued, refused_copies);
      if (model.copies < 6 || lengthened == 0 || shortened == 0) model.fail("too few commits");
      if (drain_issued == 0 || refused_copies == 0) model.fail("no drain command or withheld copy");
      if (resets == 0) model.fail("no reset under traffic");

      errors_o = model.violations;
      done_o   = 1;
    end
  end

endmodule
