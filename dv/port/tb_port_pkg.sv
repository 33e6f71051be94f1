// ============================================================================
// tb_port_pkg.sv
// AXI master, channel model and scoreboard for the port testbench
// ============================================================================

package tb_port_pkg;

  // Testbench arithmetic runs on 64-bit integers, narrowing is intended
  /* verilator lint_off WIDTH */

  import stk_pkg::*;

  localparam int unsigned CHANNELS = 4;
  localparam int unsigned PORT_INDEX = 2;
  localparam int unsigned LINE_BYTES = 64;

  // ==========================================================================
  // Memory picture seen by the testbench
  // ==========================================================================
  // Tenant 0 has a large window, tenant 1 a 1 KiB window so that bursts can
  // run off its end, tenant 2 is disabled, and tenant 3 has a window of its
  // own rows that reaches every channel. The map uses the reset
  // selects with no hashing or confinement, so the window offset of a line is
  // {row - ROW_BASE, bank, bank group, channel, column}.

  typedef struct {
    bit              enable;
    longint unsigned base;
    int unsigned     log2;
    int unsigned     row_base;
  } window_t;

  window_t windows[NUM_TENANTS];

  function automatic void setup_windows();
    foreach (windows[t]) begin
      windows[t].enable = 1'b0;
      windows[t].base = 0;
      windows[t].log2 = 0;
      windows[t].row_base = 0;
    end
    windows[0] = '{1'b1, 64'h0010_0000, 20, 0};
    windows[1] = '{1'b1, 64'h0300_0010, 4, 2000};
    windows[3] = '{1'b1, 64'h0040_0000, 16, 8192};
  endfunction

  function automatic stk_tenant_cfg_t window_cfg(int unsigned t);
    stk_tenant_cfg_t c;
    c          = '0;
    c.enable   = windows[t].enable;
    c.win_base = stk_line_addr_t'(windows[t].base);
    c.win_log2 = WIN_LOG2_W'(windows[t].log2);
    c.row_base = ROW_W'(windows[t].row_base);
    return c;
  endfunction

  function automatic stk_map_cfg_t map_cfg();
    stk_map_cfg_t m;
    m.col_sel        = {4'd3, 4'd2, 4'd1, 4'd0};
    m.channel_sel    = {4'd5, 4'd4};
    m.bank_group_sel = {4'd7, 4'd6};
    m.bank_sel       = {4'd9, 4'd8};
    m.xor_en         = 1'b0;
    return m;
  endfunction

  function automatic bit in_window(int unsigned t, longint unsigned line);
    return windows[t].enable && ((line >> windows[t].log2) == (windows[t].base >> windows[t].log2));
  endfunction

  function automatic longint unsigned line_of(int unsigned t, int unsigned channel,
                                              stk_chan_req_t req);
    longint unsigned offset;
    offset = (longint'(req.row - ROW_W'(windows[t].row_base)) << 10) |
        (longint'(req.bank) << 8) | (longint'(req.bank_group) << 6) |
        (longint'(channel) << 4) | longint'(req.column);
    return windows[t].base | offset;
  endfunction

  // Line contents and errors are functions of the line address
  function automatic stk_data_t line_data(longint unsigned line);
    stk_data_t d;
    for (int w = 0; w < DATA_W / 32; w++) begin
      d[32*w+:32] = 32'(line * 64'h9E37_79B1) ^ 32'(w * 32'h85EB_CA77) ^ 32'(line >> 29);
    end
    return d;
  endfunction

  function automatic bit line_bad(longint unsigned line);
    return (((line * 64'd2654435761) >> 9) % 41) == 0;
  endfunction

  // ==========================================================================
  // One AXI burst with its expected lines
  // ==========================================================================

  typedef struct {
    longint unsigned line;
    int unsigned     first_beat;
    int unsigned     beats;
  } visit_t;

  class axi_burst;
    bit                    write;
    bit              [7:0] id;
    longint unsigned       addr;
    int unsigned           len;
    int unsigned           size;
    bit              [1:0] kind;
    int unsigned           tenant;
    stk_data_t             wdata                  [$];
    stk_strb_t             wstrb                  [$];
    int unsigned           serial;
    // Scoreboard progress
    int unsigned           beats_seen;
    int unsigned           lines_expected;
    int unsigned           lines_granted;
    bit                    decerr;
    longint unsigned       ar_cycle;
    longint unsigned       done_cycle;
    int unsigned           lines_in_window;
    // Read admission, attributed by the model
    int unsigned           line_requests;
    int unsigned           early_in_window;
    int unsigned           lines_admitted;
    int unsigned           need[longint unsigned];
    longint unsigned       last_admit_cycle;
    longint unsigned       start_cycle;

    function automatic longint unsigned beat_addr(int unsigned i);
      longint unsigned bytes;
      longint unsigned aligned;
      longint unsigned region;
      longint unsigned low;
      bytes   = 64'd1 << size;
      aligned = addr & ~(bytes - 1);
      unique case (kind)
        AXI_BURST_FIXED: return addr;
        AXI_BURST_WRAP: begin
          region = bytes * (len + 1);
          low    = addr & ~(region - 1);
          return low + ((aligned - low + i * bytes) % region);
        end
        default: return (i == 0) ? addr : aligned + i * bytes;
      endcase
    endfunction

    // Line requests: runs of consecutive beats in one line, one per beat for
    // a FIXED read, and one for all beats of a FIXED write
    function automatic void visits(ref visit_t list[$]);
      list.delete();
      for (int unsigned i = 0; i <= len; i++) begin
        longint unsigned line;
        bit same;
        line = beat_addr(i) / LINE_BYTES;
        if (kind == AXI_BURST_FIXED) same = write && (i != 0);
        else same = (i != 0) && (list[$].line == line);
        if (same) begin
          list[$].beats++;
        end else begin
          visit_t v;
          v.line = line;
          v.first_beat = i;
          v.beats = 1;
          list.push_back(v);
        end
      end
    endfunction

    // Byte lanes a beat may drive
    function automatic stk_strb_t beat_lanes(int unsigned i);
      longint unsigned a;
      longint unsigned bytes;
      stk_strb_t lanes;
      a     = beat_addr(i);
      bytes = 64'd1 << size;
      lanes = '0;
      for (longint unsigned b = a; b < (a & ~(bytes - 1)) + bytes; b++) begin
        lanes[b%LINE_BYTES] = 1'b1;
      end
      return lanes;
    endfunction

    function automatic void make_payload();
      wdata.delete();
      wstrb.delete();
      for (int unsigned i = 0; i <= len; i++) begin
        stk_data_t   d;
        stk_strb_t   s;
        int unsigned mode;
        for (int w = 0; w < DATA_W / 32; w++) d[32*w+:32] = $urandom;
        mode = $urandom_range(0, 9);
        s = beat_lanes(i);
        if (mode == 0) s = '0;
        else if (mode < 3) s = s & {$urandom, $urandom};
        wdata.push_back(d);
        wstrb.push_back(s);
      end
    endfunction

    function automatic string describe();
      return $sformatf(
          "#%0d %s id=%0d addr=%h len=%0d size=%0d burst=%0d tenant=%0d",
          serial,
          write ? "AW" : "AR",
          id,
          addr,
          len,
          size,
          kind,
          tenant
      );
    endfunction
  endclass

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  typedef struct {
    axi_burst  burst;
    stk_data_t data;
    stk_strb_t strb;
  } write_line_t;

  localparam longint unsigned LATENCY_MAX = 64'hFFFF;

  typedef struct {
    int unsigned     tenant;
    longint unsigned cycles;
  } lat_expect_t;

  // A read of more line requests than the port has slots starts once it
  // holds every slot, so only its first SLOT_COUNT requests are admitted by then
  localparam int unsigned SLOT_COUNT = 128;

  class scoreboard;
    axi_burst        read_q[int]                                [$];
    axi_burst        admit_q                      [NUM_TENANTS] [$];
    int unsigned     start_checks;
    int unsigned     start_checks_long;
    axi_burst        write_q[int]                               [$];
    write_line_t     write_lines[longint unsigned]              [$];
    int unsigned     read_lines[longint unsigned];
    axi_burst        current;
    int unsigned     errors;
    int unsigned     r_beats;
    int unsigned     b_count;
    int unsigned     reads_done;
    int unsigned     writes_done;
    int unsigned     tenant_reads                 [NUM_TENANTS];
    int unsigned     tenant_writes                [NUM_TENANTS];
    int unsigned     lines_read;
    int unsigned     lines_written;
    int unsigned     decerr_beats;
    int unsigned     slverr_beats;
    // Latency samples and tenant occupancy, from the testbench's own clock
    longint unsigned now;
    lat_expect_t     lat_q                        [          $];
    int unsigned     lat_samples;
    int unsigned     lat_saturated;
    int              rd_out                       [NUM_TENANTS];
    int              rd_out_max                   [NUM_TENANTS];
    int              wr_wait                      [NUM_TENANTS];
    int              wr_wait_max                  [NUM_TENANTS];

    function new();
      errors = 0;
      start_checks = 0;
      start_checks_long = 0;
      foreach (tenant_reads[t]) begin
        tenant_reads[t]  = 0;
        tenant_writes[t] = 0;
      end
      flush();
    endfunction

    function automatic void flush();
      read_q.delete();
      write_q.delete();
      write_lines.delete();
      read_lines.delete();
      foreach (admit_q[t]) admit_q[t].delete();
      current = null;
      lat_q.delete();
      foreach (rd_out[t]) begin
        rd_out[t]  = 0;
        wr_wait[t] = 0;
      end
      clear_max();
    endfunction

    function automatic void clear_max();
      foreach (rd_out_max[t]) begin
        rd_out_max[t]  = rd_out[t];
        wr_wait_max[t] = wr_wait[t];
      end
    endfunction

    // One sample per read, in the cycle after its RLAST handshake
    function automatic void check_sample(stk_lat_sample_t s);
      lat_expect_t e;
      if (s.valid) begin
        if (lat_q.size() == 0) begin
          fail("latency sample with no read completed in the cycle before");
          return;
        end
        e = lat_q.pop_front();
        if (s.tenant != TENANT_W'(e.tenant) || 64'(s.cycles) != e.cycles) begin
          fail($sformatf(
               "latency sample tenant %0d cycles %0d, expected tenant %0d cycles %0d",
               s.tenant,
               s.cycles,
               e.tenant,
               e.cycles
               ));
        end
        lat_samples++;
        if (e.cycles == LATENCY_MAX) lat_saturated++;
      end
      if (lat_q.size() != 0) begin
        fail($sformatf(
             "no latency sample in the cycle after the RLAST of a tenant %0d read", lat_q[0].tenant
             ));
        lat_q.delete();
      end
    endfunction

    function automatic void fail(string what);
      if (errors < 20) $display("FAIL: %0t %s", $time, what);
      errors++;
    endfunction

    function automatic void on_ar(axi_burst b);
      visit_t v[$];
      read_q[b.id].push_back(b);
      b.ar_cycle = now;
      b.lines_in_window = 0;
      b.early_in_window = 0;
      b.lines_admitted = 0;
      b.last_admit_cycle = 0;
      b.start_cycle = 0;
      b.need.delete();
      b.visits(v);
      b.line_requests = v.size();
      foreach (v[i]) begin
        if (in_window(b.tenant, v[i].line)) begin
          b.lines_in_window++;
          if (i < SLOT_COUNT) b.early_in_window++;
          if (!read_lines.exists(v[i].line)) read_lines[v[i].line] = 0;
          read_lines[v[i].line]++;
          if (!b.need.exists(v[i].line)) b.need[v[i].line] = 0;
          b.need[v[i].line]++;
        end
      end
      if (b.lines_in_window != 0) admit_q[b.tenant].push_back(b);
    endfunction

    // Reads of a tenant are split in acceptance order, and its lines to one
    // channel keep that order in their queue, so a granted line belongs to
    // the oldest read of the tenant still waiting for that line
    function automatic void attribute_grant(int unsigned tenant, longint unsigned line);
      foreach (admit_q[tenant][i]) begin
        axi_burst b;
        b = admit_q[tenant][i];
        if (b.need.exists(line)) begin
          b.need[line]--;
          if (b.need[line] == 0) b.need.delete(line);
          b.lines_admitted++;
          b.last_admit_cycle = now;
          if (b.need.num() == 0) admit_q[tenant].delete(i);
          return;
        end
      end
      fail($sformatf("read of line %h of tenant %0d admitted for no waiting read", line, tenant));
    endfunction

    // Start rule: the first beat comes only after every line request is
    // admitted or outside the window
    function automatic void check_start(axi_burst b);
      b.start_cycle = now;
      if (b.line_requests <= SLOT_COUNT) begin
        start_checks++;
        if (b.lines_admitted != b.lines_in_window) begin
          fail($sformatf(
               "R started with %0d of %0d lines admitted, %s",
               b.lines_admitted,
               b.lines_in_window,
               b.describe()
               ));
        end
      end else begin
        start_checks_long++;
        if (b.lines_admitted < b.early_in_window) begin
          fail($sformatf(
               "R of a long read started with %0d lines admitted, below its first %0d, %s",
               b.lines_admitted,
               b.early_in_window,
               b.describe()
               ));
        end
      end
    endfunction

    function automatic void on_aw(axi_burst b);
      visit_t v[$];
      b.ar_cycle = now;
      write_q[b.id].push_back(b);
      b.visits(v);
      b.lines_expected = 0;
      b.decerr = 1'b0;
      foreach (v[i]) begin
        write_line_t w;
        if (!in_window(b.tenant, v[i].line)) begin
          b.decerr = 1'b1;
          continue;
        end
        w.burst = b;
        w.data  = '0;
        w.strb  = '0;
        for (int unsigned k = v[i].first_beat; k < v[i].first_beat + v[i].beats; k++) begin
          for (int unsigned byte_i = 0; byte_i < STRB_W; byte_i++) begin
            if (b.wstrb[k][byte_i]) w.data[8*byte_i+:8] = b.wdata[k][8*byte_i+:8];
          end
          w.strb |= b.wstrb[k];
        end
        write_lines[v[i].line].push_back(w);
        b.lines_expected++;
      end
    endfunction

    function automatic void on_r(stk_axi_r_t r);
      axi_burst b;
      longint unsigned line;
      stk_resp_e resp;
      stk_data_t data;
      r_beats++;
      if (current != null && current.id != r.id) begin
        fail($sformatf("R id %0d interleaves into %s", r.id, current.describe()));
        return;
      end
      if (current == null) begin
        if (!read_q.exists(r.id) || read_q[r.id].size() == 0) begin
          fail($sformatf("R beat for id %0d with no read outstanding", r.id));
          return;
        end
        current = read_q[r.id][0];
        check_start(current);
      end
      b    = current;
      line = b.beat_addr(b.beats_seen) / LINE_BYTES;
      if (!in_window(b.tenant, line)) begin
        resp = RESP_DECERR;
        data = '0;
        decerr_beats++;
      end else begin
        resp = line_bad(line) ? RESP_SLVERR : RESP_OKAY;
        data = line_data(line);
        if (resp == RESP_SLVERR) slverr_beats++;
      end
      if (r.resp != resp) begin
        fail($sformatf(
             "RRESP %0d expected %0d beat %0d of %s", r.resp, resp, b.beats_seen, b.describe()));
      end
      if (r.data != data) begin
        fail($sformatf("RDATA wrong on beat %0d of %s", b.beats_seen, b.describe()));
      end
      if (r.last != (b.beats_seen == b.len)) begin
        fail($sformatf("RLAST %0d on beat %0d of %s", r.last, b.beats_seen, b.describe()));
      end
      b.beats_seen++;
      if (b.beats_seen > b.len) begin
        lat_expect_t e;
        e.tenant = b.tenant;
        e.cycles = (now - b.ar_cycle > LATENCY_MAX) ? LATENCY_MAX : now - b.ar_cycle;
        lat_q.push_back(e);
        rd_out[b.tenant] -= b.lines_in_window;
        void'(read_q[r.id].pop_front());
        current = null;
        b.done_cycle = now;
        tenant_reads[b.tenant]++;
        reads_done++;
      end
    endfunction

    function automatic void on_b(stk_axi_b_t bresp);
      axi_burst  b;
      stk_resp_e resp;
      b_count++;
      if (!write_q.exists(bresp.id) || write_q[bresp.id].size() == 0) begin
        fail($sformatf("B for id %0d with no write outstanding", bresp.id));
        return;
      end
      b = write_q[bresp.id].pop_front();
      resp = b.decerr ? RESP_DECERR : RESP_OKAY;
      if (bresp.resp != resp) begin
        fail($sformatf("BRESP %0d expected %0d for %s", bresp.resp, resp, b.describe()));
      end
      if (b.lines_granted != b.lines_expected) begin
        fail($sformatf(
             "B before admission, %0d of %0d lines admitted, %s",
             b.lines_granted,
             b.lines_expected,
             b.describe()
             ));
      end
      b.done_cycle = now;
      tenant_writes[b.tenant]++;
      writes_done++;
    endfunction

    function automatic void on_read_grant(int unsigned tenant, longint unsigned line);
      if (!read_lines.exists(line) || read_lines[line] == 0) begin
        fail($sformatf("read of line %h admitted with none expected", line));
        return;
      end
      attribute_grant(tenant, line);
      rd_out[tenant]++;
      if (rd_out[tenant] > rd_out_max[tenant]) rd_out_max[tenant] = rd_out[tenant];
      read_lines[line]--;
      if (read_lines[line] == 0) read_lines.delete(line);
      lines_read++;
    endfunction

    function automatic void on_write_data(longint unsigned line, stk_chan_req_t req,
                                          stk_wdata_t wdata);
      write_line_t w;
      if (!write_lines.exists(line) || write_lines[line].size() == 0) begin
        fail($sformatf("write of line %h admitted with none expected", line));
        return;
      end
      w = write_lines[line].pop_front();
      if (write_lines[line].size() == 0) write_lines.delete(line);
      if (wdata.strb != w.strb) begin
        fail($sformatf("write strobes wrong for line %h of %s", line, w.burst.describe()));
      end
      for (int unsigned byte_i = 0; byte_i < STRB_W; byte_i++) begin
        if (w.strb[byte_i] && wdata.data[8*byte_i+:8] != w.data[8*byte_i+:8]) begin
          fail($sformatf(
               "write data wrong in byte %0d of line %h of %s", byte_i, line, w.burst.describe()));
          break;
        end
      end
      if (req.partial != !(&w.strb)) begin
        fail($sformatf("partial flag wrong for line %h", line));
      end
      w.burst.lines_granted++;
      lines_written++;
      wr_wait[w.burst.tenant]--;
    endfunction

    // Every in-window line of the burst now holds a write buffer line with
    // complete data until it is admitted
    function automatic void on_w_done(axi_burst b);
      wr_wait[b.tenant] += b.lines_expected;
      if (wr_wait[b.tenant] > wr_wait_max[b.tenant]) wr_wait_max[b.tenant] = wr_wait[b.tenant];
    endfunction

    function automatic bit empty();
      foreach (read_q[i]) if (read_q[i].size() != 0) return 0;
      foreach (write_q[i]) if (write_q[i].size() != 0) return 0;
      return (write_lines.num() == 0) && (read_lines.num() == 0);
    endfunction

    function automatic void report_leftovers();
      foreach (read_q[i]) begin
        foreach (read_q[i][k]) fail({"read never completed: ", read_q[i][k].describe()});
      end
      foreach (write_q[i]) begin
        foreach (write_q[i][k]) fail({"write never answered: ", write_q[i][k].describe()});
      end
      foreach (write_lines[l]) fail($sformatf("write line %h never admitted", l));
      foreach (read_lines[l]) fail($sformatf("read line %h never admitted", l));
    endfunction
  endclass

  // ==========================================================================
  // AXI master
  // ==========================================================================

  class axi_master;
    virtual tb_port_if vif;
    scoreboard         sb;
    axi_burst          ar_q        [$];
    axi_burst          aw_q        [$];
    axi_burst          w_q         [$];
    bit                ar_busy;
    bit                aw_busy;
    bit                w_busy;
    int unsigned       w_beat;
    int unsigned       serial;
    // Knobs
    int unsigned       ar_gap_pct;
    int unsigned       aw_gap_pct;
    int unsigned       w_gap_pct;
    int unsigned       r_stall_pct;
    int unsigned       b_stall_pct;
    bit                w_paused;
    int unsigned       id_range;

    function new(virtual tb_port_if vif, scoreboard sb);
      this.vif    = vif;
      this.sb     = sb;
      serial      = 0;
      ar_gap_pct  = 20;
      aw_gap_pct  = 20;
      w_gap_pct   = 20;
      r_stall_pct = 20;
      b_stall_pct = 20;
      w_paused    = 0;
      id_range    = 8;
      flush();
    endfunction

    function automatic void flush();
      ar_q.delete();
      aw_q.delete();
      w_q.delete();
      ar_busy = 0;
      aw_busy = 0;
      w_busy  = 0;
      w_beat  = 0;
    endfunction

    function automatic bit [7:0] pick_id();
      // Mostly a few IDs for per-ID ordering, sometimes any of the 256
      if ($urandom_range(0, 7) == 0) return 8'($urandom);
      return 8'($urandom_range(0, id_range - 1));
    endfunction

    // Random burst with a legal AXI shape
    function automatic axi_burst random_burst(bit write);
      axi_burst b;
      int unsigned pick;
      longint unsigned bytes;
      longint unsigned page_room;
      b        = new();
      b.write  = write;
      b.id     = pick_id();
      b.serial = serial++;
      pick     = $urandom_range(0, 99);
      b.tenant = (pick < 60) ? 0 : (pick < 80) ? 3 : (pick < 96) ? 1 : 2;
      b.size   = $urandom_range(0, 6);
      bytes    = 64'd1 << b.size;
      unique case ($urandom_range(
          0, 9
      ))
        0, 1: b.kind = AXI_BURST_WRAP;
        2: b.kind = AXI_BURST_FIXED;
        default: b.kind = AXI_BURST_INCR;
      endcase
      if (b.tenant == 1) begin
        // Around the small window, so bursts leave it part way
        b.addr = (windows[1].base * LINE_BYTES - 2048) + 64'($urandom_range(0, 4095));
      end else begin
        b.addr = windows[(b.tenant==3)?3 : 0].base * LINE_BYTES +
            64'($urandom_range(0, (1 << 22) - 1));
      end
      unique case (b.kind)
        AXI_BURST_WRAP: begin
          b.len  = (2 << $urandom_range(0, 3)) - 1;
          b.addr = b.addr & ~(bytes - 1);
        end
        AXI_BURST_FIXED: b.len = $urandom_range(0, 15);
        default: begin
          page_room = (4096 - (b.addr % 4096) + bytes - 1) / bytes;
          if ($urandom_range(0, 3) == 0) b.len = $urandom_range(0, 255);
          else b.len = $urandom_range(0, 15);
          if (b.len + 1 > page_room) b.len = int'(page_room) - 1;
        end
      endcase
      if (write) b.make_payload();
      return b;
    endfunction

    function automatic void queue_read(axi_burst b);
      ar_q.push_back(b);
    endfunction

    function automatic void queue_write(axi_burst b);
      aw_q.push_back(b);
      w_q.push_back(b);
    endfunction

    function automatic bit idle();
      return (ar_q.size() == 0) && (aw_q.size() == 0) && (w_q.size() == 0);
    endfunction

    // Handshakes seen at the rising edge
    function automatic void sample ();
      if (vif.axi_req.ar_valid && vif.axi_rsp.ar_ready) begin
        sb.on_ar(ar_q.pop_front());
        ar_busy = 0;
      end
      if (vif.axi_req.aw_valid && vif.axi_rsp.aw_ready) begin
        sb.on_aw(aw_q.pop_front());
        aw_busy = 0;
      end
      if (vif.axi_req.w_valid && vif.axi_rsp.w_ready) begin
        w_busy = 0;
        w_beat++;
        if (w_beat > w_q[0].len) begin
          sb.on_w_done(w_q[0]);
          void'(w_q.pop_front());
          w_beat = 0;
        end
      end
      if (vif.axi_rsp.r_valid && vif.axi_req.r_ready) sb.on_r(vif.axi_rsp.r);
      if (vif.axi_rsp.b_valid && vif.axi_req.b_ready) sb.on_b(vif.axi_rsp.b);
    endfunction

    function automatic stk_axi_ax_t make_ax(axi_burst b);
      stk_axi_ax_t ax;
      ax        = '0;
      ax.id     = b.id;
      ax.addr   = ADDR_W'(b.addr);
      ax.len    = 8'(b.len);
      ax.size   = 3'(b.size);
      ax.burst  = b.kind;
      ax.user   = USER_W'(b.tenant);
      ax.lock   = 1'($urandom);
      ax.cache  = 4'($urandom);
      ax.prot   = 3'($urandom);
      ax.qos    = 4'($urandom);
      ax.region = 4'($urandom);
      return ax;
    endfunction

    // New values set at the falling edge
    function automatic void drive();
      stk_axi_req_t req;
      req = vif.axi_req;
      if (!ar_busy) begin
        req.ar_valid = 1'b0;
        if (ar_q.size() != 0 && $urandom_range(0, 99) >= ar_gap_pct) begin
          req.ar = make_ax(ar_q[0]);
          req.ar_valid = 1'b1;
          ar_busy = 1;
        end
      end
      if (!aw_busy) begin
        req.aw_valid = 1'b0;
        if (aw_q.size() != 0 && $urandom_range(0, 99) >= aw_gap_pct) begin
          req.aw = make_ax(aw_q[0]);
          req.aw_valid = 1'b1;
          aw_busy = 1;
        end
      end
      // W may run ahead of AW, as AXI allows
      if (!w_busy) begin
        req.w_valid = 1'b0;
        if (w_q.size() != 0 && !w_paused && $urandom_range(0, 99) >= w_gap_pct) begin
          req.w_valid = 1'b1;
          w_busy = 1;
          req.w.data = w_q[0].wdata[w_beat];
          req.w.strb = w_q[0].wstrb[w_beat];
          req.w.last = (w_beat == w_q[0].len);
        end
      end
      req.r_ready = ($urandom_range(0, 99) >= r_stall_pct);
      req.b_ready = ($urandom_range(0, 99) >= b_stall_pct);
      vif.axi_req = req;
    endfunction
  endclass

  // ==========================================================================
  // Channel model
  // ==========================================================================

  typedef struct {
    logic [RSP_SLOT_W-1:0] slot;
    longint unsigned       line;
    longint unsigned       ready_at;
  } pending_t;

  typedef struct {
    bit              valid;
    longint unsigned line;
    stk_chan_req_t   req;
  } capture_t;

  class channel_model;
    virtual tb_port_if vif;
    scoreboard         sb;
    pending_t          pending        [   CHANNELS] [$];
    capture_t          capture;
    longint unsigned   cycle;
    // Knobs
    int unsigned       grant_pct      [   CHANNELS];
    int unsigned       rsp_pct;
    int unsigned       min_latency;
    int unsigned       max_latency;
    bit                in_order;
    int unsigned       grants;
    // Token bucket per tenant, shared by the channels. A period of zero is
    // no limit.
    int unsigned       throttle_period[NUM_TENANTS];
    int unsigned       tokens         [NUM_TENANTS];
    int unsigned       bucket;

    function new(virtual tb_port_if vif, scoreboard sb);
      this.vif = vif;
      this.sb  = sb;
      foreach (grant_pct[c]) grant_pct[c] = 70;
      rsp_pct     = 80;
      min_latency = 4;
      max_latency = 40;
      in_order    = 0;
      cycle       = 0;
      grants      = 0;
      bucket      = 2;
      foreach (throttle_period[t]) begin
        throttle_period[t] = 0;
        tokens[t]          = 0;
      end
      flush();
    endfunction

    function automatic void flush();
      foreach (pending[c]) pending[c].delete();
      capture.valid = 0;
    endfunction

    function automatic int unsigned outstanding();
      int unsigned n;
      n = 0;
      foreach (pending[c]) n += pending[c].size();
      return n;
    endfunction

    function automatic void sample ();
      cycle++;
      foreach (throttle_period[t]) begin
        if (throttle_period[t] != 0 && cycle % throttle_period[t] == 0 && tokens[t] < bucket) begin
          tokens[t]++;
        end
      end
      if (capture.valid) begin
        sb.on_write_data(capture.line, capture.req, vif.wdata);
        capture.valid = 0;
      end
      for (int c = 0; c < CHANNELS; c++) begin
        if (!$onehot0(vif.adm_grant[c])) sb.fail($sformatf("two grants on channel %0d", c));
        if ((vif.adm_grant[c] & ~vif.adm_valid[c]) != '0) sb.fail("grant without valid");
      end
      for (int c = 0; c < CHANNELS; c++)
      for (int t = 0; t < NUM_TENANTS; t++) begin
        stk_chan_req_t   req;
        longint unsigned line;
        if (!(vif.adm_valid[c][t] && vif.adm_grant[c][t])) continue;
        grants++;
        if (throttle_period[t] != 0) begin
          if (tokens[t] == 0) sb.fail($sformatf("tenant %0d granted without a token", t));
          else tokens[t]--;
        end
        req = vif.adm_req[c][t];
        if (req.port != PORT_W'(PORT_INDEX)) sb.fail($sformatf("request port %0d", req.port));
        if (int'(req.tenant) != t)
          sb.fail($sformatf("tenant %0d in the queue of tenant %0d", req.tenant, t));
        if (req.lc || req.scrub) sb.fail("port set lc or scrub");
        if (int'(req.tenant) == 2 || !windows[req.tenant].enable) begin
          sb.fail($sformatf("request of disabled tenant %0d reached channel %0d", req.tenant, c));
          continue;
        end
        line = line_of(req.tenant, c, req);
        if (!in_window(req.tenant, line)) begin
          sb.fail($sformatf("line %h outside the window reached channel %0d", line, c));
          continue;
        end
        if (req.write) begin
          if (capture.valid) sb.fail("two writes admitted in one cycle");
          capture.valid = 1;
          capture.line  = line;
          capture.req   = req;
        end else begin
          pending_t p;
          sb.on_read_grant(req.tenant, line);
          p.slot = req.slot;
          p.line = line;
          p.ready_at = cycle + $urandom_range(min_latency, max_latency);
          pending[c].push_back(p);
        end
      end
    endfunction

    function automatic void drive();
      bit chosen;
      for (int c = 0; c < CHANNELS; c++) begin
        vif.grant_en[c]    = ($urandom_range(0, 99) < grant_pct[c]);
        vif.grant_start[c] = $urandom_range(0, NUM_TENANTS - 1);
        vif.rate_hold[c]   = '0;
      end

      // A throttled tenant with a token may be granted on one channel
      foreach (throttle_period[t]) begin
        int unsigned open_channel;
        if (throttle_period[t] == 0) continue;
        open_channel = $urandom_range(0, CHANNELS - 1);
        for (int c = 0; c < CHANNELS; c++) begin
          vif.rate_hold[c][t] = (tokens[t] == 0) || (c != open_channel);
        end
      end

      // At most one line a cycle into the port, from a random channel and a
      // random ready line of it
      vif.rsp_valid = 1'b0;
      chosen = 0;
      if ($urandom_range(0, 99) < rsp_pct) begin
        int unsigned start;
        start = $urandom_range(0, CHANNELS - 1);
        for (int k = 0; k < CHANNELS && !chosen; k++) begin
          int unsigned c;
          int ready[$];
          c = (start + k) % CHANNELS;
          foreach (pending[c][i]) begin
            if (pending[c][i].ready_at <= cycle) ready.push_back(i);
            if (in_order) break;
          end
          if (ready.size() != 0) begin
            int unsigned i;
            pending_t p;
            i = ready[$urandom_range(0, ready.size()-1)];
            p = pending[c][i];
            pending[c].delete(i);
            vif.rsp_valid = 1'b1;
            vif.rsp.slot = p.slot;
            vif.rsp.resp = line_bad(p.line) ? RESP_SLVERR : RESP_OKAY;
            vif.rsp.data = line_data(p.line);
            chosen = 1;
          end
        end
      end
    endfunction
  endclass

  /* verilator lint_on WIDTH */

endpackage
