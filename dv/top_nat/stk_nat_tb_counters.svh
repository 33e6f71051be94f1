// ============================================================================
// stk_nat_tb_counters.svh
// Reference model of the tenant counters and histograms
// ============================================================================

// ---- One request as the tenant counters see it -------------------------------

class stk_nat_tb_crec;
  int unsigned tenant;
  bit          write;
  bit          in_window;
  longint      send;
  longint      rsp;

  function new();
    tenant    = 0;
    write     = 0;
    in_window = 0;
    send      = -1;
    rsp       = -1;
  endfunction
endclass

// ---- One snapshot as read over APB -------------------------------------------

class stk_nat_tb_snap;
  string  what;
  longint start;
  longint access;
  bit     clear;
  bit     checked;
  longint rd_lines[NUM_TENANTS];
  longint wr_lines[NUM_TENANTS];
  longint hist    [NUM_TENANTS] [HIST_BINS];

  function new();
    what    = "";
    start   = 0;
    access  = 0;
    clear   = 0;
    checked = 0;
    foreach (rd_lines[t]) begin
      rd_lines[t] = 0;
      wr_lines[t] = 0;
      foreach (hist[t][b]) hist[t][b] = 0;
    end
  endfunction
endclass

// ---- Counter model -------------------------------------------------------------
// A read gives its latency sample one cycle after its response (interface
// specification, section 7.6), and a snapshot holds the events up to the
// cycle before the CNT_CTRL access phase (section 12.11), so a response
// delivered in cycle D lands in a snapshot taken at access phase A exactly
// when D + 1 <= A - 1. The admission of a line is not visible at the ports.
// It lies after the cycle in which the request was sent and no later than
// the cycle of its response, so a snapshot under traffic is held between the
// lines certainly inside its interval and those that may be.

