// ============================================================================
// stk_nat_tb_tests_counters.svh
// Tenant counter and histogram tests of stk_nat
// ============================================================================

// ---- Helpers -------------------------------------------------------------------

function int unsigned tenant_of(int unsigned port, int unsigned field);
  return env.port_from_field[port] ? field : env.port_tenant[port];
endfunction

// A read of a line in the window of the port's tenant, or above it
function stk_nat_tb_req read_at(int unsigned port, int unsigned field, longint unsigned offset,
                                bit outside = 0);
  int unsigned tenant;
  tenant = tenant_of(port, field);
  if (outside) offset += env.setup.tenant[tenant].lines();
  return make(port, 0, field, base(tenant) + offset);
endfunction

// Stops the response credits and uses up the ones each port holds, so the
// next responses wait in their ports.
task withhold_responses();
  foreach (env.nat[p]) env.nat[p].rsp_budget = 0;
  env.clock.wait_cycles(4);
  foreach (env.nat[p]) begin
    int unsigned held;
    held = env.nat[p].rsp_pulses.size();
    for (int i = 0; i < int'(held); i++) env.nat[p].push(read_at(p, p, rng.below(4096)));
  end
  env.drain("response credits used up");
endtask

task write_edges(int unsigned values[15]);
  foreach (values[i]) env.counters.write_edge(i, values[i]);
endtask

function void expect_snap(stk_nat_tb_snap snap, longint rd_lines[NUM_TENANTS],
                          longint samples[NUM_TENANTS], int unsigned bin);
  foreach (rd_lines[t]) begin
    if (snap.rd_lines[t] != rd_lines[t] || snap.wr_lines[t] != 0)
      stk_tb_log::error($sformatf(
                        "%s: tenant %0d read and write lines %0d and %0d, expected %0d and 0",
                        snap.what,
                        t,
                        snap.rd_lines[t],
                        snap.wr_lines[t],
                        rd_lines[t]
                        ));
    for (int b = 0; b < HIST_BINS; b++) begin
      longint expected;
      expected = (b == int'(bin)) ? samples[t] : 0;
      if (snap.hist[t][b] != expected)
        stk_tb_log::error(
            $sformatf(
            "%s: HIST[%0d][%0d] is %0d, expected %0d", snap.what, t, b, snap.hist[t][b], expected));
    end
  end
endfunction

// ---- R13: read responses of eight ports in one cycle, one bin ---------------------
// Every port sends its reads while the response credits are withheld, so the
// lines wait in the port response buffers. Then all eight ports get one
// response credit per cycle from the same cycle on and deliver a read in
// every cycle, so eight latency samples reach the counters together. The
// edges put every sample of the phase in one bin, and the bin must hold
// exactly the reads of the phase.

task r13_phase(string what, int unsigned field, int unsigned per_port, int unsigned bin,
               longint unsigned hold = 0, bit split = 0, bit move_edge = 0);
  stk_nat_tb_req  reads       [          $];
  stk_nat_tb_snap snap;
  longint         samples     [NUM_TENANTS];
  longint         rd_lines    [NUM_TENANTS];
  longint         commands;
  longint         full_cycles;
  longint         in_window;

  withhold_responses();
  env.counters.take(1, {what, ", start"}, snap);
  foreach (samples[t]) begin
    samples[t]  = 0;
    rd_lines[t] = 0;
  end
  in_window = 0;
  commands  = 0;
  foreach (env.phy.chan[c]) commands -= env.phy.chan[c].count_rd;

  // every port sends per_port reads, one in sixteen above its window
  for (int i = 0; i < int'(per_port); i++) begin
    foreach (env.nat[p]) begin
      stk_nat_tb_req req;
      req = read_at(p, field, rng.below(4096), i % 16 == 15);
      env.nat[p].push(req);
      reads.push_back(req);
      samples[req.tenant]++;
      if (req.phys.in_window) begin
        rd_lines[req.tenant]++;
        in_window++;
      end
    end
  end
  foreach (env.nat[p]) while (env.nat[p].queued() != 0) @(env.clock.tick);

  // the lines land in the port buffers
  for (int i = 0; i < 20000; i++) begin
    bit idle;
    idle = 1;
    foreach (env.phy.chan[c]) if (!env.phy.chan[c].idle()) idle = 0;
    if (idle) break;
    @(env.clock.tick);
  end
  env.clock.wait_cycles(200);
  foreach (env.phy.chan[c]) commands += env.phy.chan[c].count_rd;
  if (commands != in_window)
    stk_tb_log::error(
        $sformatf("%s: %0d RD commands for %0d reads in their windows", what, commands, in_window));
  foreach (reads[i])
    if (reads[i].done)
      stk_tb_log::error({what, ": response without a response credit, ", reads[i].text()});
  if (hold != 0) env.clock.wait_cycles(int'(hold));

  // all eight ports from one cycle on
  full_cycles = env.counters.cycles_with[8];
  foreach (env.nat[p]) begin
    env.nat[p].rsp_percent  = 100;
    env.nat[p].rsp_hold_max = 255;
    env.nat[p].rsp_budget   = int'(per_port);
  end

  // With split, a snapshot with CLEAR lands in the middle of the burst, and
  // the two snapshots must add up to the phase.
  if (split) begin
    stk_nat_tb_snap middle;
    stk_nat_tb_snap sum;
    env.clock.wait_cycles(rng.range(8, per_port - 8));
    env.counters.take(1, {what, ", inside the burst"}, middle);
    foreach (reads[i]) wait_done(reads[i]);
    full_cycles = env.counters.cycles_with[8] - full_cycles;
    env.clock.wait_cycles(4);
    env.counters.take(1, what, snap);
    sum = new();
    sum.what = {what, ", both snapshots"};
    foreach (sum.rd_lines[t]) begin
      sum.rd_lines[t] = middle.rd_lines[t] + snap.rd_lines[t];
      sum.wr_lines[t] = middle.wr_lines[t] + snap.wr_lines[t];
      foreach (sum.hist[t][b]) sum.hist[t][b] = middle.hist[t][b] + snap.hist[t][b];
    end
    expect_snap(sum, rd_lines, samples, bin);
    if (!env.counters.shift_changes(middle, -1) || !env.counters.shift_changes(middle, 1))
      stk_tb_log::error({what, ": the snapshot inside the burst did not fall between samples"});
  end else if (move_edge) begin
    // HIST_EDGE[bin] drops below every sample inside the burst, so the later
    // samples go to bin + 1, whose edge is the largest
    env.clock.wait_cycles(rng.range(8, per_port - 8));
    env.counters.write_edge(bin, 1);
    foreach (reads[i]) wait_done(reads[i]);
    full_cycles = env.counters.cycles_with[8] - full_cycles;
    env.clock.wait_cycles(4);
    env.counters.take(1, what, snap);
    foreach (samples[t]) begin
      longint old_bin;
      longint new_bin;
      longint others;
      old_bin = snap.hist[t][bin];
      new_bin = snap.hist[t][bin+1];
      others  = 0;
      foreach (snap.hist[t][b]) if (b != int'(bin) && b != int'(bin) + 1) others += snap.hist[t][b];
      if (old_bin + new_bin != samples[t] || others != 0 || snap.rd_lines[t] != rd_lines[t])
        stk_tb_log::error($sformatf(
                          "%s: tenant %0d has %0d and %0d samples in bins %0d and %0d and %0d in others, %0d lines, expected %0d samples and %0d lines",
                          what,
                          t,
                          old_bin,
                          new_bin,
                          bin,
                          bin + 1,
                          others,
                          snap.rd_lines[t],
                          samples[t],
                          rd_lines[t]
                          ));
      if (samples[t] != 0 && (old_bin == 0 || new_bin == 0))
        stk_tb_log::error($sformatf("%s: the edge write did not split tenant %0d", what, t));
    end
    if (!env.counters.shift_changes(snap, 0, 1))
      stk_tb_log::error({what, ": no sample was taken in the cycle of the HIST_EDGE write"});
  end else begin
    foreach (reads[i]) wait_done(reads[i]);
    full_cycles = env.counters.cycles_with[8] - full_cycles;
    env.clock.wait_cycles(4);
    env.counters.take(1, what, snap);
    expect_snap(snap, rd_lines, samples, bin);
  end
  stk_tb_log::info($sformatf(
                   "%s: %0d reads, %0d cycles with eight read responses, bin %0d",
                   what,
                   reads.size(),
                   full_cycles,
                   bin
                   ));
  if (full_cycles < longint'(per_port) / 2)
    stk_tb_log::error($sformatf(
                      "%s: only %0d cycles with a read response on every port, %0d needed",
                      what,
                      full_cycles,
                      per_port / 2
                      ));
  foreach (env.nat[p]) env.nat[p].rsp_budget = -1;
endtask

task r13_counters();
  int unsigned values[15];
  int unsigned bin;
  int unsigned per_port;
  per_port = 96;
  // tenant 2 on every port, from the request field on the even ports and
  // from PORT_CFG on the odd ones
  foreach (env.port_tenant[p]) env.port_tenant[p] = 2;
  env.bring_up();

  // one middle bin: lower edges below any sample, its own edge the largest
  bin = rng.range(1, 13);
  foreach (values[i])
    values[i] = (i < int'(bin)) ? i + 1 : ((i == int'(bin)) ? 65535 : rng.range(1, 65535));
  write_edges(values);
  r13_phase("r13 one tenant, middle bin", 2, per_port, bin);
  r13_phase("r13 one tenant, middle bin, cleared in the burst", 2, per_port, bin, 0, 1);

  // an edge moved under the burst, samples of its cycle binned with the old one
  bin = rng.range(1, 12);
  foreach (values[i])
    values[i] = (i < int'(bin)) ? i + 1 : ((i == int'(bin) || i == int'(bin) + 1) ? 65535 :
      rng.range(1, 65535));
  write_edges(values);
  r13_phase("r13 one tenant, edge moved in the burst", 2, per_port, bin, 0, 0, 1);

  // every sample above every edge, bin 15, edges not increasing
  foreach (values[i]) values[i] = rng.range(1, 300);
  write_edges(values);
  r13_phase("r13 one tenant, bin 15", 2, per_port, HIST_BINS - 1);

  // two tenants in every cycle, bin 0
  foreach (values[i]) values[i] = (i == 0) ? 65535 : rng.range(1, 65535);
  write_edges(values);
  r13_phase("r13 two tenants, bin 0", 5, per_port, 0);

  env.quiesce();
endtask

// ---- Latency above 65,535 ------------------------------------------------------------
// Responses held for 66,000 cycles give samples above 65,535, which count as
// 65,535. Edges 0 to 13 at 65,534 and edge 14 at 65,535 put them in bin 14,
// and an unlimited sample would go to bin 15.

task latency_limit();
  int unsigned values[15];
  foreach (env.port_tenant[p]) env.port_tenant[p] = 2;
  env.bring_up();
  foreach (values[i]) values[i] = (i == 14) ? 65535 : 65534;
  write_edges(values);
  env.watchdog_limit = 80000;
  r13_phase("latency_limit", 2, 4, 14, 66000);
  env.watchdog_limit = 20000;
  env.quiesce();
endtask

// ---- Snapshot and clear under traffic ------------------------------------------------
// Random traffic on every port while CNT_CTRL is written at random gaps:
// snapshot with clear, snapshot alone, clear alone and HIST_EDGE writes.
// Every snapshot is held against the reference for its interval, and the
// cleared intervals with the final one must sum to the requests exactly.

task counters_snap();
  stk_nat_tb_snap snap;
  int unsigned    actions;
  int unsigned    kinds  [4];
  if (!$value$plusargs("actions=%d", actions)) actions = 40;
  env.bring_up();
  randomize_ports();
  foreach (env.traffic[p]) begin
    env.traffic[p].read_percent    = rng.range(40, 80);
    env.traffic[p].region_lines    = 1024;
    env.traffic[p].outside_percent = 5;
  end
  foreach (env.nat[p]) env.start_traffic(p, 1 << 30);
  env.clock.wait_cycles(500);

  // access rules: CNT_CTRL reads 0, the snapshot registers refuse writes
  begin
    stk_nat_tb_snap held;
    int unsigned    tenant;
    env.counters.take(1, "counters_snap, first snapshot", snap);
    env.apb.expect_read(REG_CNT_CTRL, 0, '1, "counters_snap: CNT_CTRL read");
    tenant = rng.below(NUM_TENANTS);
    env.apb.write(REG_RD_LINES + 'h10 * tenant, 32'hFFFF_FFFF, 1);
    env.apb.write(REG_RD_LINES + 'h10 * tenant + 12, 32'h0000_FFFF, 1);
    env.apb.write(REG_HIST + 'h40 * tenant + 4 * rng.below(HIST_BINS), 32'h1234_5678, 1);
    held = new();
    env.counters.read_snapshot(held);
    env.counters.compare_regs(held, snap, "counters_snap, after writes to read-only counters");
  end
  foreach (kinds[k]) kinds[k] = 0;
  for (int i = 0; i < int'(actions); i++) begin
    int unsigned kind;
    string       what;
    env.clock.wait_cycles(rng.below(200));
    // each kind once, then at random
    if (i < 4) kind = i;
    else begin
      case (rng.below(
          10
      ))
        0, 1, 2, 3, 4: kind = 0;
        5, 6: kind = 1;
        7: kind = 2;
        default: kind = 3;
      endcase
    end
    what = $sformatf("counters_snap action %0d", i);
    case (kind)
      0: env.counters.take(1, {what, ", snapshot and clear"}, snap);
      1: env.counters.take(0, {what, ", snapshot"}, snap);
      2: env.counters.clear_only({what, ", clear alone"});
      default: begin
        // reserved bits above the edge are ignored
        int unsigned value;
        value = rng.range(16, 600);
        if (rng.chance(30)) value |= rng.next32() & 32'hFFFF_0000;
        env.counters.write_edge(rng.below(15), value);
      end
    endcase
    kinds[kind]++;
  end
  foreach (env.nat[p]) env.traffic_left[p] = 0;
  env.quiesce();
  stk_tb_log::info($sformatf(
                   "counters_snap: %0d snapshots with clear, %0d without, %0d clears alone, %0d edge writes",
                   kinds[0],
                   kinds[1],
                   kinds[2],
                   kinds[3]
                   ));

  // the boundaries must have fallen among samples
  begin
    int unsigned early;
    int unsigned late;
    int unsigned edge_early;
    longint      spread;
    env.counters.boundary_reach(early, late, edge_early, spread);
    stk_tb_log::info($sformatf(
                     "counters_snap: of %0d snapshots, %0d would differ with samples one cycle earlier, %0d one cycle later, %0d with edges applied one cycle early; line bounds %0d wide in all",
                     env.counters.snaps.size(),
                     early,
                     late,
                     edge_early,
                     spread
                     ));
    if (early == 0 || late == 0)
      stk_tb_log::error("counters_snap: no snapshot boundary fell between two samples");
  end
endtask

// ---- Reset under traffic -----------------------------------------------------------------
// Reset clears every register, so the snapshot, the live counts and the
// edges start again from their reset values.

task counters_reset();
  stk_nat_tb_snap snap;
  stk_nat_tb_snap seen;
  int unsigned    values[15];
  env.bring_up();
  foreach (values[i]) values[i] = rng.range(20, 400);
  write_edges(values);
  randomize_ports();
  foreach (env.traffic[p]) env.traffic[p].region_lines = 1024;
  foreach (env.nat[p]) env.start_traffic(p, 100000);
  env.clock.wait_cycles(1500);
  env.counters.take(1, "counters_reset, under traffic", snap);
  env.clock.wait_cycles(rng.range(200, 500));

  stk_tb_log::info("asserting reset with traffic in flight");
  env.reset(20);
  seen = new();
  seen.what = "counters_reset, snapshot registers after reset";
  env.counters.read_snapshot(seen);
  env.counters.compare_regs(seen, null, seen.what);
  env.counters.check_edges("counters_reset, after reset");
  env.counters.take(0, "counters_reset, snapshot after reset", snap);
  env.counters.compare_regs(snap, null, snap.what);

  env.bring_up();
  randomize_ports();
  run_traffic(txns / 2);
  env.quiesce();
endtask

// ---- Requests sent while the ports are closed -----------------------------------------
// A ROW_BASE write that runs tenant 3's rows past the last row sets
// MAP_CONFLICT and closes the ports while the fabric holds unused credits.
// Requests sent against them are answered NAT_DECERR. Each read still gives
// a latency sample (interface specification, section 7.6), and no line is
// counted.

task counters_closed();
  stk_nat_tb_req         reqs   [          $];
  stk_nat_tb_snap        snap;
  bit             [31:0] status;
  longint                samples[NUM_TENANTS];
  longint                total;
  env.bring_up();
  randomize_ports();
  foreach (env.nat[p]) env.nat[p].gap_percent = 0;
  run_traffic(100);
  env.quiesce();
  env.counters.take(1, "counters_closed, start", snap);

  env.apb.write('h20 * 3 + REG_ROW_BASE, 'h7FFF);
  env.apb.read(REG_STATUS, status);
  if (!status[ST_MAP_CONFLICT]) stk_tb_log::error("counters_closed: MAP_CONFLICT not set");
  foreach (samples[t]) samples[t] = 0;
  for (int i = 0; i < 6; i++) begin
    foreach (env.nat[p]) begin
      stk_nat_tb_req req;
      req = read_at(p, rng.below(NUM_TENANTS), rng.below(1024));
      if (i % 3 == 2) begin
        req.write = 1;
        req.strb  = '1;
      end
      // answered NAT_DECERR, so the scoreboard expects it outside
      req.phys.in_window = 0;
      env.nat[p].push(req);
      reqs.push_back(req);
      if (!req.write) samples[req.tenant]++;
    end
  end
  foreach (reqs[i]) wait_done(reqs[i]);
  env.apb.read(REG_STATUS, status);
  if (!status[ST_MAP_CONFLICT])
    stk_tb_log::error("counters_closed: MAP_CONFLICT cleared while the requests were answered");
  env.clock.wait_cycles(4);
  env.counters.take(1, "counters_closed, requests while closed", snap);
  foreach (samples[t]) begin
    total = 0;
    foreach (snap.hist[t][b]) total += snap.hist[t][b];
    if (total != samples[t] || snap.rd_lines[t] != 0 || snap.wr_lines[t] != 0)
      stk_tb_log::error($sformatf(
                        "counters_closed: tenant %0d has %0d samples, %0d and %0d lines, expected %0d samples and no line",
                        t,
                        total,
                        snap.rd_lines[t],
                        snap.wr_lines[t],
                        samples[t]
                        ));
  end

  // reopen and run again
  env.apb.write('h20 * 3 + REG_ROW_BASE, env.setup.tenant[3].row_base);
  env.wait_status_clear(ST_MAP_CONFLICT, 20, "counters_closed: ROW_BASE restored");
  env.clock.wait_cycles(stk_nat_tb_master::RD_LIMIT + 4);
  run_traffic(200);
  env.quiesce();
endtask
