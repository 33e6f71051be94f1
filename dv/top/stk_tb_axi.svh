// ============================================================================
// stk_tb_axi.svh
// AXI4 transactions, traffic generator and master agent
// ============================================================================

typedef class stk_tb_sb;
typedef class stk_tb_rcheck;

// ---- One line of a burst ---------------------------------------------------

class stk_tb_line;
  longint unsigned line;
  stk_tb_phys_t    phys;
  stk_data_t       data;
  stk_strb_t       mask;
  int              last_beat;
  int unsigned     requests;
  stk_tb_rcheck    check;
endclass

// ---- Transaction -----------------------------------------------------------

class stk_tb_axi_txn;
  static int unsigned       next_serial;

  int unsigned              serial;
  int unsigned              port;
  bit                       write;
  bit                 [7:0] id;
  bit                 [7:0] user;
  longint unsigned          addr;
  int unsigned              len;
  int unsigned              size;
  bit                 [1:0] burst;
  bit                       lock;
  bit                 [3:0] cache;
  bit                 [2:0] prot;
  bit                 [3:0] qos;
  int unsigned              tenant;

  stk_data_t                wdata       [$];
  stk_strb_t                wstrb       [$];
  int unsigned              lane_low    [$];
  int unsigned              lane_high   [$];
  int                       beat_line   [$];
  stk_tb_line               lines       [$];
  bit                       outside;

  int unsigned              w_delay;
  longint                   t_addr;
  longint                   t_w_last;
  longint                   t_first_r;
  longint                   t_b;
  int unsigned              beats_sent;
  int unsigned              beats_seen;
  stk_resp_e                rresp       [$];
  stk_data_t                rdata       [$];
  stk_resp_e                bresp;
  bit                       done;

  function new();
    serial = next_serial++;
    t_addr = -1;
    t_w_last = -1;
    t_first_r = -1;
    t_b = -1;
  endfunction

  function string text();
    return $sformatf(
        "%s port %0d id 0x%02h addr 0x%010h len %0d size %0d %s user 0x%02h",
        write ? "write" : "read",
        port,
        id,
        addr,
        len,
        size,
        (burst == AXI_BURST_INCR) ? "INCR" : (burst == AXI_BURST_WRAP) ? "WRAP" : "FIXED",
        user
    );
  endfunction

  // Beat addresses, active lanes and line requests, by the AXI burst rules
  function void plan(stk_tb_map map, stk_tb_rng rng, int unsigned partial_percent);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned total;
    longint unsigned wrap_low;
    longint unsigned beat_address;
    bytes = longint'(1) << size;
    aligned = (addr / bytes) * bytes;
    total = bytes * (len + 1);
    wrap_low = (addr / total) * total;
    tenant = map.tenant_of(port, user);
    lines.delete();
    beat_line.delete();
    for (int unsigned n = 0; n <= len; n++) begin
      longint unsigned line_number;
      int found;
      case (burst)
        AXI_BURST_FIXED: beat_address = addr;
        AXI_BURST_WRAP: begin
          beat_address = addr + n * bytes;
          if (beat_address >= wrap_low + total) beat_address -= total;
        end
        default: beat_address = (n == 0) ? addr : aligned + n * bytes;
      endcase
      lane_low.push_back(beat_address % 64);
      lane_high.push_back(((beat_address / bytes) * bytes) % 64 + bytes - 1);
      line_number = beat_address >> 6;
      found = -1;
      // a FIXED read is one line request per beat
      if (!(burst == AXI_BURST_FIXED && !write)) begin
        foreach (lines[i]) if (lines[i].line == line_number) found = i;
      end
      if (found < 0) begin
        stk_tb_line entry;
        entry = new();
        entry.line = line_number;
        entry.phys = map.decode_line(tenant, line_number);
        entry.data = '0;
        entry.mask = '0;
        entry.requests = 0;
        lines.push_back(entry);
        found = lines.size() - 1;
        if (!entry.phys.in_window) outside = 1;
      end
      // A line request is a run of consecutive beats in one line, so a WRAP
      // burst that comes back to its first line requests that line again
      if (n == 0 || beat_line[n-1] != found || (burst == AXI_BURST_FIXED && !write)) begin
        lines[found].requests++;
      end
      beat_line.push_back(found);
    end

    if (write) begin
      for (int unsigned n = 0; n <= len; n++) begin
        stk_data_t  data;
        stk_strb_t  strb;
        stk_tb_line entry;
        data = rng.data();
        strb = '0;
        for (int lane = lane_low[n]; lane <= int'(lane_high[n]); lane++) strb[lane] = 1;
        if (rng.chance(partial_percent)) strb = strb & rng.strb();
        wdata.push_back(data);
        wstrb.push_back(strb);
        entry = lines[beat_line[n]];
        for (int lane = 0; lane < STRB_W; lane++) begin
          if (strb[lane]) entry.data[lane*8+:8] = data[lane*8+:8];
        end
        entry.mask = entry.mask | strb;
        entry.last_beat = n;
      end
    end
  endfunction
endclass

// ---- Traffic generator -----------------------------------------------------

class stk_tb_traffic;
  int unsigned     read_percent          = 50;
  int unsigned     partial_percent       = 15;
  int unsigned     narrow_percent        = 10;
  int unsigned     wrap_percent          = 10;
  int unsigned     fixed_percent         = 5;
  int unsigned     outside_percent       = 2;
  int unsigned     unaligned_percent     = 10;
  int unsigned     max_len               = 15;
  int unsigned     long_percent          = 5;
  int unsigned     id_count              = 16;
  int unsigned     w_delay_max           = 4;
  int unsigned     tenants          [$];
  longint unsigned region_start          = 0;
  longint unsigned region_lines          = 4096;

  function new();
    for (int t = 0; t < NUM_TENANTS; t++) tenants.push_back(t);
  endfunction

  function stk_tb_axi_txn make(int unsigned port, stk_tb_map map, stk_tb_rng rng);
    stk_tb_axi_txn   txn;
    int unsigned     tenant;
    stk_tb_tenant    window;
    longint unsigned line;
    longint unsigned span;
    int unsigned     pick;
    txn = new();
    txn.port  = port;
    txn.write = !rng.chance(read_percent);
    txn.id    = 8'(rng.below(id_count));
    txn.lock  = rng.chance(3);
    txn.cache = 4'(rng.next32());
    txn.prot  = 3'(rng.next32());
    txn.qos   = 4'(rng.next32());

    if (map.setup.port_from_user[port]) begin
      tenant   = tenants[rng.below(tenants.size())];
      txn.user = {5'(rng.next32()), 3'(tenant)};
    end else begin
      tenant   = map.setup.port_tenant[port];
      txn.user = 8'(rng.next32());
    end
    window = map.setup.tenant[tenant];
    span   = (region_lines < window.lines()) ? region_lines : window.lines();
    line   = window.base_line + (region_start + rng.below(span)) % window.lines();
    if (rng.chance(outside_percent)) line = line + window.lines() * rng.range(1, 3);

    txn.size = rng.chance(narrow_percent) ? rng.below(6) : 6;
    pick = rng.below(100);
    if (pick < wrap_percent) txn.burst = AXI_BURST_WRAP;
    else if (pick < wrap_percent + fixed_percent) txn.burst = AXI_BURST_FIXED;
    else txn.burst = AXI_BURST_INCR;

    txn.addr = line << 6;
    case (txn.burst)
      AXI_BURST_WRAP: begin
        txn.len  = (2 << rng.below(4)) - 1;
        txn.addr = txn.addr + (rng.below(64) & ~((1 << txn.size) - 1));
      end
      AXI_BURST_FIXED: begin
        txn.len = rng.below(max_len < 15 ? max_len + 1 : 16);
        if (rng.chance(unaligned_percent)) txn.addr = txn.addr + rng.below(64);
        else txn.addr = txn.addr + (rng.below(64) & ~((1 << txn.size) - 1));
      end
      default: begin
        longint unsigned room;
        longint unsigned bytes;
        int unsigned     limit;
        if (rng.chance(unaligned_percent)) txn.addr = txn.addr + rng.below(64);
        else txn.addr = txn.addr + (rng.below(64) & ~((1 << txn.size) - 1));
        bytes = longint'(1) << txn.size;
        room  = (4096 - ((txn.addr / bytes) * bytes) % 4096) / bytes;
        limit = rng.chance(long_percent) ? 255 : max_len;
        if (longint'(limit) + 1 > room) limit = int'(room) - 1;
        txn.len = rng.below(limit + 1);
      end
    endcase
    txn.w_delay = rng.below(w_delay_max + 1);
    txn.plan(map, rng, partial_percent);
    return txn;
  endfunction
endclass

// ---- Master agent ----------------------------------------------------------

class stk_tb_axi_master;
  int unsigned   port;
  stk_tb_rng     rng;
  stk_tb_sb      sb;

  stk_tb_axi_txn aw_queue       [$];
  stk_tb_axi_txn w_queue        [$];
  stk_tb_axi_txn b_queue        [$];
  stk_tb_axi_txn ar_queue       [$];
  stk_tb_axi_txn r_queue        [$];
  stk_tb_axi_txn r_current;

  stk_axi_req_t  req;
  stk_axi_rsp_t  last_rsp;
  bit            b_stalled;
  bit            r_stalled;

  int unsigned   aw_gap_percent      = 10;
  int unsigned   ar_gap_percent      = 10;
  int unsigned   w_gap_percent       = 10;
  int unsigned   b_ready_percent     = 80;
  int unsigned   r_ready_percent     = 80;
  bit            hold_w;

  longint        last_progress;

  function new(int unsigned port, longint unsigned seed, stk_tb_sb sb);
    this.port = port;
    this.sb = sb;
    rng = new(seed);
    req = '0;
  endfunction

  function void push(stk_tb_axi_txn txn);
    if (txn.write) aw_queue.push_back(txn);
    else ar_queue.push_back(txn);
  endfunction

  function int unsigned queued();
    return aw_queue.size() + ar_queue.size();
  endfunction

  function int unsigned outstanding();
    return aw_queue.size() + w_queue.size() + b_queue.size() + ar_queue.size() + r_queue.size();
  endfunction

  function void host_reset();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    ar_queue.delete();
    r_queue.delete();
    r_current = null;
    req = '0;
    b_stalled = 0;
    r_stalled = 0;
  endfunction

  function string pending_text();
    string text;
    text = "";
    if (aw_queue.size()) text = {text, $sformatf(" AW waiting: %s;", aw_queue[0].text())};
    if (w_queue.size())
      text = {text, $sformatf(" W beat %0d of %s;", w_queue[0].beats_sent, w_queue[0].text())};
    if (b_queue.size())
      text = {
        text,
        $sformatf(
            " %0d B outstanding, oldest %s since %0d;",
            b_queue.size(),
            b_queue[0].text(),
            b_queue[0].t_addr
        )
      };
    if (ar_queue.size()) text = {text, $sformatf(" AR waiting: %s;", ar_queue[0].text())};
    if (r_queue.size())
      text = {
        text,
        $sformatf(
            " %0d R outstanding, oldest %s since %0d;",
            r_queue.size(),
            r_queue[0].text(),
            r_queue[0].t_addr
        )
      };
    return text;
  endfunction

  // ---- Drive -------------------------------------------------------------------

  function void drive(longint cycle, output stk_axi_req_t req_o);
    if (!req.aw_valid && aw_queue.size() != 0 && !rng.chance(aw_gap_percent)) begin
      stk_tb_axi_txn txn;
      txn = aw_queue[0];
      req.aw_valid = 1;
      req.aw = '{
          txn.id,
          40'(txn.addr),
          8'(txn.len),
          3'(txn.size),
          txn.burst,
          txn.lock,
          txn.cache,
          txn.prot,
          txn.qos,
          4'(0),
          txn.user
      };
    end

    if (!req.w_valid && w_queue.size() != 0 && !hold_w) begin
      stk_tb_axi_txn txn;
      txn = w_queue[0];
      if (cycle >= txn.t_addr + txn.w_delay && !rng.chance(w_gap_percent)) begin
        req.w_valid = 1;
        req.w.data  = txn.wdata[txn.beats_sent];
        req.w.strb  = txn.wstrb[txn.beats_sent];
        req.w.last  = (txn.beats_sent == txn.len);
      end
    end

    if (!req.ar_valid && ar_queue.size() != 0 && !rng.chance(ar_gap_percent)) begin
      stk_tb_axi_txn txn;
      txn = ar_queue[0];
      req.ar_valid = 1;
      req.ar = '{
          txn.id,
          40'(txn.addr),
          8'(txn.len),
          3'(txn.size),
          txn.burst,
          txn.lock,
          txn.cache,
          txn.prot,
          txn.qos,
          4'(0),
          txn.user
      };
    end

    req.b_ready = rng.chance(b_ready_percent);
    req.r_ready = rng.chance(r_ready_percent);
    req_o = req;
  endfunction

  // ---- Sample --------------------------------------------------------------------

  function void sample (longint cycle, stk_axi_rsp_t rsp);
    // slave must hold a stalled response
    if (b_stalled && (!rsp.b_valid || rsp.b != last_rsp.b)) begin
      stk_tb_log::error($sformatf("port %0d: B changed or dropped while stalled", port));
    end
    if (r_stalled && (!rsp.r_valid || rsp.r != last_rsp.r)) begin
      stk_tb_log::error($sformatf("port %0d: R changed or dropped while stalled", port));
    end
    b_stalled = rsp.b_valid && !req.b_ready;
    r_stalled = rsp.r_valid && !req.r_ready;
    last_rsp  = rsp;

    if (req.aw_valid && rsp.aw_ready) begin
      stk_tb_axi_txn txn;
      txn = aw_queue.pop_front();
      txn.t_addr = cycle;
      w_queue.push_back(txn);
      b_queue.push_back(txn);
      req.aw_valid  = 0;
      last_progress = cycle;
      sb.aw_accept(txn, cycle);
    end

    if (req.w_valid && rsp.w_ready) begin
      stk_tb_axi_txn txn;
      txn = w_queue[0];
      foreach (txn.lines[i]) begin
        if (txn.lines[i].last_beat == int'(txn.beats_sent)) sb.write_line(txn, i, cycle);
      end
      txn.beats_sent++;
      req.w_valid   = 0;
      last_progress = cycle;
      if (txn.beats_sent == txn.len + 1) begin
        txn.t_w_last = cycle;
        void'(w_queue.pop_front());
      end
    end

    if (rsp.b_valid && req.b_ready) begin
      int found;
      found = -1;
      foreach (b_queue[i]) begin
        if (b_queue[i].id == rsp.b.id) begin
          found = i;
          break;
        end
      end
      last_progress = cycle;
      if (found < 0) begin
        stk_tb_log::error($sformatf(
                          "port %0d: B for id 0x%02h with no write outstanding", port, rsp.b.id));
      end else begin
        stk_tb_axi_txn txn;
        txn = b_queue[found];
        b_queue.delete(found);
        if (txn.t_w_last < 0 || txn.t_w_last >= cycle) begin
          stk_tb_log::error($sformatf("port %0d: B before the last W beat of %s", port, txn.text()
                            ));
        end
        txn.bresp = rsp.b.resp;
        txn.t_b   = cycle;
        txn.done  = 1;
        sb.write_response(txn, rsp.b.resp, cycle);
      end
    end

    if (req.ar_valid && rsp.ar_ready) begin
      stk_tb_axi_txn txn;
      txn = ar_queue.pop_front();
      txn.t_addr = cycle;
      r_queue.push_back(txn);
      req.ar_valid  = 0;
      last_progress = cycle;
      sb.ar_accept(txn, cycle);
    end

    if (rsp.r_valid && req.r_ready) begin
      last_progress = cycle;
      if (r_current == null) begin
        foreach (r_queue[i]) begin
          if (r_queue[i].id == rsp.r.id) begin
            r_current = r_queue[i];
            break;
          end
        end
        if (r_current == null) begin
          stk_tb_log::error($sformatf(
                            "port %0d: R for id 0x%02h with no read outstanding", port, rsp.r.id));
        end
      end else if (rsp.r.id != r_current.id) begin
        stk_tb_log::error($sformatf(
                          "port %0d: R id 0x%02h interleaved into %s at beat %0d",
                          port,
                          rsp.r.id,
                          r_current.text(),
                          r_current.beats_seen
                          ));
      end
      if (r_current != null) begin
        stk_tb_axi_txn txn;
        bit            last;
        txn = r_current;
        if (txn.beats_seen == 0) txn.t_first_r = cycle;
        last = (txn.beats_seen == txn.len);
        if (rsp.r.last != last) begin
          stk_tb_log::error(
              $sformatf(
              "port %0d: RLAST %0d on beat %0d of %s", port, rsp.r.last, txn.beats_seen, txn.text()
              ));
        end
        txn.rresp.push_back(rsp.r.resp);
        txn.rdata.push_back(rsp.r.data);
        sb.read_beat(txn, txn.beats_seen, rsp.r, cycle);
        txn.beats_seen++;
        if (last || rsp.r.last) begin
          foreach (r_queue[i]) begin
            if (r_queue[i] == txn) begin
              r_queue.delete(i);
              break;
            end
          end
          txn.done = 1;
          sb.read_done(txn);
          r_current = null;
        end
      end
    end
  endfunction
endclass
