// ============================================================================
// stk_tb_tests_refresh_rule.svh
// Refresh across a timing commit, power-state exit and init
// ============================================================================

// Included in the body of stk_tb_tests. Expected outcomes come from the
// refresh rule below, written from the interface specification (section
// 8.3), and the PHY model checks the refresh interval and every spacing.

// ---- Refresh rule ----------------------------------------------------------------

// The rule holds when T_REFI reaches the smallest interval that
// refresh_rule gives
function bit rule_met(stk_tb_timing_t timing, bit per_bank);
  return timing[T_REFI] >= refresh_rule(timing, per_bank);
endfunction

function int unsigned field_max(int unsigned field);
  case (field)
    T_REFI:                   return 65535;
    T_RFC_AB, T_RFC_PB, T_XS: return 4095;
    default:                  return 255;
  endcase
endfunction

// Edge of one field with the others held: the smallest T_REFI, or the
// largest value of any other field, that meets the rule. 0 when none does.
function int unsigned rule_edge(stk_tb_timing_t timing, int unsigned field, bit per_bank);
  if (field == T_REFI) begin
    for (int unsigned value = 1; value <= field_max(field); value++) begin
      timing[field] = value;
      if (rule_met(timing, per_bank)) return value;
    end
  end else begin
    for (int unsigned value = field_max(field); value >= 1; value--) begin
      timing[field] = value;
      if (rule_met(timing, per_bank)) return value;
    end
  end
  return 0;
endfunction

function string timing_name(int unsigned field);
  case (field)
    T_RAS:    return "T_RAS";
    T_RP:     return "T_RP";
    T_RREFD:  return "T_RREFD";
    T_RFC_AB: return "T_RFC_AB";
    T_RFC_PB: return "T_RFC_PB";
    T_REFI:   return "T_REFI";
    T_XP:     return "T_XP";
    T_XS:     return "T_XS";
    T_CKE:    return "T_CKE";
    T_MOD:    return "T_MOD";
    default:  return $sformatf("timing %0d", field);
  endcase
endfunction

// Reference set with the longest T_XS, and then the longest T_XP, that the
// rule accepts in the given mode. +xs=N sets T_XS instead, so that a set
// past the rule can be run against a design that takes it. With copy_window
// T_RFC_PB is first taken to its edge.
function void longest_exit(bit per_bank, output stk_tb_timing_t timing, input bit copy_window = 0);
  int unsigned forced;
  timing = TIMING_REFERENCE;
  if (copy_window) timing[T_RFC_PB] = rule_edge(timing, T_RFC_PB, per_bank);
  if ($value$plusargs("xs=%d", forced)) timing[T_XS] = forced;
  else timing[T_XS] = rule_edge(timing, T_XS, per_bank);
  timing[T_XP] = rule_edge(timing, T_XP, per_bank);
  if (timing[T_XP] == 0) timing[T_XP] = TIMING_REFERENCE[T_XP];
endfunction

// ---- Helpers -------------------------------------------------------------------

function bit [31:0] refresh_value(bit per_bank);
  return {20'd0, 4'(env.setup.pullin_max), 4'(env.setup.postpone_max), 3'd0, per_bank};
endfunction

// Owed refreshes by the PHY model, counted in REFPB commands in per-bank
// mode. The start is taken at the late end of the INIT_DONE poll.
function longint owed_estimate(int unsigned channel);
  longint credits;
  if (!env.phy.chan[channel].refresh_on) return 0;
  if (!env.setup.refresh_per_bank) return env.phy.chan[channel].owed_now(env.clock.cycle);
  credits = (env.clock.cycle - env.phy.chan[channel].refresh_start_late) * SLOTS * NUM_BANKS /
      env.phy.chan[channel].timing[0][T_REFI];
  return credits - env.phy.chan[channel].refpb_issued;
endfunction

