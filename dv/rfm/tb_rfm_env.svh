// ============================================================================
// tb_rfm_env.svh
// Cycle engine, APB driver, output checks and coverage
// ============================================================================

typedef struct packed {
  logic        write;
  logic [15:0] addr;
  logic [31:0] data;
  int unsigned tag;
} apb_op_t;

typedef enum int {
  COV_RFM_SHOWN,
  COV_DRFM_SHOWN,
  COV_RFM_SERVED,
  COV_DRFM_SERVED,
  COV_HOLD_COUNT,
  COV_HOLD_TABLE,
  COV_CLEAR,
  COV_EVICTION,
  COV_FORWARD,
  COV_RAA_SATURATED,
  COV_EST_SATURATED,
  COV_TENANT_IRQ,
  COV_SECOND_ROW_HELD,
  COV_MMT_LOWERED_HELD,
  COV_EARLY_APB,
  COV_SNAPSHOT_EVENTS,
  COV_POST_RESET_RFM,
  COV_WINDOW_RESTART,
  COV_DRFM_WITHDRAWN,
  COV_HOLD_DISABLED,
  COV_RFM_SERVED_DISABLED,
  COV_HELD_NONE_AFTER_DRFM,
  COV_TAKEOVER_TRIGGER
} cover_e;

localparam int unsigned COVERS = 23;

