// ============================================================================
// stk_nat_tb_sb.svh
// Native request, line model and scoreboard
// ============================================================================

typedef class stk_nat_tb_rcheck;
typedef class stk_nat_tb_crec;
typedef class stk_nat_tb_counters;

// ---- One native request ----------------------------------------------------

class stk_nat_tb_req;
  int unsigned            port;
  int unsigned            serial;
  bit                     write;
  longint unsigned        line;
  bit               [7:0] tag;
  int unsigned            tenant;
  bit               [2:0] tenant_field;
  stk_data_t              data;
  stk_strb_t              strb;
  stk_tb_phys_t           phys;
  longint                 send_cycle;
  longint                 rsp_cycle;
  bit                     sent;
  bit                     done;
  bit                     lost;
  stk_nat_status_e        status;
  stk_data_t              rdata;
  stk_nat_tb_rcheck       check;
  stk_nat_tb_crec         crec;

  function new();
    port         = 0;
    serial       = 0;
    write        = 0;
    line         = 0;
    tag          = 0;
    tenant       = 0;
    tenant_field = 0;
    data         = '0;
    strb         = '0;
    phys         = '{default: 0};
    send_cycle   = -1;
    rsp_cycle    = -1;
    sent         = 0;
    done         = 0;
    lost         = 0;
    status       = NAT_OK;
    rdata        = '0;
    check        = null;
    crec         = null;
  endfunction

  function string text();
    return $sformatf(
        "port %0d #%0d %s tag 0x%02h tenant %0d line 0x%0h%s sent %0d",
        port,
        serial,
        write ? "write" : "read",
        tag,
        tenant,
        line,
        phys.in_window ? "" : " (outside)",
        send_cycle
    );
  endfunction
endclass

// ---- One write in the line model -------------------------------------------

class stk_nat_tb_wline;
  stk_nat_tb_req req;
  int unsigned   port;
  int unsigned   serial;
  longint        send;
  longint        rsp;
  stk_data_t     data;
  stk_strb_t     mask;
  bit            full;
endclass

// ---- One read and the values it may return ---------------------------------

class stk_nat_tb_rcheck;
  stk_nat_tb_req req;
  stk_data_t     source_data[$];
  stk_strb_t     source_mask[$];
  stk_strb_t     free_mask;
  bit            may_error;
  bit            may_okay;
  bit            phy_fault;
endclass

// ---- Model of one host line of one tenant ----------------------------------

class stk_nat_tb_lstate;
  longint unsigned  line;
  int unsigned      tenant;
  int unsigned      channel;
  int unsigned      key;
  stk_data_t        base_data;
  stk_strb_t        base_known;
  bit               base_poison;
  bit               base_unknown;
  stk_nat_tb_wline  writes       [$];
  stk_nat_tb_rcheck readers      [$];
endclass

// ---- Scoreboard --------------------------------------------------------------