class stk_nat_tb_counters;
  localparam int unsigned SAMPLE_DELAY = 1;
  localparam longint LATENCY_MAX = 65535;
  localparam int unsigned NUM_EDGES = HIST_BINS - 1;
  localparam longint FOREVER = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam int unsigned REPORT_MAX = 12;

  stk_tb_apb      apb;
  stk_nat_tb_crec records        [        $];
  stk_nat_tb_snap snaps          [        $];
  longint         interval_start;
  int unsigned    edges          [NUM_EDGES];

  // HIST_EDGE writes of this epoch, in order
  longint         edge_cycle     [        $];
  int unsigned    edge_index     [        $];
  int unsigned    edge_value     [        $];

  // Cycles by the number of read responses delivered in them
  longint         cycles_with    [        9];
  int unsigned    mismatches;

  function new(stk_tb_apb apb);
    this.apb = apb;
    foreach (cycles_with[n]) cycles_with[n] = 0;
    mismatches = 0;
    host_reset_model(0);
  endfunction

  static function int unsigned reset_edge(int unsigned index);
    return 24 + 8 * index;
  endfunction

  // ---- Events ------------------------------------------------------------------

  function stk_nat_tb_crec sent(stk_nat_tb_req req);
    stk_nat_tb_crec rec;
    rec           = new();
    rec.tenant    = req.tenant;
    rec.write     = req.write;
    rec.in_window = req.phys.in_window;
    rec.send      = req.send_cycle;
    records.push_back(rec);
    return rec;
  endfunction

  function void note_cycle(int unsigned read_responses);
    cycles_with[read_responses]++;
  endfunction

  // ---- Reset -------------------------------------------------------------------
  // Snapshots taken before a reset are checked with the responses seen so far,
  // then every count, edge and record starts again, as reset clears them.

  function void host_reset();
    check_all();
    host_reset_model(0);
  endfunction

  function void host_reset_model(longint cycle);
    records.delete();
    snaps.delete();
    edge_cycle.delete();
    edge_index.delete();
    edge_value.delete();
    foreach (edges[i]) edges[i] = reset_edge(i);
    interval_start = cycle;
  endfunction

  // ---- Binning -----------------------------------------------------------------

  static function int unsigned bin_of(longint cycles, int unsigned edge_set[NUM_EDGES]);
    if (cycles > LATENCY_MAX) cycles = LATENCY_MAX;
    for (int i = 0; i < int'(NUM_EDGES); i++) if (cycles <= longint'(edge_set[i])) return i;
    return HIST_BINS - 1;
  endfunction

  // Edges in force for a sample taken in a cycle. A sample taken in the
  // cycle of a HIST_EDGE write is binned with the old edge.
  function void edges_at(longint cycle, output int unsigned edge_set[NUM_EDGES]);
    foreach (edge_set[i]) edge_set[i] = reset_edge(i);
    foreach (edge_cycle[k]) begin
      if (edge_cycle[k] >= cycle) break;
      edge_set[edge_index[k]] = edge_value[k];
    end
  endfunction

  // ---- APB accesses --------------------------------------------------------------

  task write_edge(int unsigned index, int unsigned value);
    stk_tb_apb_op op;
    op       = new();
    op.write = 1;
    op.addr  = REG_HIST_EDGE + 4 * index;
    op.wdata = value;
    apb.access(op);
    if (op.slverr)
      stk_tb_log::error($sformatf("HIST_EDGE[%0d] write of 0x%0h refused", index, value));
    edge_cycle.push_back(op.cycle);
    edge_index.push_back(index);
    edge_value.push_back(value & 'hFFFF);
    edges[index] = value & 'hFFFF;
  endtask

  task check_edges(string what);
    bit [31:0] value;
    foreach (edges[i]) begin
      apb.read(REG_HIST_EDGE + 4 * i, value);
      if (value != edges[i])
        stk_tb_log::error(
            $sformatf("%s: HIST_EDGE[%0d] reads 0x%08h, expected 0x%08h", what, i, value, edges[i]
            ));
    end
  endtask

  // Reads the whole snapshot. The upper half of each _HI register is reserved
  // and must read 0.
  task read_snapshot(stk_nat_tb_snap snap);
    bit [31:0] low;
    bit [31:0] high;
    for (int t = 0; t < NUM_TENANTS; t++) begin
      apb.read(REG_RD_LINES + 'h10 * t, low);
      apb.read(REG_RD_LINES + 'h10 * t + 4, high);
      if (high[31:16] != 0) stk_tb_log::error($sformatf("RD_LINES_HI[%0d] reads 0x%08h", t, high));
      snap.rd_lines[t] = {high[15:0], low};
      apb.read(REG_RD_LINES + 'h10 * t + 8, low);
      apb.read(REG_RD_LINES + 'h10 * t + 12, high);
      if (high[31:16] != 0) stk_tb_log::error($sformatf("WR_LINES_HI[%0d] reads 0x%08h", t, high));
      snap.wr_lines[t] = {high[15:0], low};
      for (int b = 0; b < HIST_BINS; b++) begin
        apb.read(REG_HIST + 'h40 * t + 4 * b, low);
        snap.hist[t][b] = low;
      end
    end
  endtask

  // CNT_CTRL with SNAPSHOT, and CLEAR when asked, then the snapshot is read
  // back at once.
  task take(bit clear, string what, output stk_nat_tb_snap snap);
    stk_tb_apb_op op;
    snap       = new();
    snap.what  = what;
    snap.clear = clear;
    snap.start = interval_start;
    op         = new();
    op.write   = 1;
    op.addr    = REG_CNT_CTRL;
    op.wdata   = clear ? 32'h3 : 32'h1;
    apb.access(op);
    if (op.slverr) stk_tb_log::error($sformatf("%s: CNT_CTRL write refused", what));
    snap.access = op.cycle;
    if (clear) interval_start = op.cycle;
    read_snapshot(snap);
    snaps.push_back(snap);
  endtask

  // CLEAR without SNAPSHOT does nothing: the readable snapshot stays and the
  // live counts go on.
  task clear_only(string what);
    stk_tb_apb_op   op;
    stk_nat_tb_snap now;
    op       = new();
    op.write = 1;
    op.addr  = REG_CNT_CTRL;
    op.wdata = 32'h2;
    apb.access(op);
    if (op.slverr) stk_tb_log::error($sformatf("%s: CNT_CTRL write refused", what));
    now = new();
    read_snapshot(now);
    if (snaps.size() != 0) compare_regs(now, snaps[$], what);
    else compare_regs(now, null, what);
  endtask

  function void compare_regs(stk_nat_tb_snap seen, stk_nat_tb_snap held, string what);
    stk_nat_tb_snap zero;
    zero = new();
    if (held == null) held = zero;
    foreach (seen.rd_lines[t]) begin
      if (seen.rd_lines[t] != held.rd_lines[t] || seen.wr_lines[t] != held.wr_lines[t])
        report($sformatf(
               "%s: tenant %0d lines read %0d/%0d, expected the held snapshot %0d/%0d",
               what,
               t,
               seen.rd_lines[t],
               seen.wr_lines[t],
               held.rd_lines[t],
               held.wr_lines[t]
               ));
      foreach (seen.hist[t][b])
      if (seen.hist[t][b] != held.hist[t][b])
        report($sformatf(
               "%s: HIST[%0d][%0d] reads %0d, expected the held snapshot %0d",
               what,
               t,
               b,
               seen.hist[t][b],
               held.hist[t][b]
               ));
    end
  endfunction

  function void report(string text);
    mismatches++;
    if (mismatches <= REPORT_MAX) stk_tb_log::error(text);
    else if (mismatches == REPORT_MAX + 1)
      stk_tb_log::error("further counter mismatches not listed");
  endfunction

  // ---- Expected values of one interval --------------------------------------------

  function void expected_hist(longint first, longint last,
                              output longint hist[NUM_TENANTS][HIST_BINS],
                              input int delay = SAMPLE_DELAY, input int edge_lead = 0);
    int unsigned edge_set[NUM_EDGES];
    foreach (hist[t, b]) hist[t][b] = 0;
    foreach (records[i]) begin
      stk_nat_tb_crec rec;
      longint         taken;
      rec = records[i];
      if (rec.write || rec.rsp < 0) continue;
      taken = rec.rsp + delay;
      if (taken < first || taken > last) continue;
      edges_at(taken + edge_lead, edge_set);
      hist[rec.tenant][bin_of(rec.rsp-rec.send, edge_set)]++;
    end
  endfunction

  function void line_bounds(longint first, longint last, output longint rd_low[NUM_TENANTS],
                            output longint rd_high[NUM_TENANTS], output longint wr_low[NUM_TENANTS],
                            output longint wr_high[NUM_TENANTS]);
    foreach (rd_low[t]) begin
      rd_low[t]  = 0;
      rd_high[t] = 0;
      wr_low[t]  = 0;
      wr_high[t] = 0;
    end
    foreach (records[i]) begin
      stk_nat_tb_crec rec;
      longint         earliest;
      longint         latest;
      rec = records[i];
      if (!rec.in_window) continue;
      earliest = rec.send + 1;
      latest   = (rec.rsp < 0) ? FOREVER : rec.rsp;
      if (latest < first || earliest > last) continue;
      if (rec.write) wr_high[rec.tenant]++;
      else rd_high[rec.tenant]++;
      if (earliest >= first && latest <= last) begin
        if (rec.write) wr_low[rec.tenant]++;
        else rd_low[rec.tenant]++;
      end
    end
  endfunction

  // ---- Checks ------------------------------------------------------------------------

  function void check_snap(stk_nat_tb_snap snap);
    longint hist   [NUM_TENANTS] [HIST_BINS];
    longint rd_low [NUM_TENANTS];
    longint rd_high[NUM_TENANTS];
    longint wr_low [NUM_TENANTS];
    longint wr_high[NUM_TENANTS];
    longint first;
    longint last;
    first = snap.start;
    last  = snap.access - 1;
    expected_hist(first, last, hist);
    line_bounds(first, last, rd_low, rd_high, wr_low, wr_high);
    foreach (hist[t, b]) begin
      if (hist[t][b] != snap.hist[t][b])
        report($sformatf(
               "%s (cycles %0d to %0d): HIST[%0d][%0d] is %0d, reference %0d",
               snap.what,
               first,
               last,
               t,
               b,
               snap.hist[t][b],
               hist[t][b]
               ));
    end
    foreach (rd_low[t]) begin
      if (snap.rd_lines[t] < rd_low[t] || snap.rd_lines[t] > rd_high[t])
        report($sformatf(
               "%s (cycles %0d to %0d): RD_LINES[%0d] is %0d, reference %0d to %0d",
               snap.what,
               first,
               last,
               t,
               snap.rd_lines[t],
               rd_low[t],
               rd_high[t]
               ));
      if (snap.wr_lines[t] < wr_low[t] || snap.wr_lines[t] > wr_high[t])
        report($sformatf(
               "%s (cycles %0d to %0d): WR_LINES[%0d] is %0d, reference %0d to %0d",
               snap.what,
               first,
               last,
               t,
               snap.wr_lines[t],
               wr_low[t],
               wr_high[t]
               ));
    end
    snap.checked = 1;
  endfunction

  // Whether the histograms of a snapshot would differ with samples taken
  // shift cycles later or edges applied edge_lead cycles early
  function bit shift_changes(stk_nat_tb_snap snap, int shift, int edge_lead = 0);
    longint hist[NUM_TENANTS][HIST_BINS];
    expected_hist(snap.start, snap.access - 1, hist, SAMPLE_DELAY + shift, edge_lead);
    return hist != snap.hist;
  endfunction

  // Counts the snapshots that a sample taken one cycle earlier or later, or
  // an edge applied one cycle early, would have changed. A run where these
  // are zero has not probed the snapshot boundaries.
  function void boundary_reach(output int unsigned early, output int unsigned late,
                               output int unsigned edge_early, output longint line_spread);
    early       = 0;
    late        = 0;
    edge_early  = 0;
    line_spread = 0;
    foreach (snaps[i]) begin
      longint rd_low [NUM_TENANTS];
      longint rd_high[NUM_TENANTS];
      longint wr_low [NUM_TENANTS];
      longint wr_high[NUM_TENANTS];
      if (shift_changes(snaps[i], -1)) early++;
      if (shift_changes(snaps[i], 1)) late++;
      if (shift_changes(snaps[i], 0, 1)) edge_early++;
      line_bounds(snaps[i].start, snaps[i].access - 1, rd_low, rd_high, wr_low, wr_high);
      foreach (rd_low[t]) line_spread += rd_high[t] - rd_low[t] + wr_high[t] - wr_low[t];
    end
  endfunction

  function void check_all();
    foreach (snaps[i]) if (!snaps[i].checked) check_snap(snaps[i]);
  endfunction

  // Taken once every request has its response. The intervals closed by a
  // CLEAR and the final one cover every event since reset, so their sums
  // must equal the counts of the requests exactly.
  task check_end(string what);
    stk_nat_tb_snap final_snap;
    longint         rd_sum            [NUM_TENANTS];
    longint         wr_sum            [NUM_TENANTS];
    longint         hist_sum          [NUM_TENANTS] [HIST_BINS];
    longint         rd_total          [NUM_TENANTS];
    longint         wr_total          [NUM_TENANTS];
    longint         hist_all          [NUM_TENANTS] [HIST_BINS];
    longint         samples;
    int unsigned    mismatches_before;

    mismatches_before = mismatches;
    take(0, {what, " final snapshot"}, final_snap);
    check_edges(what);
    check_all();

    foreach (rd_sum[t]) begin
      rd_sum[t]   = 0;
      wr_sum[t]   = 0;
      rd_total[t] = 0;
      wr_total[t] = 0;
      foreach (hist_sum[t][b]) hist_sum[t][b] = 0;
    end
    foreach (snaps[i]) begin
      if (!snaps[i].clear && snaps[i] != final_snap) continue;
      foreach (rd_sum[t]) begin
        rd_sum[t] += snaps[i].rd_lines[t];
        wr_sum[t] += snaps[i].wr_lines[t];
        foreach (hist_sum[t][b]) hist_sum[t][b] += snaps[i].hist[t][b];
      end
    end
    samples = 0;
    foreach (records[i]) begin
      stk_nat_tb_crec rec;
      rec = records[i];
      if (rec.rsp < 0)
        report($sformatf("%s: a request sent at cycle %0d has no response", what, rec.send));
      if (!rec.write) samples++;
      if (!rec.in_window) continue;
      if (rec.write) wr_total[rec.tenant]++;
      else rd_total[rec.tenant]++;
    end
    expected_hist(0, FOREVER, hist_all);
    foreach (rd_sum[t]) begin
      if (rd_sum[t] != rd_total[t])
        report($sformatf(
               "%s: RD_LINES[%0d] summed over the intervals is %0d, %0d read lines admitted",
               what,
               t,
               rd_sum[t],
               rd_total[t]
               ));
      if (wr_sum[t] != wr_total[t])
        report($sformatf(
               "%s: WR_LINES[%0d] summed over the intervals is %0d, %0d write lines admitted",
               what,
               t,
               wr_sum[t],
               wr_total[t]
               ));
      foreach (hist_sum[t][b])
      if (hist_sum[t][b] != hist_all[t][b])
        report($sformatf(
               "%s: HIST[%0d][%0d] summed over the intervals is %0d, reference %0d",
               what,
               t,
               b,
               hist_sum[t][b],
               hist_all[t][b]
               ));
    end
    if (mismatches == mismatches_before)
      stk_tb_log::info($sformatf(
                       "%s: tenant counters and histograms match, %0d requests, %0d latency samples, %0d snapshots",
                       what,
                       records.size(),
                       samples,
                       snaps.size()
                       ));
  endtask
endclass