// First cycle in which the PHY model's owed count reaches level, if no
// refresh issues before it
function longint credit_cycle(int unsigned channel, int unsigned level);
  longint issued;
  longint per_interval;
  longint needed;
  if (env.setup.refresh_per_bank) begin
    per_interval = NUM_BANKS;
    issued = env.phy.chan[channel].refpb_issued;
  end else begin
    per_interval = 1;
    issued = env.phy.chan[channel].refresh_count[0];
    foreach (env.phy.chan[channel].refresh_count[b])
    if (env.phy.chan[channel].refresh_count[b] < issued)
      issued = env.phy.chan[channel].refresh_count[b];
  end
  needed = (longint'(level) + issued) * env.phy.chan[channel].timing[0][T_REFI];
  return env.phy.chan[channel].refresh_start_late +
      (needed + SLOTS * per_interval - 1) / (SLOTS * per_interval);
endfunction

// In per-bank mode, the round has reached bank 5, the flooded bank, when
// every other bank of channel 0 has had more refreshes than it
function bit flooded_bank_next();
  if (!env.setup.refresh_per_bank) return 1;
  foreach (env.phy.chan[0].refresh_count[b])
  if (b != 5 && env.phy.chan[0].refresh_count[b] <= env.phy.chan[0].refresh_count[5]) return 0;
  return 1;
endfunction

// Tenant 0 alone in bank 5 of channel 0, as in r6_refresh_limit
function void confine_flood_tenant();
  env.setup.tenant[0].channel_mask = 2'b11;
  env.setup.tenant[0].channel_value = 2'b00;
  env.setup.tenant[0].bank_mask = 4'hF;
  env.setup.tenant[0].bank_value = 4'h5;
  env.setup.tenant[0].row_base = 16384;
endfunction

// Every port keeps four 16-line bursts of one row of the flooded bank
// outstanding, one in five of port 3 a write, until flood_on falls. The
// 256 lines keep the 64-entry channel queue full.
task bank_flood();
  fork
    begin
      while (flood_on) begin
        foreach (env.axi[p]) begin
          if (env.axi[p].outstanding() < 4)
            env.axi[p].push(make(p, p == 3 && rng.chance(20), 0, line_at(0, 0, 1, 1, 0, 0), 15, 0,
                                 8'(p)));
        end
        @(env.clock.tick);
      end
    end
  join_none
endtask

task write_shadow(stk_tb_timing_t timing);
  foreach (timing[i]) env.apb.write(REG_TIMING + 4 * i, timing[i]);
endtask

// Writes the set, unless the shadows already hold it, and commits it. The
// outcome expected is the rule's in the given mode. With running set the PHY
// model holds both sets through the commit window. taken is 1 when the
// commit was taken.
task commit_set(stk_tb_timing_t timing, bit per_bank, bit running, string what,
                output bit taken, input bit written = 0);
  stk_tb_apb_op op;
  bit    [31:0] value;
  bit           expected;
  expected = rule_met(timing, per_bank);
  if (!written) write_shadow(timing);
  if (running) foreach (env.phy.chan[c]) env.phy.chan[c].open_commit(timing);
  op = new();
  op.write = 1;
  op.addr = REG_COMMIT;
  op.wdata = 32'h1;
  env.apb.access(op);
  taken = !op.slverr;
  if (taken != expected)
    stk_tb_log::error($sformatf("%s: COMMIT.TIMING %s, the rule %s it (T_REFI %0d, T_XS %0d, T_XP %0d, T_RFC_AB %0d, T_RFC_PB %0d)",
                                what, taken ? "taken" : "refused with PSLVERR",
                                expected ? "meets" : "breaks", timing[T_REFI], timing[T_XS],
                                timing[T_XP], timing[T_RFC_AB], timing[T_RFC_PB]));
  if (taken) begin
    env.wait_status_clear(ST_TIMING_PENDING, 2000, what);
    if (running) foreach (env.phy.chan[c]) env.phy.chan[c].close_commit(env.status_clear_cycle);
  end else begin
    if (running) foreach (env.phy.chan[c]) env.phy.chan[c].cancel_commit();
    env.apb.read(REG_STATUS, value);
    if (value[ST_TIMING_PENDING]) stk_tb_log::error({what, ": TIMING_PENDING set after a refused commit"});
  end
endtask

// A REFRESH write is taken only when the committed set meets the rule of
// its mode, so before init it reads the committed set back.
task refresh_probe(stk_tb_timing_t committed, bit mode, string what);
  bit [31:0] value;
  bit        other;
  other = !mode;
  env.apb.write(REG_REFRESH, refresh_value(other), !rule_met(committed, other));
  env.apb.expect_read(REG_REFRESH, refresh_value(rule_met(committed, other) ? other : mode),
                      32'hFFF, {what, ": REFRESH after a write of the other mode"});
  env.apb.write(REG_REFRESH, refresh_value(mode), !rule_met(committed, mode));
  env.apb.read(REG_REFRESH, value);
  if (value[0] != mode)
    stk_tb_log::error($sformatf("%s: REFRESH.MODE %0d after restoring mode %0d", what, value[0],
                                mode));
endtask

task expect_no_overrun(string what);
  env.apb.expect_read(REG_IRQ_STATUS, 0, 1 << IRQ_REFRESH_OVERRUN,
                      {what, ": IRQ_STATUS.REFRESH_OVERRUN"});
endtask

function void report_owed(string what);
  foreach (env.phy.chan[c])
    stk_tb_log::info($sformatf("%s ch%0d: owed up to %0d T_REFI periods, %0d REFPB credits, POSTPONE_MAX %0d",
                               what, c, env.phy.chan[c].owed_peak,
                               env.phy.chan[c].owed_refpb_peak, env.setup.postpone_max));
endfunction

// ---- Commit while refresh is urgent ------------------------------------------------
// Tenant 0 floods one row of bank 5 of channel 0 from every port, so refresh
// of that bank is deferred to POSTPONE_MAX and turns urgent. Each COMMIT is
// written at an offset from the cycle in which the PHY model's owed count
// reaches POSTPONE_MAX, swept from a few cycles before it to about ten after
// it, in per-bank mode once the round has reached the flooded bank. The
// sets alternate between the reference set with its longest accepted T_XS
// and T_XP and the reference set, so each restart holds commands for the
// new T_XS. The PHY model fails the run if the owed count passes
// POSTPONE_MAX + 1 or a spacing breaks, REFRESH_OVERRUN must stay clear, and
// every read must complete with its data. With copy_window both sets, and
// the set of the bring-up, hold T_RFC_PB at its edge, so that the drain of
// each commit meets the smallest copy window that the rule allows.

task commit_urgent_refresh(bit per_bank, bit copy_window = 0);
  stk_tb_timing_t long_exit;
  stk_tb_timing_t short_exit;
  stk_tb_timing_t timing;
  int             offsets          [6] = '{-6, -2, 0, 2, 5, 9};
  int unsigned    commits;
  longint         limit;
  longint         target;
  longint         waited;
  bit             taken;

  env.setup.refresh_per_bank = per_bank;
  env.setup.postpone_max = 2;
  confine_flood_tenant();
  longest_exit(per_bank, long_exit, copy_window);
  short_exit = TIMING_REFERENCE;
  short_exit[T_RFC_PB] = long_exit[T_RFC_PB];
  stk_tb_log::info($sformatf(
      "commit_urgent_refresh: %s mode, longest accepted T_XS %0d, T_XP %0d, T_RFC_PB %0d",
      per_bank ? "per-bank" : "all-bank", long_exit[T_XS], long_exit[T_XP], long_exit[T_RFC_PB]));
  if (long_exit[T_XS] == 0) stk_tb_log::error("commit_urgent_refresh: no T_XS meets the rule");
  if (copy_window && long_exit[T_RFC_PB] == 0)
    stk_tb_log::error("commit_urgent_refresh: no T_RFC_PB meets the rule");
  if (copy_window) env.setup.timing = short_exit;
  env.bring_up();
  env.start_window();
  set_backpressure(100, 0);

  flood_on = 1;
  bank_flood();
  commits = 0;
  limit = 4 * env.setup.timing[T_REFI] / SLOTS;
  foreach (offsets[i]) begin
    timing = (i % 2 == 0) ? long_exit : short_exit;
    write_shadow(timing);
    for (waited = 0; waited < limit; waited++) begin
      if (owed_estimate(0) + 1 >= longint'(env.setup.postpone_max) && flooded_bank_next()) break;
      @(env.clock.tick);
    end
    if (waited >= limit) begin
      stk_tb_log::error($sformatf(
          "commit_urgent_refresh: ch0 never one short of POSTPONE_MAX %0d in %0d cycles",
          env.setup.postpone_max, limit));
      break;
    end

    // The COMMIT access phase falls two cycles after the write starts
    target = credit_cycle(0, env.setup.postpone_max) + offsets[i];
    while (env.clock.cycle + 2 < target) @(env.clock.tick);
    stk_tb_log::info($sformatf(
        "commit_urgent_refresh: commit %0d (T_XS %0d) at %0d cycles from the credit, ch0 owed %0d",
        i, timing[T_XS], offsets[i], owed_estimate(0)));
    commit_set(timing, per_bank, 1, $sformatf("commit %0d", i), taken, 1);
    if (taken) commits++;
  end
  if (commits == 0) stk_tb_log::error("commit_urgent_refresh: no commit was taken");
  if (env.phy.chan[0].owed_peak < env.setup.postpone_max &&
      env.phy.chan[0].owed_refpb_peak < env.setup.postpone_max)
    stk_tb_log::error("commit_urgent_refresh: ch0 never owed POSTPONE_MAX refreshes");

  // Two intervals more under the flood, then every burst must complete
  env.clock.wait_cycles(2 * env.setup.timing[T_REFI] / SLOTS);
  flood_stop("commit_urgent_refresh flood");
  report_owed("commit_urgent_refresh");
  env.report_bus("commit_urgent_refresh");
  stk_tb_log::info($sformatf("commit_urgent_refresh: %0d commits taken", commits));
  expect_no_overrun("commit_urgent_refresh");
  env.quiesce();
endtask

// ---- Rule at its edges --------------------------------------------------------------
// Before init, in per-bank and then all-bank mode, each set at the edge of
// one field is committed and must be taken, and the set one step past the
// edge must be refused with PSLVERR. TIMING_PENDING must stay clear, and
// REFRESH writes of both modes then read the committed set back: each is
// taken exactly when that set meets the rule of the written mode. After init
// in per-bank mode, the edges of T_XS and of T_RFC_PB are committed under
// traffic and the sets past them refused.

task edge_case(stk_tb_timing_t base, int unsigned field, bit per_bank, ref stk_tb_timing_t committed);
  stk_tb_timing_t at_edge;
  stk_tb_timing_t past;
  int unsigned    value;
  string          what;
  bit             taken;
  value = rule_edge(base, field, per_bank);
  what = $sformatf("%s %s edge", per_bank ? "per-bank" : "all-bank", timing_name(field));
  if (value == 0) begin
    stk_tb_log::error({what, ": no value meets the rule, test setup is wrong"});
    return;
  end
  at_edge = base;
  at_edge[field] = value;
  stk_tb_log::info($sformatf("%s: %s %0d meets the rule", what, timing_name(field), value));
  commit_set(at_edge, per_bank, 0, {what, ", set at the edge"}, taken);
  if (taken) committed = at_edge;
  refresh_probe(committed, per_bank, {what, ", after the set at the edge"});

  past = at_edge;
  if (field == T_REFI) past[field] = value - 1;
  else if (value < field_max(field)) past[field] = value + 1;
  else begin
    stk_tb_log::info($sformatf("%s: %s at its register maximum %0d meets the rule, no value past it",
                               what, timing_name(field), value));
    return;
  end
  if (past[field] == 0) return;
  commit_set(past, per_bank, 0, {what, ", set one step past"}, taken);
  if (taken) committed = past;
  env.apb.expect_read(REG_TIMING + 4 * field, past[field], 32'hFFFF,
                      {what, ": shadow after the refused commit"});
  refresh_probe(committed, per_bank, {what, ", after the set one step past"});
endtask

task commit_rule_edges();
  stk_tb_timing_t committed;
  stk_tb_timing_t base;
  stk_tb_timing_t timing;
  bit             taken;
  bit [31:0]      value;

  // After reset the committed set is the reference set and REFRESH all-bank
  committed = TIMING_REFERENCE;
  for (int m = 0; m < 2; m++) begin
    bit per_bank;
    per_bank = (m == 0);
    env.apb.write(REG_REFRESH, refresh_value(per_bank), !rule_met(committed, per_bank));
    env.apb.read(REG_REFRESH, value);
    if (value[0] != per_bank) begin
      stk_tb_log::error($sformatf("commit_rule_edges: REFRESH.MODE %0d, %0d written", value[0],
                                  per_bank));
      continue;
    end

    edge_case(TIMING_REFERENCE, T_REFI, per_bank, committed);
    edge_case(TIMING_REFERENCE, T_XS, per_bank, committed);
    edge_case(TIMING_REFERENCE, T_XP, per_bank, committed);
    edge_case(TIMING_REFERENCE, T_RFC_AB, per_bank, committed);
    edge_case(TIMING_REFERENCE, T_RFC_PB, per_bank, committed);
    edge_case(TIMING_REFERENCE, T_RAS, per_bank, committed);
    edge_case(TIMING_REFERENCE, T_RREFD, per_bank, committed);

    // Exit times at the edge of the shortest accepted T_REFI
    base = TIMING_REFERENCE;
    base[T_REFI] = rule_edge(base, T_REFI, per_bank);
    edge_case(base, T_XS, per_bank, committed);
    edge_case(base, T_XP, per_bank, committed);
    edge_case(base, T_CKE, per_bank, committed);
    edge_case(base, T_MOD, per_bank, committed);

    // Short refresh times, so that the restart condition binds T_MOD and
    // T_RREFD below their register maximum
    base = TIMING_REFERENCE;
    base[T_RFC_AB] = 40;
    base[T_RFC_PB] = 40;
    base[T_XS] = 40;
    base[T_REFI] = rule_edge(base, T_REFI, per_bank);
    edge_case(base, T_MOD, per_bank, committed);
    edge_case(base, T_RREFD, per_bank, committed);
    edge_case(base, T_XS, per_bank, committed);

    // T_RFC_PB 500 at T_REFI 2,600, and the T_REFI edge of T_RFC_PB 500
    timing = TIMING_REFERENCE;
    timing[T_RFC_PB] = 500;
    timing[T_REFI] = 2600;
    commit_set(timing, per_bank, 0,
               $sformatf("%s T_RFC_PB 500 at T_REFI 2600", per_bank ? "per-bank" : "all-bank"),
               taken);
    if (taken) committed = timing;
    refresh_probe(committed, per_bank, "after T_RFC_PB 500 at T_REFI 2600");
    edge_case(timing, T_REFI, per_bank, committed);

    commit_set(TIMING_REFERENCE, per_bank, 0, "reference set", taken);
    if (taken) committed = TIMING_REFERENCE;
  end

  // After init, per-bank: the T_XS edge under traffic
  env.setup.refresh_per_bank = 1;
  env.bring_up();
  foreach (env.traffic[p]) begin
    env.traffic[p].region_lines = 2048;
    env.traffic[p].max_len = 3;
  end
  foreach (env.axi[p]) env.start_traffic(p, 100000);
  env.clock.wait_cycles(500);
  timing = TIMING_REFERENCE;
  timing[T_XS] = rule_edge(timing, T_XS, 1);
  commit_set(timing, 1, 1, "per-bank T_XS edge under traffic", taken);
  env.clock.wait_cycles(1000);
  if (timing[T_XS] < field_max(T_XS)) begin
    timing[T_XS]++;
    commit_set(timing, 1, 1, "per-bank T_XS past the edge under traffic", taken);
    env.apb.expect_read(REG_TIMING + 4 * T_XS, timing[T_XS], 32'hFFF,
                        "T_XS shadow after the refused commit under traffic");
  end

  // T_RFC_PB at the edge of its copy window, where a REFPB leaves the drain
  // two cycles to copy before the next credit lands
  timing = TIMING_REFERENCE;
  timing[T_RFC_PB] = rule_edge(timing, T_RFC_PB, 1);
  commit_set(timing, 1, 1, "per-bank T_RFC_PB edge under traffic", taken);
  env.clock.wait_cycles(1000);
  timing[T_RFC_PB]++;
  commit_set(timing, 1, 1, "per-bank T_RFC_PB past the edge under traffic", taken);
  env.apb.expect_read(REG_TIMING + 4 * T_RFC_PB, timing[T_RFC_PB], 32'hFFF,
                      "T_RFC_PB shadow after the refused commit under traffic");
  timing = TIMING_REFERENCE;
  timing[T_RFC_PB] = 500;
  timing[T_REFI] = 2600;
  commit_set(timing, 1, 1, "per-bank T_RFC_PB 500 at T_REFI 2600 under traffic", taken);
  env.clock.wait_cycles(1000);
  commit_set(TIMING_REFERENCE, 1, 1, "reference set under traffic", taken);
  foreach (env.axi[p]) env.start_traffic(p, 0);
  env.drain("commit_rule_edges traffic");
  report_owed("commit_rule_edges");
  expect_no_overrun("commit_rule_edges");
  env.quiesce();
endtask

// ---- Commit before init -------------------------------------------------------------
// The set with the longest accepted T_XS and T_XP is committed before
// INIT_START, once by the bring-up and once more as the last write before
// it. The first MRS waits for the restart of that commit, which acts as an
// REFAB, PDX, SRX, PRE and REFPB to every bank at slot 0 of the cycle after
// the copy. The copy comes after the COMMIT access, so no MRS may issue
// before the largest of T_RFC_AB, T_XS, T_XP, T_RP, T_RFC_PB and T_RREFD
// after slot 0 of the cycle after that access. Init must complete, the PHY
// model must see no violation, and traffic must pass.

task commit_before_init();
  stk_tb_timing_t long_exit;
  stk_tb_apb_op   op;
  longint         commit_cycle;
  longint         earliest;
  longint         first_mrs        [4];
  int unsigned    restart;
  bit             watching;

  longest_exit(env.setup.refresh_per_bank, long_exit);
  stk_tb_log::info($sformatf("commit_before_init: T_XS %0d, T_XP %0d", long_exit[T_XS],
                             long_exit[T_XP]));
  env.setup.timing = long_exit;
  env.program_registers();

  write_shadow(long_exit);
  op = new();
  op.write = 1;
  op.addr = REG_COMMIT;
  op.wdata = 32'h1;
  env.apb.access(op);
  if (op.slverr) stk_tb_log::error("commit_before_init: COMMIT.TIMING refused");
  commit_cycle = op.cycle;
  restart = long_exit[T_RFC_AB];
  foreach (long_exit[i])
  if (i inside {T_XS, T_XP, T_RP, T_RFC_PB, T_RREFD} && long_exit[i] > restart)
    restart = long_exit[i];
  earliest = (commit_cycle + 1) * SLOTS + restart;

  foreach (first_mrs[c]) first_mrs[c] = -1;
  watching = 1;
  fork
    while (watching) begin
      foreach (env.phy.chan[c]) begin
        if (first_mrs[c] < 0 && env.phy.chan[c].last_mrs_cmd.valid)
          first_mrs[c] = env.phy.chan[c].last_mrs_cmd.t;
      end
      @(env.clock.tick);
    end
  join_none
  env.start_init();
  env.wait_status_clear(ST_TIMING_PENDING, 200, "commit before init");
  watching = 0;
  foreach (first_mrs[c]) begin
    if (first_mrs[c] < 0) begin
      stk_tb_log::error($sformatf("commit_before_init: no MRS seen on ch%0d", c));
    end else begin
      stk_tb_log::info($sformatf(
          "commit_before_init ch%0d: first MRS %0d DRAM clocks after the COMMIT cycle, restart %0d",
          c, first_mrs[c] - commit_cycle * SLOTS, restart));
      if (first_mrs[c] < earliest)
        stk_tb_log::error($sformatf(
            "commit_before_init ch%0d: MRS at DRAM clock %0d inside the restart, which ends no earlier than %0d",
            c, first_mrs[c], earliest));
    end
  end

  fill(0, 0, 256);
  foreach (env.traffic[p]) begin
    env.traffic[p].region_lines = 256;
    env.traffic[p].partial_percent = 20;
  end
  set_backpressure(90, 10);
  run_traffic(txns / 4);
  for (int i = 0; i < 256; i += 64) begin
    stk_tb_axi_txn txn;
    txn = make(1, 0, 0, env.setup.tenant[0].base_line + i, 15);
    run_txn(txn);
    expect_rresp(txn, RESP_OKAY, "read after the commit before init");
  end
  expect_no_overrun("commit_before_init");
  env.quiesce();
endtask

// ---- Self-refresh with a long T_XS ----------------------------------------------------
// The reference set with its longest accepted T_XS is committed after init.
// Tenant 0 floods one row of bank 5 of channel 0, and SR_REQ is set and
// cleared three times, each time held for about one T_REFI. With quiet_entry
// the flood drains before SR_REQ is set and starts again once every channel
// is in self-refresh, so the entry meets no queued work and the exit meets
// the flood. After each SRX the owed count restarts from zero and must stay
// within POSTPONE_MAX + 1 through the T_XS wait and the flood (PHY model),
// the flood must push it to POSTPONE_MAX again before the next entry, and
// REFRESH_OVERRUN must stay clear.

task self_refresh_long_xs(bit per_bank, bit quiet_entry = 0);
  stk_tb_timing_t long_exit;
  longint         peak;
  longint         srx_before;
  bit             taken;

  env.setup.refresh_per_bank = per_bank;
  env.setup.postpone_max = 2;
  confine_flood_tenant();
  env.bring_up();
  longest_exit(per_bank, long_exit);
  long_exit[T_XP] = TIMING_REFERENCE[T_XP];
  stk_tb_log::info($sformatf("self_refresh_long_xs: %s mode, T_XS %0d, entry %s",
                             per_bank ? "per-bank" : "all-bank", long_exit[T_XS],
                             quiet_entry ? "with the flood drained" : "under the flood"));
  commit_set(long_exit, per_bank, 1, "longest accepted T_XS", taken);
  env.start_window();
  set_backpressure(100, 0);
  flood_on = 1;
  bank_flood();
  env.clock.wait_cycles(env.setup.timing[T_REFI] / SLOTS);

  for (int i = 0; i < 3; i++) begin
    srx_before = env.phy.chan[0].count_srx;
    if (quiet_entry) flood_stop("flood before self-refresh");
    env.apb.write(REG_POWER_CTRL, 32'h4);
    wait_power(8'hF0, 8'hF0, 4000, $sformatf("self-refresh %0d on SR_REQ", i));
    if (quiet_entry) begin
      flood_on = 1;
      bank_flood();
    end
    env.clock.wait_cycles(env.setup.timing[T_REFI] / SLOTS + rng.below(200));
    env.apb.write(REG_POWER_CTRL, 32'h0);
    wait_power(8'h00, 8'hFF, 4000, $sformatf("exit %0d after SR_REQ cleared", i));
    if (env.phy.chan[0].count_srx == srx_before)
      stk_tb_log::error($sformatf("self_refresh_long_xs: no SRX on ch0 in round %0d", i));

    // The flood must take ch0 to the postponement limit again
    peak = 0;
    for (int n = 0; n < 3 * env.setup.timing[T_REFI] / SLOTS; n++) begin
      if (owed_estimate(0) > peak) peak = owed_estimate(0);
      @(env.clock.tick);
    end
    stk_tb_log::info($sformatf("self_refresh_long_xs: ch0 owed up to %0d after exit %0d", peak, i));
    if (peak < longint'(env.setup.postpone_max))
      stk_tb_log::error($sformatf(
          "self_refresh_long_xs: ch0 owed at most %0d after exit %0d, POSTPONE_MAX %0d not reached",
          peak, i, env.setup.postpone_max));
  end
  flood_stop("self_refresh_long_xs flood");
  report_owed("self_refresh_long_xs");
  report_power("self_refresh_long_xs");
  expect_no_overrun("self_refresh_long_xs");
  env.quiesce();
endtask