class stk_nat_tb_sb;
  stk_tb_map          map;
  stk_nat_tb_lstate   lines[longint unsigned];
  stk_nat_tb_lstate   by_cell[longint unsigned];
  bit                 dirty[longint unsigned];
  stk_nat_tb_lstate   fold_list                 [          $];

  longint             count_read_lines;
  longint             count_write_lines;
  longint             count_checked_bytes;
  longint             count_poison;
  longint             count_decerr;
  longint             count_fault;
  int unsigned        latency                   [NUM_TENANTS] [$];
  stk_nat_tb_counters counters;

  function new(stk_tb_map map);
    this.map            = map;
    count_read_lines    = 0;
    count_write_lines   = 0;
    count_checked_bytes = 0;
    count_poison        = 0;
    count_decerr        = 0;
    count_fault         = 0;
    counters            = null;
  endfunction

  function longint unsigned index_of(int unsigned tenant, longint unsigned line);
    return (longint'(tenant) << 40) | line;
  endfunction

  function stk_nat_tb_lstate state_of(int unsigned tenant, longint unsigned line,
                                      stk_tb_phys_t phys);
    longint unsigned  index;
    stk_nat_tb_lstate state;
    index = index_of(tenant, line);
    if (lines.exists(index)) return lines[index];
    state = new();
    state.line = line;
    state.tenant = tenant;
    state.channel = phys.channel;
    state.key = stk_tb_key(phys.bank_group, phys.bank, phys.row, phys.column);
    state.base_data = stk_tb_background(phys.channel, state.key);
    state.base_known = '1;
    state.base_poison = 0;
    state.base_unknown = 0;
    lines[index] = state;
    by_cell[(longint'(phys.channel)<<32)|state.key] = state;
    return state;
  endfunction

  function stk_nat_tb_lstate find(int unsigned tenant, longint unsigned line);
    stk_tb_phys_t phys;
    phys = map.decode_line(tenant, line);
    if (!phys.in_window) return null;
    return state_of(tenant, line, phys);
  endfunction

  // ---- Native order ------------------------------------------------------------
  // Requests of one port to one line of one tenant keep their send order. A
  // request sent after another port's write response was delivered follows
  // that write. Every other pair is free.

  function bit known_after(stk_nat_tb_wline later, stk_nat_tb_wline earlier);
    if (later.port == earlier.port && later.serial > earlier.serial) return 1;
    if (earlier.rsp >= 0 && earlier.rsp < later.send) return 1;
    return 0;
  endfunction

  function bit before_read(stk_nat_tb_wline write, stk_nat_tb_req read);
    if (write.port == read.port && write.serial < read.serial) return 1;
    if (write.rsp >= 0 && write.rsp < read.send_cycle) return 1;
    return 0;
  endfunction

  // ---- Requests sent -------------------------------------------------------------

  function void sent(stk_nat_tb_req req);
    stk_nat_tb_lstate state;
    if (counters != null) req.crec = counters.sent(req);
    if (!req.phys.in_window) return;
    state = state_of(req.tenant, req.line, req.phys);
    if (req.write) begin
      stk_nat_tb_wline wline;
      wline        = new();
      wline.req    = req;
      wline.port   = req.port;
      wline.serial = req.serial;
      wline.send   = req.send_cycle;
      wline.rsp    = -1;
      wline.data   = req.data;
      wline.mask   = req.strb;
      wline.full   = (req.strb == '1);
      state.writes.push_back(wline);
      dirty[index_of(req.tenant, req.line)] = 1;
      count_write_lines++;
      // A read of another port still outstanding may or may not see it.
      foreach (state.readers[i]) begin
        if (state.readers[i].req.port == req.port) continue;
        state.readers[i].source_data.push_back(wline.data);
        state.readers[i].source_mask.push_back(wline.mask);
        if (wline.full) state.readers[i].may_okay = 1;
      end
    end else begin
      stk_nat_tb_rcheck check;
      check     = new();
      check.req = req;
      snapshot(state, check);
      req.check = check;
      state.readers.push_back(check);
      count_read_lines++;
    end
  endfunction

  // Values a read may return, byte by byte. A write ordered before the read
  // hides the base and every write it is known to follow.
  function void snapshot(stk_nat_tb_lstate state, stk_nat_tb_rcheck check);
    stk_strb_t before_mask;
    bit        full_before;
    bit        full_any;
    before_mask = '0;
    full_before = 0;
    full_any    = 0;
    foreach (state.writes[i]) begin
      if (before_read(state.writes[i], check.req)) begin
        before_mask = before_mask | state.writes[i].mask;
        if (state.writes[i].full) full_before = 1;
      end
      if (state.writes[i].full) full_any = 1;
    end
    foreach (state.writes[i]) begin
      stk_strb_t hidden;
      hidden = '0;
      foreach (state.writes[j]) begin
        if (j != i && before_read(
                state.writes[j], check.req
            ) && known_after(
                state.writes[j], state.writes[i]
            ))
          hidden = hidden | state.writes[j].mask;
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
    check.phy_fault = 0;
  endfunction

  // ---- Responses -------------------------------------------------------------------

  function void response(stk_nat_tb_req req, stk_nat_rsp_t rsp, longint cycle);
    stk_nat_tb_lstate state;
    if (req.crec != null) req.crec.rsp = cycle;
    if (!req.phys.in_window) begin
      count_decerr++;
      if (rsp.status != NAT_DECERR)
        stk_tb_log::error(
            $sformatf(
            "status %s, expected NAT_DECERR (outside window), %s", rsp.status.name(), req.text()));
      if (rsp.data != '0)
        stk_tb_log::error({"NAT_DECERR response with non-zero data, ", req.text()});
      return;
    end
    state = state_of(req.tenant, req.line, req.phys);
    if (req.write) begin
      if (rsp.status != NAT_OK)
        stk_tb_log::error($sformatf(
                          "write status %s, expected NAT_OK, %s", rsp.status.name(), req.text()));
      if (rsp.data != '0) stk_tb_log::error({"write response with non-zero data, ", req.text()});
      foreach (state.writes[i]) if (state.writes[i].req == req) state.writes[i].rsp = cycle;
      fold_list.push_back(state);
      return;
    end

    latency[req.tenant].push_back(int'(cycle - req.send_cycle));
    case (rsp.status)
      NAT_OK: begin
        if (!req.check.may_okay)
          stk_tb_log::error($sformatf("NAT_OK from a poisoned line, %s", req.text()));
        check_data(req, rsp.data);
      end
      NAT_POISON: begin
        count_poison++;
        if (req.check.phy_fault) count_fault++;
        if (!req.check.may_error && !req.check.phy_fault)
          stk_tb_log::error($sformatf("NAT_POISON from a line that holds good data, %s", req.text()
                            ));
      end
      default:
      stk_tb_log::error(
          $sformatf("status %s for a line inside the window, %s", rsp.status.name(), req.text()));
    endcase
    foreach (state.readers[i]) begin
      if (state.readers[i] == req.check) begin
        state.readers.delete(i);
        break;
      end
    end
  endfunction

  function void check_data(stk_nat_tb_req req, stk_data_t data);
    stk_nat_tb_rcheck check;
    check = req.check;
    for (int lane = 0; lane < STRB_W; lane++) begin
      bit match;
      match = check.free_mask[lane];
      for (int s = 0; s < check.source_data.size() && !match; s++) begin
        if (check.source_mask[s][lane] && check.source_data[s][lane*8+:8] == data[lane*8+:8])
          match = 1;
      end
      count_checked_bytes++;
      if (!match) begin
        string allowed;
        allowed = "";
        for (int s = 0; s < check.source_data.size(); s++) begin
          if (check.source_mask[s][lane])
            allowed = {allowed, $sformatf(" 0x%02h", check.source_data[s][lane*8+:8])};
        end
        stk_tb_log::error($sformatf(
                          "read data mismatch: byte %0d got 0x%02h, allowed%s; %s",
                          lane,
                          data[lane*8+:8],
                          allowed,
                          req.text()
                          ));
        break;
      end
    end
  endfunction

  // ---- PHY faults --------------------------------------------------------------------
  // A dropped read-valid may hit a host read or the old-data read of an RMW,
  // so the line may read poisoned from then on.

  function void phy_dropped(stk_tb_phy_event_t event_info);
    longint unsigned cell_index;
    cell_index = (longint'(event_info.channel) << 32) | event_info.key;
    if (!by_cell.exists(cell_index)) return;
    foreach (by_cell[cell_index].readers[i]) by_cell[cell_index].readers[i].phy_fault = 1;
    by_cell[cell_index].base_unknown = 1;
  endfunction

  // ---- Folding -------------------------------------------------------------------------

  function void end_cycle(longint cycle);
    while (fold_list.size() != 0) fold(fold_list.pop_front(), cycle + 1);
  endfunction

  function void fold(stk_nat_tb_lstate state, longint cycle);
    bit progress;
    do begin
      progress = 0;
      foreach (state.writes[i]) begin
        bit              first;
        stk_nat_tb_wline candidate;
        candidate = state.writes[i];
        if (candidate.rsp < 0 || candidate.rsp >= cycle) continue;
        first = 1;
        foreach (state.writes[j]) if (j != i && !known_after(state.writes[j], candidate)) first = 0;
        if (first) begin
          apply(state, candidate);
          state.writes.delete(i);
          progress = 1;
          break;
        end

        // A full write ordered against every other write settles the line
        // even when older writes of two ports are still unordered.
        if (candidate.full) begin
          bit settled;
          settled = 1;
          foreach (state.writes[j]) begin
            if (j != i && !known_after(
                    state.writes[j], candidate
                ) && !known_after(
                    candidate, state.writes[j]
                ))
              settled = 0;
          end
          if (settled) begin
            stk_nat_tb_wline keep[$];
            foreach (state.writes[j])
            if (j != i && known_after(state.writes[j], candidate)) keep.push_back(state.writes[j]);
            apply(state, candidate);
            state.writes = keep;
            progress = 1;
            break;
          end
        end
      end
    end while (progress);
  endfunction

  function void apply(stk_nat_tb_lstate state, stk_nat_tb_wline wline);
    for (int lane = 0; lane < STRB_W; lane++)
    if (wline.mask[lane]) state.base_data[lane*8+:8] = wline.data[lane*8+:8];
    state.base_known = state.base_known | wline.mask;
    if (wline.full) begin
      state.base_poison  = 0;
      state.base_unknown = 0;
    end
  endfunction

  // ---- Directed state changes ----------------------------------------------------------

  function void mark_uncorrectable(int unsigned tenant, longint unsigned line);
    stk_nat_tb_lstate state;
    state = find(tenant, line);
    if (state == null) return;
    if (state.writes.size() != 0) stk_tb_log::error("line marked uncorrectable with writes open");
    state.base_poison = 1;
  endfunction

  // Lines written since the last quiet point lose their value at a reset,
  // because an admitted write may not have reached the stack.
  function void host_reset();
    foreach (lines[index]) begin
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

  function void report_latency();
    $display("INFO    read latency per tenant, request sent to response (cycles)");
    $display("INFO      tenant      reads     mean      p99      max");
    foreach (latency[t]) begin
      int unsigned sorted[$];
      longint      sum;
      int unsigned index;
      if (latency[t].size() == 0) continue;
      sorted = latency[t];
      sorted.sort();
      sum = 0;
      foreach (sorted[i]) sum += sorted[i];
      index = (sorted.size() * 99 + 99) / 100;
      if (index > 0) index--;
      $display("INFO      %6d %10d %8.1f %8d %8d", t, sorted.size(), real'(sum) / sorted.size(),
               sorted[index], sorted[sorted.size()-1]);
    end
  endfunction
endclass
