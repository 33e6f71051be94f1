// ============================================================================
// stk_nat_tb_master.svh
// Native master agent and random request source
// ============================================================================

// ---- Native master, one per port -------------------------------------------

class stk_nat_tb_master;
  localparam int unsigned RD_LIMIT = 128;
  localparam int unsigned WR_LIMIT = 64;
  localparam int unsigned RSP_CREDIT_MAX = 255;
  localparam int unsigned RSP_CREDIT_DELAY = 2;
  localparam int unsigned NUM_TAGS = 256;

  int unsigned   port;
  stk_tb_rng     rng;
  stk_nat_tb_sb  sb;

  // ---- Requests --------------------------------------------------------------
  stk_nat_tb_req queue                 [$];
  stk_nat_tb_req rd_out[int unsigned];
  stk_nat_tb_req wr_out[int unsigned];
  int unsigned   serial;
  int unsigned   gap_percent;
  int unsigned   tag_range;

  // ---- Request credits -------------------------------------------------------
  int            rd_unused;
  int            wr_unused;
  bit            early_credit;
  bit            peek_rd;
  bit            peek_wr;
  longint        first_rd;
  longint        first_wr;
  int unsigned   first_rd_pulses;
  int unsigned   first_wr_pulses;

  // ---- Response credits ------------------------------------------------------
  longint        rsp_pulses            [$];
  int unsigned   rsp_percent;
  int unsigned   rsp_hold_max;
  int            rsp_budget;
  bit            script_pulse[longint];
  int unsigned   release_pulses        [$];

  // ---- Counters --------------------------------------------------------------
  longint        last_progress;
  longint        count_rd;
  longint        count_wr;
  longint        count_rsp;

  function new(int unsigned port, longint unsigned seed, stk_nat_tb_sb sb);
    this.port     = port;
    this.sb       = sb;
    rng           = new(seed);
    gap_percent   = 0;
    tag_range     = NUM_TAGS;
    rsp_percent   = 100;
    rsp_hold_max  = RSP_CREDIT_MAX;
    rsp_budget    = -1;
    early_credit  = 0;
    count_rd      = 0;
    count_wr      = 0;
    count_rsp     = 0;
    last_progress = 0;
    host_reset();
  endfunction

  // The fabric forgets its requests and credits at a reset.
  function void host_reset();
    foreach (queue[i]) queue[i].lost = 1;
    foreach (rd_out[t]) rd_out[t].lost = 1;
    foreach (wr_out[t]) wr_out[t].lost = 1;
    queue.delete();
    rd_out.delete();
    wr_out.delete();
    rsp_pulses.delete();
    serial          = 0;
    rd_unused       = 0;
    wr_unused       = 0;
    peek_rd         = 0;
    peek_wr         = 0;
    first_rd        = -1;
    first_wr        = -1;
    first_rd_pulses = 0;
    first_wr_pulses = 0;
  endfunction

  function void push(stk_nat_tb_req req);
    req.port = port;
    queue.push_back(req);
  endfunction

  function int unsigned queued();
    return queue.size();
  endfunction

  function int unsigned outstanding();
    return queue.size() + rd_out.size() + wr_out.size();
  endfunction

  function int unsigned in_flight();
    return rd_out.size() + wr_out.size();
  endfunction

  // ---- Tag choice ------------------------------------------------------------
  // Random among the tags of the kind with no request outstanding, so a
  // response names exactly one request.

  function int pick_tag(bit write);
    int unsigned start;
    start = rng.below(tag_range);
    for (int i = 0; i < int'(tag_range); i++) begin
      int unsigned tag;
      tag = (start + i) % tag_range;
      if (write ? !wr_out.exists(tag) : !rd_out.exists(tag)) return int'(tag);
    end
    return -1;
  endfunction

  // ---- Drive, at the falling edge ----------------------------------------------
  // rsp_now is the response of this cycle as it stands before the drive. With
  // early_credit a credit pulse is used in its own cycle.

  function void drive(longint cycle, bit live, stk_nat_rsp_t rsp_now, output stk_nat_req_t req);
    req = '0;
    req.data = rng.data();
    req.strb = rng.strb();
    req.tag = 8'(rng.next32());
    req.tenant = 3'(rng.next32());
    req.addr = stk_line_addr_t'(rng.next64());

    // response credit
    if (script_pulse.exists(cycle)) begin
      req.rsp_credit = 1;
      if (live) rsp_pulses.push_back(cycle);
    end else if (live && rsp_budget != 0 && rsp_pulses.size() < rsp_hold_max && rng.chance(
            rsp_percent
        )) begin
      req.rsp_credit = 1;
      rsp_pulses.push_back(cycle);
      if (rsp_budget > 0) rsp_budget--;
    end
    if (!live) return;

    if (early_credit) begin
      if (rsp_now.rd_credit) begin
        peek_rd = 1;
        note_rd_credit(cycle);
      end
      if (rsp_now.wr_credit) begin
        peek_wr = 1;
        note_wr_credit(cycle);
      end
    end

    // request against an unused credit of its kind
    if (queue.size() != 0 && !rng.chance(gap_percent)) begin
      stk_nat_tb_req head;
      int            tag;
      head = queue[0];
      if (head.write ? wr_unused > 0 : rd_unused > 0) begin
        tag = pick_tag(head.write);
        if (tag >= 0) begin
          void'(queue.pop_front());
          head.tag        = 8'(tag);
          head.serial     = serial++;
          head.send_cycle = cycle;
          head.sent       = 1;
          req.valid       = 1;
          req.write       = head.write;
          req.addr        = stk_line_addr_t'(head.line);
          req.tag         = head.tag;
          req.tenant      = head.tenant_field;
          if (head.write) begin
            req.data = head.data;
            req.strb = head.strb;
            wr_unused--;
            wr_out[tag] = head;
            count_wr++;
          end else begin
            rd_unused--;
            rd_out[tag] = head;
            count_rd++;
          end
          last_progress = cycle;
          sb.sent(head);
          stk_tb_log::debug({"sent ", head.text()});
        end
      end
    end
  endfunction

  // ---- Credit bookkeeping ------------------------------------------------------

  function void note_rd_credit(longint cycle);
    rd_unused++;
    if (first_rd < 0) first_rd = cycle;
    if (cycle < first_rd + RD_LIMIT) first_rd_pulses++;
    if (rd_unused + rd_out.size() > RD_LIMIT)
      stk_tb_log::error($sformatf(
                        "port %0d: %0d unused read credits and %0d reads outstanding exceed %0d",
                        port,
                        rd_unused,
                        rd_out.size(),
                        RD_LIMIT
                        ));
  endfunction

  function void note_wr_credit(longint cycle);
    wr_unused++;
    if (first_wr < 0) first_wr = cycle;
    if (cycle < first_wr + WR_LIMIT) first_wr_pulses++;
    if (wr_unused + wr_out.size() > WR_LIMIT)
      stk_tb_log::error($sformatf(
                        "port %0d: %0d unused write credits and %0d writes outstanding exceed %0d",
                        port,
                        wr_unused,
                        wr_out.size(),
                        WR_LIMIT
                        ));
  endfunction

  // ---- Sample, a quarter cycle after the drive -----------------------------------

  function void sample (longint cycle, stk_nat_rsp_t rsp);
    if (rsp.rd_credit && !peek_rd) note_rd_credit(cycle);
    if (peek_rd && !rsp.rd_credit)
      stk_tb_log::error($sformatf("port %0d: rd_credit fell within its cycle", port));
    if (rsp.wr_credit && !peek_wr) note_wr_credit(cycle);
    if (peek_wr && !rsp.wr_credit)
      stk_tb_log::error($sformatf("port %0d: wr_credit fell within its cycle", port));
    peek_rd = 0;
    peek_wr = 0;

    if (rsp.valid) response(cycle, rsp);
  endfunction

  function void response(longint cycle, stk_nat_rsp_t rsp);
    stk_nat_tb_req req;
    count_rsp++;
    last_progress = cycle;

    // response credit, granted at least two cycles before
    if (rsp_pulses.size() == 0 || rsp_pulses[0] > cycle - RSP_CREDIT_DELAY) begin
      stk_tb_log::error($sformatf(
                        "port %0d: response tag 0x%02h without a response credit (%0d held, oldest at %0d)",
                        port,
                        rsp.tag,
                        rsp_pulses.size(),
                        rsp_pulses.size() != 0 ? rsp_pulses[0] : -1
                        ));
    end
    if (rsp_pulses.size() != 0) void'(rsp_pulses.pop_front());

    if (rsp.write ? !wr_out.exists(rsp.tag) : !rd_out.exists(rsp.tag)) begin
      stk_tb_log::error($sformatf(
                        "port %0d: %s response with tag 0x%02h, no such request outstanding",
                        port,
                        rsp.write ? "write" : "read",
                        rsp.tag
                        ));
      return;
    end
    if (rsp.write) begin
      req = wr_out[rsp.tag];
      wr_out.delete(rsp.tag);
    end else begin
      req = rd_out[rsp.tag];
      rd_out.delete(rsp.tag);
    end
    req.done      = 1;
    req.rsp_cycle = cycle;
    req.status    = rsp.status;
    req.rdata     = rsp.data;
    stk_tb_log::debug($sformatf("response %s %s", rsp.status.name(), req.text()));
    sb.response(req, rsp, cycle);
  endfunction

  function string pending_text();
    string text;
    text = $sformatf(
        " %0d queued, %0d reads and %0d writes outstanding, credits rd %0d wr %0d rsp %0d",
        queue.size(),
        rd_out.size(),
        wr_out.size(),
        rd_unused,
        wr_unused,
        rsp_pulses.size()
    );
    foreach (rd_out[t]) begin
      text = {text, "\n        ", rd_out[t].text()};
      break;
    end
    foreach (wr_out[t]) begin
      text = {text, "\n        ", wr_out[t].text()};
      break;
    end
    return text;
  endfunction
endclass

// ---- Random request source -------------------------------------------------

class stk_nat_tb_traffic;
  int unsigned     read_percent;
  int unsigned     partial_percent;
  int unsigned     empty_percent;
  int unsigned     outside_percent;
  int unsigned     tenants         [$];
  longint unsigned region_start;
  longint unsigned region_lines;

  function new();
    read_percent    = 50;
    partial_percent = 15;
    empty_percent   = 1;
    outside_percent = 2;
    region_start    = 0;
    region_lines    = 4096;
    for (int t = 0; t < NUM_TENANTS; t++) tenants.push_back(t);
  endfunction

  function stk_nat_tb_req make(int unsigned port, bit from_field, int unsigned port_tenant,
                               stk_tb_map map, stk_tb_rng rng);
    stk_nat_tb_req   req;
    stk_tb_tenant    window;
    longint unsigned span;
    req = new();
    req.port = port;
    req.write = !rng.chance(read_percent);
    if (from_field) begin
      req.tenant       = tenants[rng.below(tenants.size())];
      req.tenant_field = 3'(req.tenant);
    end else begin
      req.tenant       = port_tenant;
      req.tenant_field = 3'(rng.next32());
    end
    window   = map.setup.tenant[req.tenant];
    span     = (region_lines < window.lines()) ? region_lines : window.lines();
    req.line = window.base_line + (region_start + rng.below(span)) % window.lines();
    if (rng.chance(outside_percent)) req.line = req.line + window.lines() * rng.range(1, 3);
    req.phys = map.decode_line(req.tenant, req.line);
    req.data = rng.data();
    if (!req.write) req.strb = '0;
    else if (rng.chance(empty_percent)) req.strb = '0;
    else if (rng.chance(partial_percent)) req.strb = rng.strb() & rng.strb();
    else req.strb = '1;
    return req;
  endfunction
endclass