class rfm_env;
  virtual tb_rfm_if vif;
  rfm_model         model;
  rfm_stack         stack;
  rfm_standin       standin       [NUM_CH];

  longint           now;
  int unsigned      errors;
  longint unsigned  checks;
  bit               resetting;
  bit               fresh_cycle;

  // ---- Phases -------------------------------------------------------------------

  string            phase;
  int unsigned      phase_errors;
  int unsigned      phase_stack_errors;
  longint           phase_start;
  string            known_fail    [$];
  string            summary       [$];
  int unsigned      counted_errors;
  int unsigned      fail_kinds    [string];
  int unsigned      phase_kinds   [string];

  // ---- Directed commands, issued in place of the stand-in's -------------------------

  stk_rfm_obs_t     forced        [NUM_CH] [$];

  // ---- APB driver -----------------------------------------------------------------

  apb_op_t          apb_queue     [$];
  apb_op_t          apb_current;
  int unsigned      apb_phase;
  int unsigned      apb_next_tag;
  logic [31:0]      apb_result    [int unsigned];
  bit               apb_error     [int unsigned];
  int unsigned      apb_go_percent;
  int unsigned      apb_random_percent;

  // ---- Coverage ---------------------------------------------------------------------

  longint unsigned  cover_count   [COVERS];
  int               trace_channel;
  int               trace_bank;
  longint unsigned  acts_issued   [NUM_TEN];
  longint unsigned  acts_at_clear [NUM_TEN];
  stk_rfm_req_t     last_out      [NUM_CH] [NUM_BK];

  function new(virtual tb_rfm_if vif);
    string list;
    this.vif = vif;
    model    = new();
    stack    = new();
    foreach (standin[c]) standin[c] = new(c, stack);

    // Self-checks of the stack model. Stand-ins that ignore hold_o must
    // break the stack's RAA rule, and stand-ins that ignore the table's
    // requests and hold must break the row and victim bounds.
    if ($test$plusargs("ignore_hold")) foreach (standin[c]) standin[c].ignore_hold = 1'b1;
    if ($test$plusargs("ignore_table")) foreach (standin[c]) standin[c].ignore_table = 1'b1;
    foreach (cover_count[i]) cover_count[i] = 0;
    foreach (acts_issued[t]) begin
      acts_issued[t]   = 0;
      acts_at_clear[t] = 0;
    end
    foreach (last_out[c, b]) last_out[c][b] = '0;
    foreach (last_obs[c]) last_obs[c] = '0;
    raa_saturations = 0;
    est_saturations = 0;
    now                = 0;
    errors             = 0;
    checks             = 0;
    counted_errors     = 0;
    resetting          = 1'b1;
    fresh_cycle        = 1'b0;
    apb_phase          = 0;
    apb_next_tag       = 1;
    apb_go_percent     = 60;
    apb_random_percent = 0;
    phase              = "start";
    trace_channel      = -1;
    trace_bank         = -1;
    if ($value$plusargs("trace_channel=%d", trace_channel)) void'($value$plusargs("trace_bank=%d", trace_bank));
    phase_errors       = 0;
    if ($value$plusargs("known_fail=%s", list)) begin
      string item = "";
      for (int i = 0; i <= list.len(); i++) begin
        if (i == list.len() || list[i] == ",") begin
          if (item.len() > 0) known_fail.push_back(item);
          item = "";
        end else begin
          item = {item, string'(list[i])};
        end
      end
    end
  endfunction

  // ---- Failures -----------------------------------------------------------------------

  function void fail(string kind, string message);
    errors++;
    phase_errors++;
    if (!fail_kinds.exists(kind)) fail_kinds[kind] = 0;
    if (!phase_kinds.exists(kind)) phase_kinds[kind] = 0;
    fail_kinds[kind]++;
    phase_kinds[kind]++;
    if (phase_errors <= 6) $display("FAIL: [%s] cycle %0d: %s", phase, now, message);
  endfunction

  function void check(bit condition, string kind, string message);
    checks++;
    if (!condition) fail(kind, message);
  endfunction

  // A known failure names a phase, or a phase and an output as
  // <phase>:<output>. A phase is an expected failure when every output that
  // failed in it is known.
  function bit is_known_fail(string name);
    foreach (known_fail[i]) if (known_fail[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  function bit phase_listed();
    foreach (known_fail[i]) begin
      if (known_fail[i] == phase) return 1'b1;
      if (known_fail[i].len() > phase.len() && known_fail[i].substr(0, phase.len()) == {phase, ":"}) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function bit failures_known(int unsigned bound_errors);
    if (is_known_fail(phase)) return 1'b1;
    if (bound_errors > 0 && !is_known_fail({phase, ":bound"})) return 1'b0;
    foreach (phase_kinds[kind]) if (!is_known_fail({phase, ":", kind})) return 1'b0;
    return 1'b1;
  endfunction

  function void phase_begin(string name);
    phase              = name;
    phase_errors       = 0;
    phase_kinds.delete();
    phase_stack_errors = stack.errors;
    phase_start        = now;
    $display("phase %s: start at cycle %0d", name, now);
  endfunction

  function void phase_end();
    int unsigned bound_errors = stack.errors - phase_stack_errors;
    int unsigned total = phase_errors + bound_errors;
    string verdict;
    for (int i = 0; i < stack.first_errors.size() && i < 6; i++) begin
      $display("FAIL: [%s] %s", phase, stack.first_errors[i]);
    end
    stack.first_errors.delete();
    if (total == 0) begin
      verdict = phase_listed() ? "XPASS" : "pass";
      if (phase_listed()) counted_errors++;
    end else begin
      verdict = failures_known(bound_errors) ? "XFAIL" : "FAIL";
      if (verdict == "FAIL") counted_errors += total;
    end
    // A failed phase leaves the stack's records suspect, so victims are
    // checked again only after their next refresh
    if (total > 0) stack.global_taint = now;
    $display("phase %s: %s, %0d cycles, %0d output and %0d bound failures", phase, verdict,
             now - phase_start, phase_errors, bound_errors);
    summary.push_back($sformatf("%-22s %-6s %9d cycles %6d failures", phase, verdict,
                                now - phase_start, total));
  endfunction

  // ---- APB ----------------------------------------------------------------------------

  function int unsigned apb_push(bit write, logic [11:0] offset, logic [31:0] data);
    apb_op_t op;
    op.write = write;
    op.addr  = {4'($urandom_range(15, 0)), offset};
    op.data  = data;
    op.tag   = apb_next_tag++;
    apb_queue.push_back(op);
    return op.tag;
  endfunction

  // Offsets that random reads pick from
  function logic [11:0] random_offset();
    case ($urandom_range(9, 0))
      0: return 12'h000 + 4 * $urandom_range(16, 0);
      1: return 12'h080 + 4 * $urandom_range(NUM_TEN - 1, 0);
      2: return 12'h100 + 16 * $urandom_range(NUM_TEN - 1, 0) + 4 * $urandom_range(2, 0);
      3, 4, 5: return 12'h200 + 64 * $urandom_range(NUM_CH - 1, 0) + 4 * $urandom_range(NUM_BK - 1, 0);
      6: return 12'h300 + 4 * $urandom_range(NUM_CH - 1, 0);
      7: return 12'h00C + 4 * $urandom_range(4, 0);
      8: return 12'($urandom_range(4095, 0));
      default: return 12'h00C;
    endcase
  endfunction

  function stk_apb_req_t apb_drive();
    stk_apb_req_t apb = '0;
    apb.paddr  = APB_ADDR_W'($urandom);
    apb.pwdata = $urandom;
    apb.pwrite = 1'($urandom_range(1, 0));
    apb.pstrb  = 4'($urandom_range(15, 0));
    if (resetting) return apb;
    if (apb_phase == 0) begin
      if (apb_queue.size() == 0 && apb_random_percent > 0 &&
          $urandom_range(999, 0) < apb_random_percent) begin
        void'(apb_push(1'b0, random_offset(), '0));
      end
      if (apb_queue.size() > 0 && $urandom_range(99, 0) < apb_go_percent) begin
        apb_current = apb_queue.pop_front();
        apb_phase   = 1;
      end
    end else if (apb_phase == 1) begin
      apb_phase = 2;
    end
    if (apb_phase != 0) begin
      apb.psel    = 1'b1;
      apb.penable = apb_phase == 2;
      apb.pwrite  = apb_current.write;
      apb.paddr   = apb_current.addr;
      apb.pwdata  = apb_current.data;
    end
    return apb;
  endfunction

  task automatic apb_wait(int unsigned tag);
    int unsigned waited = 0;
    while (!apb_result.exists(tag)) begin
      cycle();
      waited++;
      if (waited == 2000) begin
        fail("apb", $sformatf("APB transfer %0d did not complete in 2,000 cycles", tag));
        return;
      end
    end
  endtask

  task automatic read_reg(logic [11:0] offset, output logic [31:0] data);
    int unsigned tag = apb_push(1'b0, offset, '0);
    apb_wait(tag);
    data = apb_result.exists(tag) ? apb_result[tag] : 'x;
  endtask

  task automatic write_reg(logic [11:0] offset, logic [31:0] data);
    int unsigned tag = apb_push(1'b1, offset, data);
    apb_wait(tag);
  endtask

  // A write that the model must judge as given. The response itself is
  // checked against the model in its cycle.
  task automatic write_expect(logic [11:0] offset, logic [31:0] data, write_verdict_e expected);
    int unsigned tag = apb_push(1'b1, offset, data);
    apb_wait(tag);
    check(model.last_write_done && model.last_verdict == expected && model.last_write_addr == offset,
          "setup", $sformatf("write of %h to %h judged %s, the test expected %s", data, offset,
                             verdict_name(model.last_verdict), verdict_name(expected)));
  endtask

  // ---- Reset ----------------------------------------------------------------------------
  // rst_ni falls mid-cycle and rises at a falling edge. early_reads go out
  // with their setup phase in the first cycle after the release.

  task automatic reset_unit(int unsigned length, logic [11:0] early_reads[$]);
    #1ps;
    vif.rst_ni = 1'b0;
    resetting  = 1'b1;
    apb_phase  = 0;
    apb_queue.delete();
    model.reset();
    stack.note_unit_reset(now);
    stack.note_outputs(now, model.window_log2, model.radius);
    repeat (length) cycle();
    @(negedge vif.clk_i);
    vif.rst_ni = 1'b1;
    resetting  = 1'b0;
    model.release_reset();
    foreach (standin[c]) standin[c].owe_rfms(model.rfm_dec);
    foreach (early_reads[i]) void'(apb_push(1'b0, early_reads[i], '0));
    fresh_cycle = 1'b1;
    if (early_reads.size() > 0) begin
      int unsigned saved = apb_go_percent;
      apb_go_percent = 100;
      cycle_body();
      apb_go_percent = saved;
      cover_count[COV_EARLY_APB]++;
    end else begin
      cycle_body();
    end
    fresh_cycle = 1'b0;
  endtask

  // ---- One cycle ------------------------------------------------------------------------

  task automatic cycle();
    @(negedge vif.clk_i);
    cycle_body();
  endtask

  task automatic cycle_body();
    stk_rfm_obs_t obs       [NUM_CH];
    stk_rfm_req_t dut_req   [NUM_CH] [NUM_BK];
    bit           dut_hold  [NUM_CH] [NUM_BK];
    stk_apb_req_t apb;
    apb_expect_t  expect_rsp;
    stk_apb_rsp_t rsp;
    bit           completing;

    now++;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < NUM_BK; b++) begin
        dut_req[c][b]  = vif.req[c][b];
        dut_hold[c][b] = vif.hold[c][b];
      end
    end

    // Commands of this cycle
    for (int c = 0; c < NUM_CH; c++) begin
      obs[c] = '0;
      if (resetting || fresh_cycle) continue;
      if (forced[c].size() > 0) obs[c] = forced[c].pop_front();
      else obs[c] = standin[c].decide(now, dut_req[c], dut_hold[c]);
    end
    apb = apb_drive();
    for (int c = 0; c < NUM_CH; c++) vif.obs[c] = obs[c];
    vif.apb_req = apb;

    #1ps;

    // Outputs of this cycle against the model
    expect_rsp = model.respond(apb);
    rsp        = vif.apb_rsp;
    check_outputs(dut_req, dut_hold, apb, expect_rsp, rsp);
    completing = apb_phase == 2 && rsp.pready === 1'b1;
    if (trace_channel >= 0) trace(obs);

    if (!resetting) begin
      bit was_enabled = model.enable;
      int unsigned old_mmt = model.mmt;

      // Stack first: it judges each ACT with the counts before it
      for (int c = 0; c < NUM_CH; c++) stack_command(c, obs[c]);

      model.step(obs, apb);

      // ACTs by tenant, and their number before the access phase of a
      // clearing snapshot
      if (model.last_write_done && model.last_verdict == WRITE_OK &&
          model.last_write_addr == RFM_CNT_CTRL && apb.pwdata[1:0] == 2'b11) begin
        acts_at_clear = acts_issued;
        for (int c = 0; c < NUM_CH; c++) begin
          if (obs[c].cmd.valid && obs[c].cmd.op == ROW_ACT) begin
            cover_count[COV_SNAPSHOT_EVENTS]++;
          end
        end
      end
      if (!fresh_cycle) begin
        for (int c = 0; c < NUM_CH; c++) begin
          if (obs[c].cmd.valid && obs[c].cmd.op == ROW_ACT) acts_issued[obs[c].tenant]++;
        end
      end

      foreach (model.clear_now[c, b]) begin
        if (model.clear_now[c][b]) stack.note_clear(c * NUM_BK + b, now);
      end
      if (model.restart_now) stack.note_restart(now);
      for (int c = 0; c < NUM_CH; c++) begin
        if (!was_enabled && obs[c].cmd.valid && obs[c].cmd.op == ROW_RFM &&
            dut_req[c][model.bank_of(obs[c].cmd)].kind == RFM_REQ_RFM) begin
          cover_count[COV_RFM_SERVED_DISABLED]++;
        end
      end
      note_saturation(obs);
      stack.note_enable(now, model.enable);
      stack.note_bounds(now + 1, model.threshold, model.slack);
      if (model.mmt != old_mmt) stack.note_mmt(model.mmt);
      stack.note_outputs(now + 1, model.window_log2, model.radius);
      for (int c = 0; c < NUM_CH; c++) begin
        standin[c].issued_command(now, obs[c], dut_req[c], dut_hold[c]);
      end
      count_cover();
    end

    if (completing) begin
      apb_result[apb_current.tag] = rsp.prdata;
      apb_error[apb_current.tag]  = rsp.pslverr;
      apb_phase                   = 0;
    end
  endtask

  // One line a cycle for one bank, with +trace_channel=<c> +trace_bank=<b>
  function void trace(stk_rfm_obs_t obs[NUM_CH]);
    int unsigned c = trace_channel;
    int unsigned b = trace_bank;
    string command = "";
    if (obs[c].cmd.valid && model.bank_of(obs[c].cmd) == b) begin
      command = $sformatf("%s %0d", obs[c].cmd.op.name(), obs[c].cmd.addr[ROW_W-1:0]);
    end else if (obs[c].cmd.valid && obs[c].cmd.op inside {ROW_REFAB, ROW_PREA}) begin
      command = obs[c].cmd.op.name();
    end
    if (b >= NUM_BK) begin
      $display("trace %0d: irq_o %b | model %b IRQ_STATUS %b IRQ_ENABLE %b TENANT_STATUS %b | APB %b%b%b %h %h",
               now, vif.irq, model.irq(), model.irq_status, model.irq_enable, model.tenant_status,
               vif.apb_req.psel, vif.apb_req.penable, vif.apb_req.pwrite, vif.apb_req.paddr,
               vif.apb_req.pwdata);
      return;
    end
    $display("trace %0d: req_o %s %0d hold_o %b | model %s %0d %b | RAA %0d P %0d row %0d | %s",
             now, vif.req[c][b].kind.name(), vif.req[c][b].row, vif.hold[c][b],
             model.out_req[c][b].kind.name(), model.out_req[c][b].row, model.out_hold[c][b],
             model.raa[c][b], model.sum_prog[c][b], model.sum_row[c][b], command);
  endfunction

  function void stack_command(int unsigned c, stk_rfm_obs_t obs);
    int unsigned b = model.bank_of(obs.cmd);
    int unsigned g = c * NUM_BK + b;
    if (!obs.cmd.valid) return;
    case (obs.cmd.op)
      ROW_ACT: stack.act(g, obs.cmd.addr[ROW_W-1:0], now, model.enable, model.mmt, phase);
      ROW_REFAB: for (int k = 0; k < NUM_BK; k++) stack.refresh(c * NUM_BK + k, now, model.ref_dec, model.mmt);
      ROW_REFPB: stack.refresh(g, now, model.ref_dec, model.mmt);
      ROW_RFM: begin
        stack.rfm(g, model.rfm_dec, model.mmt);
        if (standin[c].owed[b] > 0) cover_count[COV_POST_RESET_RFM]++;

        // The last RFM owed after a reset leaves the stack's count at zero
        if (standin[c].owed[b] == 1) begin
          check(stack.raa[g] == 0, "stack", $sformatf(
                "channel %0d bank %0d: stack count %0d after the RFMs owed after a reset", c, b,
                stack.raa[g]));
        end
      end
      ROW_DRFM: stack.drfm(g, obs.cmd.addr[ROW_W-1:0], now);
      default: ;
    endcase
  endfunction

  // The bank of a saturation event: the ACT of this cycle for a count, the
  // ACT of the previous cycle for an estimate
  stk_rfm_obs_t last_obs[NUM_CH];
  longint unsigned raa_saturations;
  longint unsigned est_saturations;

  function void note_saturation(stk_rfm_obs_t obs[NUM_CH]);
    if (model.cov_raa_saturated != raa_saturations) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (obs[c].cmd.valid && obs[c].cmd.op == ROW_ACT &&
            model.raa[c][model.bank_of(obs[c].cmd)] == RAA_LIMIT) begin
          stack.note_saturation(c * NUM_BK + model.bank_of(obs[c].cmd));
        end
      end
      raa_saturations = model.cov_raa_saturated;
    end
    if (model.cov_est_saturated != est_saturations) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (last_obs[c].cmd.valid && last_obs[c].cmd.op == ROW_ACT) begin
          stack.note_saturation(c * NUM_BK + model.bank_of(last_obs[c].cmd));
        end
      end
      est_saturations = model.cov_est_saturated;
    end
    foreach (last_obs[c]) last_obs[c] = obs[c];
  endfunction

  function void check_outputs(stk_rfm_req_t dut_req[NUM_CH][NUM_BK], bit dut_hold[NUM_CH][NUM_BK],
                              stk_apb_req_t apb, apb_expect_t expect_rsp, stk_apb_rsp_t rsp);
    bit same = 1'b1;
    checks++;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < NUM_BK; b++) begin
        if (vif.req[c][b] !== model.out_req[c][b] || vif.hold[c][b] !== model.out_hold[c][b]) begin
          same = 1'b0;
          fail(vif.hold[c][b] !== model.out_hold[c][b] ? "hold_o" : "req_o", $sformatf(
               "channel %0d bank %0d: req_o %s row %0d hold_o %b, model %s row %0d hold %b (RAA %0d, P %0d row %0d, regs IMT %0d MMT %0d T %0d S %0d, enable %b)",
               c, b, vif.req[c][b].kind.name(), vif.req[c][b].row, vif.hold[c][b],
               model.out_req[c][b].kind.name(), model.out_req[c][b].row, model.out_hold[c][b],
               model.raa[c][b], model.sum_prog[c][b], model.sum_row[c][b], model.imt, model.mmt,
               model.threshold, model.slack, model.enable));
        end
      end
    end
    if (vif.irq !== model.irq()) begin
      fail("irq_o", $sformatf("irq_o %b, model %b (IRQ_STATUS %b, IRQ_ENABLE %b)", vif.irq, model.irq(),
                              model.irq_status, model.irq_enable));
    end
    if (vif.radius !== RADIUS_W'(model.radius)) begin
      fail("radius_o", $sformatf("radius_o %0d, model %0d", vif.radius, model.radius));
    end
    if (vif.window_log2 !== WINDOW_LOG2_W'(model.window_log2)) begin
      fail("window_log2_o", $sformatf("window_log2_o %0d, model %0d", vif.window_log2,
                                      model.window_log2));
    end
    if (rsp.pready !== expect_rsp.pready) begin
      fail("PREADY", $sformatf("PREADY %b, model %b (psel %b penable %b)", rsp.pready,
                               expect_rsp.pready, apb.psel, apb.penable));
    end
    if (expect_rsp.check_error && rsp.pslverr !== expect_rsp.error) begin
      fail("PSLVERR", $sformatf("PSLVERR %b, model %b (%s %h data %h, psel %b penable %b%s)",
                                rsp.pslverr, expect_rsp.error, apb.pwrite ? "write" : "read",
                                apb.paddr, apb.pwdata, apb.psel, apb.penable,
                                (apb.psel && apb.penable && apb.pwrite) ?
                                {", ", verdict_name(model.judge_write(apb.paddr[11:0], apb.pwdata))} :
                                ""));
    end
    if (expect_rsp.check_data && rsp.prdata !== expect_rsp.data) begin
      fail(apb.paddr[11:0] inside {RFM_IRQ_STATUS, RFM_TENANT_STATUS} ? "PRDATA_status" : "PRDATA", $sformatf("PRDATA %h, model %h (read of %h)", rsp.prdata, expect_rsp.data,
                               apb.paddr));
    end
  endfunction

  function void count_cover();
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < NUM_BK; b++) begin
        stk_rfm_req_t out = model.out_req[c][b];
        if (out.kind != RFM_REQ_NONE && out != last_out[c][b]) begin
          if (out.kind == RFM_REQ_RFM) cover_count[COV_RFM_SHOWN]++;
          else cover_count[COV_DRFM_SHOWN]++;
        end
        last_out[c][b] = out;
      end
    end
    if (model.irq() && model.irq_status[IRQ_TENANT_LIMIT] && model.irq_enable[IRQ_TENANT_LIMIT]) begin
      cover_count[COV_TENANT_IRQ]++;
    end
  endfunction

  task automatic run_cycles(longint unsigned length);
    repeat (length) cycle();
  endtask

  // ---- Summary ----------------------------------------------------------------------------

  function bit report_cover();
    string names[COVERS] = '{
        "RFM request shown",
        "DRFM request shown",
        "RFM request served",
        "DRFM request served",
        "hold from the count",
        "hold from the table",
        "table clear of a loaded table",
        "eviction",
        "forward (consecutive table commands)",
        "RAA saturation",
        "estimate saturation",
        "tenant limit interrupt",
        "second row of a held bank first",
        "RAA_MMT lowered below a count",
        "APB access in the first cycle after reset",
        "snapshot with events in its access cycle",
        "RFM after reset before ACTs",
        "window restart of a loaded table",
        "DRFM request withdrawn by disable",
        "hold with ENABLE clear",
        "RFM request served with ENABLE clear",
        "held bank showing none after a DRFM",
        "DRFM trigger of a row taking over an entry"
    };
    bit all = 1'b1;
    cover_count[COV_RFM_SERVED]    = 0;
    cover_count[COV_DRFM_SERVED]   = 0;
    foreach (standin[c]) begin
      cover_count[COV_RFM_SERVED] += standin[c].served_rfm;
      cover_count[COV_DRFM_SERVED] += standin[c].served_drfm;
    end
    cover_count[COV_HOLD_COUNT]    = model.cov_hold_count;
    cover_count[COV_HOLD_TABLE]    = model.cov_hold_table;
    cover_count[COV_CLEAR]         = model.cov_clears_loaded;
    cover_count[COV_EVICTION]      = model.cov_evictions;
    cover_count[COV_FORWARD]       = model.cov_forwards;
    cover_count[COV_RAA_SATURATED] = model.cov_raa_saturated;
    cover_count[COV_EST_SATURATED] = model.cov_est_saturated;
    cover_count[COV_WINDOW_RESTART] = model.cov_restarts_loaded;
    cover_count[COV_DRFM_WITHDRAWN] = model.cov_drfm_withdrawn;
    cover_count[COV_HOLD_DISABLED] = model.cov_hold_disabled;
    cover_count[COV_HELD_NONE_AFTER_DRFM] = model.cov_held_none_after_drfm;
    cover_count[COV_TAKEOVER_TRIGGER] = model.cov_takeover_triggers;
    $display("coverage:");
    for (int i = 0; i < COVERS; i++) begin
      $display("  %-42s %0d", names[i], cover_count[i]);
      if (cover_count[i] == 0) all = 1'b0;
    end
    for (int v = WRITE_UNMAPPED; v < WRITE_VERDICTS; v++) begin
      if (v == WRITE_WINDOW_ROW_BITS && !WINDOW_ROW_BITS_REACHABLE) begin
        $display("  refused write: %-29s not reachable at %0d row bits, not checked",
                 verdict_name(write_verdict_e'(v)), ROW_W);
        continue;
      end
      $display("  refused write: %-29s %0d", verdict_name(write_verdict_e'(v)), model.cov_verdict[v]);
      if (model.cov_verdict[v] == 0) all = 1'b0;
    end
    return all;
  endfunction

endclass
