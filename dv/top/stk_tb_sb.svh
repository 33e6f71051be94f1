// ============================================================================
// stk_tb_sb.svh
// Transaction-level memory model and scoreboard
// ============================================================================

// ---- One line of a write, as the line model sees it ------------------------

class stk_tb_wline;
  stk_tb_axi_txn txn;
  int unsigned   port;
  int unsigned   serial;
  longint        arrive;
  longint        b_cycle;
  stk_data_t     data;
  stk_strb_t     mask;
  bit            full;
endclass

// ---- One line of a read and the values it may return -----------------------

class stk_tb_rcheck;
  stk_tb_axi_txn txn;
  bit            in_window;
  stk_data_t     source_data[$];
  stk_strb_t     source_mask[$];
  stk_strb_t     free_mask;
  bit            may_error;
  bit            may_okay;
  bit            phy_fault;
endclass

// ---- Model of one host line ------------------------------------------------

class stk_tb_lstate;
  longint unsigned line;
  int unsigned     tenant;
  int unsigned     channel;
  int unsigned     key;
  stk_data_t       base_data;
  stk_strb_t       base_known;
  bit              base_poison;
  bit              base_unknown;
  stk_tb_wline     writes       [$];
  stk_tb_rcheck    readers      [$];
endclass

// ---- Latency and traffic counters ------------------------------------------

class stk_tb_stats;
  int unsigned latency[NUM_TENANTS][$];

  function void add_latency(int unsigned tenant, int unsigned cycles);
    latency[tenant].push_back(cycles);
  endfunction

  function void clear();
    foreach (latency[t]) latency[t].delete();
  endfunction

  function int unsigned percentile(int unsigned tenant, int unsigned percent);
    int unsigned sorted[$];
    int unsigned index;
    sorted = latency[tenant];
    if (sorted.size() == 0) return 0;
    sorted.sort();
    index = (sorted.size() * percent + 99) / 100;
    if (index > 0) index--;
    return sorted[index];
  endfunction

  function void report();
    $display("INFO    read latency per tenant, AR accepted to first R beat (cycles)");
    $display("INFO      tenant      reads     mean      p50      p99      max");
    foreach (latency[t]) begin
      longint sum;
      if (latency[t].size() == 0) continue;
      sum = 0;
      foreach (latency[t][i]) sum += latency[t][i];
      $display("INFO      %6d %10d %8.1f %8d %8d %8d", t, latency[t].size(),
               real'(sum) / latency[t].size(), percentile(t, 50), percentile(t, 99), percentile(
               t, 100));
    end
  endfunction
endclass

// ---- Read latency sample, as the tenant histograms take it ------------------

typedef struct {
  int unsigned tenant;
  longint      cycles;
  bit          admitted;
} stk_tb_lat_t;

// ---- Scoreboard --------------------------------------------------------------

class stk_tb_sb;
  stk_tb_map    map;
  stk_tb_stats  stats;
  stk_tb_lstate lines[longint unsigned];
  stk_tb_lstate by_cell[longint unsigned];
  bit           dirty[longint unsigned];
  stk_tb_lstate fold_list                 [          $];
  bit           background_unknown;

  longint       count_read_lines;
  longint       count_write_lines;
  longint       count_checked_bytes;
  longint       count_error_beats;
  longint       count_decerr_beats;
  longint       count_fault_beats;

  // Lines admitted per tenant and read latency samples, since the last reset
  longint       tenant_rd_lines           [NUM_TENANTS];
  longint       tenant_wr_lines           [NUM_TENANTS];
  stk_tb_lat_t  lat_samples               [          $];

  function new(stk_tb_map map, stk_tb_stats stats);
    this.map   = map;
    this.stats = stats;
    clear_tenant_counts();
  endfunction

  function void clear_tenant_counts();
    foreach (tenant_rd_lines[t]) begin
      tenant_rd_lines[t] = 0;
      tenant_wr_lines[t] = 0;
    end
    lat_samples.delete();
  endfunction

  function longint unsigned index_of(int unsigned tenant, longint unsigned line);
    return (longint'(tenant) << 40) | line;
  endfunction

  function stk_tb_lstate state_of(int unsigned tenant, longint unsigned line, stk_tb_phys_t phys);
    longint unsigned index;
    stk_tb_lstate    state;
    index = index_of(tenant, line);
    if (lines.exists(index)) return lines[index];
    state = new();
    state.line = line;
    state.tenant = tenant;
    state.channel = phys.channel;
    state.key = stk_tb_key(phys.bank_group, phys.bank, phys.row, phys.column);
    state.base_data = stk_tb_background(phys.channel, state.key);
    state.base_known = background_unknown ? '0 : '1;
    state.base_unknown = background_unknown;
    lines[index] = state;
    by_cell[(longint'(phys.channel)<<32)|state.key] = state;
    return state;
  endfunction

  function stk_tb_lstate find(int unsigned tenant, longint unsigned line);
    stk_tb_phys_t phys;
    phys = map.decode_line(tenant, line);
    if (!phys.in_window) return null;
    return state_of(tenant, line, phys);
  endfunction

  // ---- Ordering between writes -------------------------------------------------
  // later is admitted after earlier when both come from one port in AW order,
  // or when earlier's B was received before later's data was complete.

  function bit known_after(stk_tb_wline later, stk_tb_wline earlier);
    if (later.port == earlier.port && later.serial > earlier.serial) return 1;
    if (earlier.b_cycle >= 0 && earlier.b_cycle < later.arrive) return 1;
    return 0;
  endfunction

  // ---- Write events ------------------------------------------------------------

  function void aw_accept(stk_tb_axi_txn txn, longint cycle);
    foreach (txn.lines[i]) begin
      if (txn.lines[i].phys.in_window) begin
        void'(state_of(txn.tenant, txn.lines[i].line, txn.lines[i].phys));
        dirty[index_of(txn.tenant, txn.lines[i].line)] = 1;
      end
    end
  endfunction

  function void write_line(stk_tb_axi_txn txn, int index, longint cycle);
    stk_tb_line   entry;
    stk_tb_wline  wline;
    stk_tb_lstate state;
    entry = txn.lines[index];
    if (!entry.phys.in_window) return;
    state         = state_of(txn.tenant, entry.line, entry.phys);
    wline         = new();
    wline.txn     = txn;
    wline.port    = txn.port;
    wline.serial  = txn.serial;
    wline.arrive  = cycle;
    wline.b_cycle = -1;
    wline.data    = entry.data;
    wline.mask    = entry.mask;
    wline.full    = (entry.mask == '1);
    state.writes.push_back(wline);
    count_write_lines++;
    foreach (state.readers[i]) begin
      state.readers[i].source_data.push_back(wline.data);
      state.readers[i].source_mask.push_back(wline.mask);
      if (wline.full) state.readers[i].may_okay = 1;
    end
  endfunction

  function void write_response(stk_tb_axi_txn txn, stk_resp_e resp, longint cycle);
    stk_resp_e expected;
    expected = txn.outside ? RESP_DECERR : RESP_OKAY;
    if (resp != expected) begin
      stk_tb_log::error($sformatf(
                        "BRESP %s, expected %s, for %s", resp.name(), expected.name(), txn.text()));
    end
    foreach (txn.lines[i]) begin
      stk_tb_lstate state;
      if (!txn.lines[i].phys.in_window) continue;
      tenant_wr_lines[txn.tenant] += txn.lines[i].requests;
      state = state_of(txn.tenant, txn.lines[i].line, txn.lines[i].phys);
      foreach (state.writes[j]) begin
        if (state.writes[j].txn == txn) state.writes[j].b_cycle = cycle;
      end
      fold_list.push_back(state);
    end
  endfunction

  // ---- Read events -------------------------------------------------------------

  function void ar_accept(stk_tb_axi_txn txn, longint cycle);
    foreach (txn.lines[i]) begin
      stk_tb_rcheck check;
      check = new();
      check.txn = txn;
      check.in_window = txn.lines[i].phys.in_window;
      if (check.in_window) begin
        stk_tb_lstate state;
        tenant_rd_lines[txn.tenant] += check.txn.lines[i].requests;
        state = state_of(txn.tenant, txn.lines[i].line, txn.lines[i].phys);
        snapshot(state, check, cycle);
        state.readers.push_back(check);
      end
      txn.lines[i].check = check;
      count_read_lines++;
    end
  endfunction

  // Values a read accepted at 'cycle' may return, byte by byte. A write whose
  // B came before the AR hides the base and every write it is known to follow.
  function void snapshot(stk_tb_lstate state, stk_tb_rcheck check, longint cycle);
    stk_strb_t before_mask;
    bit        full_before;
    bit        full_any;
    before_mask = '0;
    full_before = 0;
    full_any = 0;
    foreach (state.writes[i]) begin
      if (state.writes[i].b_cycle >= 0 && state.writes[i].b_cycle < cycle) begin
        before_mask = before_mask | state.writes[i].mask;
        if (state.writes[i].full) full_before = 1;
      end
      if (state.writes[i].full) full_any = 1;
    end
    foreach (state.writes[i]) begin
      stk_strb_t hidden;
      hidden = '0;
      foreach (state.writes[j]) begin
        if (j != i && state.writes[j].b_cycle >= 0 && state.writes[j].b_cycle < cycle &&
            known_after(
                state.writes[j], state.writes[i]
            )) begin
          hidden = hidden | state.writes[j].mask;
        end
      end
      if ((state.writes[i].mask & ~hidden) != '0) begin
        check.source_data.push_back(state.writes[i].data);
        check.source_mask.push_back(state.writes[i].mask & ~hidden);
      end
    end
    check.source_data.push_back(state.base_data);
    check.source_mask.push_back(state.base_known & ~before_mask);
    check.free_mask = ~state.base_known & ~before_mask;
    check.may_error = (state.base_poison || state.base_unknown) && !full_before;
    check.may_okay  = !state.base_poison || state.base_unknown || full_any;
  endfunction

  function void read_beat(stk_tb_axi_txn txn, int unsigned beat, stk_axi_r_t r, longint cycle);
    stk_tb_line   entry;
    stk_tb_rcheck check;
    entry = txn.lines[txn.beat_line[beat]];
    check = entry.check;
    if (beat == 0) stats.add_latency(txn.tenant, int'(cycle - txn.t_addr));
    if (beat == txn.len) begin
      stk_tb_lat_t sample;
      sample.tenant   = txn.tenant;
      sample.cycles   = cycle - txn.t_addr;
      sample.admitted = 0;
      foreach (txn.lines[i]) if (txn.lines[i].phys.in_window) sample.admitted = 1;
      lat_samples.push_back(sample);
    end

    if (!check.in_window) begin
      count_decerr_beats++;
      if (r.resp != RESP_DECERR) begin
        stk_tb_log::error($sformatf(
                          "RRESP %s on beat %0d, expected DECERR (outside window), %s",
                          r.resp.name(),
                          beat,
                          txn.text()
                          ));
      end
      return;
    end

    case (r.resp)
      RESP_OKAY: begin
        if (!check.may_okay) begin
          stk_tb_log::error(
              $sformatf(
              "RRESP OKAY on beat %0d of a poisoned line 0x%0h, %s", beat, entry.line, txn.text()));
        end
        for (int lane = int'(txn.lane_low[beat]); lane <= int'(txn.lane_high[beat]); lane++) begin
          bit match;
          match = check.free_mask[lane];
          for (int s = 0; s < check.source_data.size() && !match; s++) begin
            if (check.source_mask[s][lane] &&
                check.source_data[s][lane*8+:8] == r.data[lane*8+:8]) begin
              match = 1;
            end
          end
          count_checked_bytes++;
          if (!match) begin
            string expected;
            expected = "";
            for (int s = 0; s < check.source_data.size(); s++) begin
              if (check.source_mask[s][lane]) begin
                expected = {expected, $sformatf(" 0x%02h", check.source_data[s][lane*8+:8])};
              end
            end
            stk_tb_log::error($sformatf(
                              "read data mismatch: line 0x%0h byte %0d beat %0d got 0x%02h, allowed%s; %s",
                              entry.line,
                              lane,
                              beat,
                              r.data[lane*8+:8],
                              expected,
                              txn.text()
                              ));
            break;
          end
        end
      end
      RESP_SLVERR: begin
        count_error_beats++;
        if (check.phy_fault) count_fault_beats++;
        if (!check.may_error && !check.phy_fault) begin
          stk_tb_log::error($sformatf(
                            "RRESP SLVERR on beat %0d of line 0x%0h that holds good data, %s",
                            beat,
                            entry.line,
                            txn.text()
                            ));
        end
      end
      default: begin
        stk_tb_log::error($sformatf(
                          "RRESP %s on beat %0d of line 0x%0h inside the window, %s",
                          r.resp.name(),
                          beat,
                          entry.line,
                          txn.text()
                          ));
      end
    endcase
  endfunction

  function void read_done(stk_tb_axi_txn txn);
    foreach (txn.lines[i]) begin
      stk_tb_lstate state;
      if (!txn.lines[i].phys.in_window) continue;
      state = state_of(txn.tenant, txn.lines[i].line, txn.lines[i].phys);
      foreach (state.readers[j]) begin
        if (state.readers[j] == txn.lines[i].check) begin
          state.readers.delete(j);
          break;
        end
      end
    end
  endfunction

  // ---- PHY faults ----------------------------------------------------------------
  // A dropped read-valid may hit a host read or the old-data read of an RMW,
  // so the line may read poisoned from then on.

  function void phy_dropped(stk_tb_phy_event_t event_info);
    longint unsigned cell_index;
    cell_index = (longint'(event_info.channel) << 32) | event_info.key;
    if (!by_cell.exists(cell_index)) return;
    foreach (by_cell[cell_index].readers[i]) by_cell[cell_index].readers[i].phy_fault = 1;
    by_cell[cell_index].base_unknown = 1;
  endfunction

  // ---- Folding -----------------------------------------------------------------
  // Writes whose place in the order is settled are merged into the base.

  // Runs after every arrival of the cycle, so a B of this cycle already
  // orders every later arrival.
  function void end_cycle(longint cycle);
    while (fold_list.size() != 0) begin
      stk_tb_lstate state;
      state = fold_list.pop_front();
      fold(state, cycle + 1);
    end
  endfunction

  function void fold(stk_tb_lstate state, longint cycle);
    bit progress;
    do begin
      progress = 0;
      foreach (state.writes[i]) begin
        bit first;
        stk_tb_wline candidate;
        candidate = state.writes[i];
        if (candidate.b_cycle < 0 || candidate.b_cycle >= cycle) continue;
        first = 1;
        foreach (state.writes[j]) begin
          if (j != i && !known_after(state.writes[j], candidate)) first = 0;
        end
        if (first) begin
          apply(state, candidate);
          state.writes.delete(i);
          progress = 1;
          break;
        end
        if (candidate.full) begin
          bit settled;
          settled = 1;
          foreach (state.writes[j]) begin
            if (j != i && !known_after(
                    state.writes[j], candidate
                ) && !known_after(
                    candidate, state.writes[j]
                )) begin
              settled = 0;
            end
          end
          if (settled) begin
            stk_tb_wline keep[$];
            foreach (state.writes[j]) begin
              if (j != i && known_after(state.writes[j], candidate))
                keep.push_back(state.writes[j]);
            end
            apply(state, candidate);
            state.writes = keep;
            progress = 1;
            break;
          end
        end
      end
    end while (progress);
  endfunction

  function void apply(stk_tb_lstate state, stk_tb_wline wline);
    for (int lane = 0; lane < STRB_W; lane++) begin
      if (wline.mask[lane]) state.base_data[lane*8+:8] = wline.data[lane*8+:8];
    end
    state.base_known = state.base_known | wline.mask;
    if (wline.full) begin
      state.base_poison  = 0;
      state.base_unknown = 0;
    end
  endfunction

  // ---- Directed state changes --------------------------------------------------

  function void mark_uncorrectable(int unsigned tenant, longint unsigned line);
    stk_tb_lstate state;
    state = find(tenant, line);
    if (state == null) return;
    if (state.writes.size() != 0) stk_tb_log::error("line marked uncorrectable with writes open");
    state.base_poison = 1;
  endfunction

  // Lines written since the last quiet point lose their value at a reset,
  // because admitted writes may not have reached the stack.
  // A line whose writes the order rules left open holds one of them, so it
  // is unknown after the reset as well, even when written before the last
  // quiet point.
  function void host_reset();
    foreach (lines[index]) begin
      if (lines[index].writes.size() != 0) dirty[index] = 1;
      lines[index].writes.delete();
      lines[index].readers.delete();
      if (dirty.exists(index)) begin
        lines[index].base_known   = '0;
        lines[index].base_unknown = 1;
        lines[index].base_poison  = 0;
      end
    end
    dirty.delete();
    fold_list.delete();
    clear_tenant_counts();
  endfunction

  function void quiet_point();
    dirty.delete();
  endfunction

  function int unsigned open_writes();
    int unsigned count;
    count = 0;
    foreach (lines[index]) count += lines[index].writes.size();
    return count;
  endfunction
endclass
