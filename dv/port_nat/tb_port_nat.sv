// ============================================================================
// tb_port_nat.sv
// Native port testbench with fabric, queue and channel models
// ============================================================================

module tb_port_nat;

  import stk_pkg::*;
  import tb_port_nat_pkg::*;

  localparam int unsigned DRAIN_LIMIT = 20000;

  // ==========================================================================
  // Clock and DUT
  // ==========================================================================

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic                  rst_n;
  logic                  open;
  stk_nat_req_t          nat_req;
  stk_nat_rsp_t          nat_rsp;
  stk_port_cfg_t         port_cfg;
  stk_map_cfg_t          map_cfg;
  stk_tenant_cfg_t       tenant_cfg  [NUM_TENANTS];
  stk_qos_cfg_t          qos_cfg;
  logic [TENANTS-1:0]    adm_valid   [CHANNELS];
  stk_chan_req_t         adm_req     [CHANNELS][TENANTS];
  logic [TENANTS-1:0]    adm_grant   [CHANNELS];
  stk_wdata_t            wdata;
  logic                  rsp_valid;
  stk_line_rsp_t         rsp;
  stk_lat_sample_t       lat_sample;
  logic                  idle;

  stk_port_nat #(
      .CFG       (STK_CFG_NAT),
      .PORT_INDEX(PORT_INDEX)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .open_i      (open),
      .nat_req_i   (nat_req),
      .nat_rsp_o   (nat_rsp),
      .port_cfg_i  (port_cfg),
      .map_cfg_i   (map_cfg),
      .tenant_cfg_i(tenant_cfg),
      .qos_cfg_i   (qos_cfg),
      .adm_valid_o (adm_valid),
      .adm_req_o   (adm_req),
      .adm_grant_i (adm_grant),
      .wdata_o     (wdata),
      .rsp_valid_i (rsp_valid),
      .rsp_i       (rsp),
      .lat_sample_o(lat_sample),
      .idle_o      (idle)
  );

  // ==========================================================================
  // Model state
  // ==========================================================================

  longint unsigned cycle;
  int unsigned     errors;
  int unsigned     serial;

  // Fabric
  bit              sending;
  int unsigned     send_pct;
  int unsigned     rsp_credit_pct;
  int unsigned     outside_pct;
  int unsigned     partial_pct;
  bit              multi_tenant;
  int unsigned     rd_credits;
  int unsigned     wr_credits;
  int unsigned     rsp_credits;
  bit [7:0]        rd_free_tags  [$];
  bit [7:0]        wr_free_tags  [$];
  outstanding_t    rd_out        [int];
  outstanding_t    wr_out        [int];
  int unsigned     rd_held       [TENANTS];
  int unsigned     wr_lines      [TENANTS];
  stk_data_t       fabric_mem    [longint unsigned];
  stk_lat_sample_t sample_expect [$];

  // Admission model
  expect_push_t    push_expect   [CHANNELS][TENANTS][$];
  int unsigned     grant_pct     [CHANNELS];
  int              grant_tenant  [CHANNELS];

  // Channel model
  stk_data_t       channel_mem   [longint unsigned];
  channel_return_t returns       [$];
  expect_push_t    wdata_expect  [$];
  longint unsigned hold_next_read;
  stk_line_addr_t  forced_reads  [$];
  bit              open_before;

  // Counts
  int unsigned     reads_done;
  int unsigned     writes_done;
  int unsigned     decerr_done;
  int unsigned     poison_done;
  int unsigned     samples_done;
  int unsigned     out_of_order;
  int unsigned     max_rd_out;
  int unsigned     cap_hits;
  int unsigned     closed_sent;
  int unsigned     long_exact;
  int unsigned     long_saturated;
  int unsigned     last_read_serial;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic void error(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic stk_data_t channel_read(input longint unsigned key);
    return channel_mem.exists(key) ? channel_mem[key] : initial_data(key);
  endfunction

  function automatic stk_data_t fabric_read(input longint unsigned key);
    return fabric_mem.exists(key) ? fabric_mem[key] : initial_data(key);
  endfunction

  function automatic void models_clear();
    rd_credits  = 0;
    wr_credits  = 0;
    rsp_credits = 0;
    rd_free_tags.delete();
    wr_free_tags.delete();
    for (int unsigned t = 0; t < 256; t++) begin
      rd_free_tags.push_back(8'(t));
      wr_free_tags.push_back(8'(t));
    end
    rd_free_tags.shuffle();
    wr_free_tags.shuffle();
    rd_out.delete();
    wr_out.delete();
    for (int unsigned t = 0; t < TENANTS; t++) begin
      rd_held[t]  = 0;
      wr_lines[t] = 0;
    end
    sample_expect.delete();
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      for (int unsigned t = 0; t < TENANTS; t++) begin
        push_expect[c][t].delete();
      end
    end
    returns.delete();
    wdata_expect.delete();
    // The stack keeps its contents over a reset, so the fabric's view of
    // memory restarts from what the channel model holds.
    fabric_mem = channel_mem;
  endfunction

  // ==========================================================================
  // Sampling at the rising edge
  // ==========================================================================

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      sample_fabric();
      sample_admission();
    end else if (nat_rsp.rd_credit || nat_rsp.wr_credit || nat_rsp.valid) begin
      error("credit or response while in reset");
    end
  end

  task automatic sample_fabric();
    // Credits granted by the port
    if (nat_rsp.rd_credit) rd_credits++;
    if (nat_rsp.wr_credit) wr_credits++;
    // The grant is registered, so a pulse can trail the closing by one cycle
    if (!open_before && (nat_rsp.rd_credit || nat_rsp.wr_credit)) begin
      error("credit granted while the port is closed");
    end
    open_before = open;
    if (rd_credits + rd_out.size() > RD_CREDITS) error("more than 128 read credits outstanding");
    if (wr_credits + wr_out.size() > WR_CREDITS) error("more than 64 write credits outstanding");

    // Response credit granted this cycle
    if (nat_req.rsp_credit) rsp_credits++;

    // Request sent this cycle
    if (nat_req.valid) begin
      record_send();
    end

    // Response
    if (nat_rsp.valid) begin
      check_response();
    end

    // Latency sample
    if (lat_sample.valid) begin
      if (sample_expect.size() == 0) begin
        error("latency sample without a read response");
      end else begin
        stk_lat_sample_t expected;
        expected = sample_expect.pop_front();
        if (lat_sample.tenant != expected.tenant || lat_sample.cycles != expected.cycles) begin
          error($sformatf("latency sample tenant %0d cycles %0d, expected %0d %0d",
                          lat_sample.tenant, lat_sample.cycles, expected.tenant,
                          expected.cycles));
        end
        samples_done++;
        if (expected.cycles == 16'hFFFF) long_saturated++;
        else if (expected.cycles >= 16'h8000) long_exact++;
      end
    end
  endtask

  task automatic record_send();
    outstanding_t    entry;
    expect_push_t    exp;
    stk_tenant_t     tenant;
    stk_phys_addr_t  phys;
    longint unsigned key;
    bit              accepted_inside;

    tenant = multi_tenant ? nat_req.tenant : port_cfg.tenant_id;
    accepted_inside = in_window(int'(tenant), nat_req.addr) && open;
    if (!open) closed_sent++;
    phys   = map_line(int'(tenant), nat_req.addr);
    key    = phys_key(phys);

    serial++;
    entry.serial     = serial;
    entry.tenant     = tenant;
    entry.sent       = cycle;
    entry.in_queue   = accepted_inside;
    entry.admitted   = 1'b0;
    entry.check_data = 1'b0;
    entry.data       = '0;
    entry.status     = accepted_inside ? NAT_OK : NAT_DECERR;

    exp.serial = serial;
    exp.write  = nat_req.write;
    exp.tag    = nat_req.tag;
    exp.tenant = tenant;
    exp.phys   = phys;
    exp.data   = nat_req.data;
    exp.strb   = nat_req.strb;

    if (nat_req.write) begin
      if (wr_credits == 0) error("test sent a write without a credit");
      wr_credits--;
      if (wr_out.exists(int'(nat_req.tag))) error("test reused an outstanding write tag");
      if (accepted_inside) fabric_mem[key] = merge(fabric_read(key), nat_req.data, nat_req.strb);
      wr_out[int'(nat_req.tag)] = entry;
      wr_lines[tenant]++;
      if (wr_lines[tenant] == 32'(qos_cfg.wr_line_cap[tenant]) && wr_lines[tenant] < WR_CREDITS) begin
        cap_hits++;
      end
      if (wr_lines[tenant] > 32'(qos_cfg.wr_line_cap[tenant])) begin
        error($sformatf("tenant %0d holds %0d write lines, cap %0d", tenant, wr_lines[tenant],
                        qos_cfg.wr_line_cap[tenant]));
      end
    end else begin
      if (rd_credits == 0) error("test sent a read without a credit");
      rd_credits--;
      if (rd_out.exists(int'(nat_req.tag))) error("test reused an outstanding read tag");
      if (accepted_inside) begin
        entry.status     = bad_line(phys) ? NAT_POISON : NAT_OK;
        entry.check_data = !bad_line(phys);
        entry.data       = fabric_read(key);
      end else begin
        entry.check_data = 1'b1;
        entry.data       = '0;
      end
      rd_out[int'(nat_req.tag)] = entry;
      rd_held[tenant]++;
      if (rd_held[tenant] == 32'(qos_cfg.rd_slot_cap[tenant]) && rd_held[tenant] < RD_CREDITS) begin
        cap_hits++;
      end
      if (rd_held[tenant] > 32'(qos_cfg.rd_slot_cap[tenant])) begin
        error($sformatf("tenant %0d holds %0d read slots, cap %0d", tenant, rd_held[tenant],
                        qos_cfg.rd_slot_cap[tenant]));
      end
      if (rd_out.size() > max_rd_out) max_rd_out = rd_out.size();
    end
    if (accepted_inside) begin
      push_expect[phys.channel][tenant].push_back(exp);
    end
  endtask

  task automatic check_response();
    outstanding_t entry;
    int           tag;
    tag = int'(nat_rsp.tag);
    if (rsp_credits == 0) begin
      error("response without a response credit");
    end else begin
      rsp_credits--;
    end
    if (nat_rsp.write) begin
      if (!wr_out.exists(tag)) begin
        error($sformatf("write response with unknown tag %0d", tag));
        return;
      end
      entry = wr_out[tag];
      if (nat_rsp.status != entry.status) begin
        error($sformatf("write tag %0d status %s, expected %s", tag, nat_rsp.status.name(),
                        entry.status.name()));
      end
      if (entry.in_queue && !entry.admitted) begin
        error($sformatf("write tag %0d answered before admission", tag));
      end
      if (!entry.in_queue) begin
        wr_lines[entry.tenant]--;
      end
      if (nat_rsp.status == NAT_DECERR) decerr_done++;
      wr_out.delete(tag);
      wr_free_tags.push_back(8'(tag));
      writes_done++;
    end else begin
      stk_lat_sample_t sample;
      if (!rd_out.exists(tag)) begin
        error($sformatf("read response with unknown tag %0d", tag));
        return;
      end
      entry = rd_out[tag];
      if (nat_rsp.status != entry.status) begin
        error($sformatf("read tag %0d status %s, expected %s", tag, nat_rsp.status.name(),
                        entry.status.name()));
      end else if (entry.check_data && nat_rsp.data != entry.data) begin
        error($sformatf("read tag %0d data mismatch", tag));
      end
      if (entry.serial < last_read_serial) out_of_order++;
      last_read_serial = entry.serial;
      if (nat_rsp.status == NAT_DECERR) decerr_done++;
      if (nat_rsp.status == NAT_POISON) poison_done++;
      sample.valid  = 1'b1;
      sample.tenant = entry.tenant;
      sample.cycles = (cycle - entry.sent > 64'hFFFF) ? 16'hFFFF : 16'(cycle - entry.sent);
      sample_expect.push_back(sample);
      rd_held[entry.tenant]--;
      rd_out.delete(tag);
      rd_free_tags.push_back(8'(tag));
      reads_done++;
    end
  endtask

  // ---- Queue and channel models ----------------------------------------------

  task automatic sample_admission();
    // Write data of the write admitted at the previous edge
    while (wdata_expect.size() != 0) begin
      expect_push_t    exp;
      longint unsigned key;
      exp = wdata_expect.pop_front();
      key = phys_key(exp.phys);
      if (wdata.data != exp.data || wdata.strb != exp.strb) begin
        error($sformatf("write tag %0d line or strobes differ at admission", exp.tag));
      end
      channel_mem[key] = merge(channel_read(key), wdata.data, wdata.strb);
    end

    // Admissions, each against the oldest request of its channel and tenant
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      int t;
      t = grant_tenant[c];
      if (t >= 0) begin
        stk_chan_req_t req;
        expect_push_t  exp;
        req = adm_req[c][t];
        if (push_expect[c][t].size() == 0) begin
          error($sformatf("admission at channel %0d tenant %0d with nothing sent", c, t));
          continue;
        end
        exp = push_expect[c][t].pop_front();
        if (req.write != exp.write || req.bank_group != exp.phys.bank_group ||
            req.bank != exp.phys.bank || req.row != exp.phys.row ||
            req.column != exp.phys.column || 32'(req.port) != PORT_INDEX ||
            32'(req.tenant) != t || req.partial != (exp.write && exp.strb != '1) ||
            req.scrub || req.lc) begin
          error($sformatf("admitted request differs from tag %0d as sent", exp.tag));
        end
        if (req.write) begin
          wdata_expect.push_back(exp);
          if (wr_out.exists(int'(exp.tag))) begin
            wr_out[int'(exp.tag)].admitted = 1'b1;
            wr_lines[exp.tenant]--;
          end
        end else begin
          channel_return_t ret;
          longint unsigned key;
          key      = phys_key(exp.phys);
          ret.slot = req.slot;
          ret.resp = bad_line(exp.phys) ? RESP_SLVERR : RESP_OKAY;
          ret.data = channel_read(key);
          ret.due  = cycle + 2 + 64'($urandom_range(0, 40));
          if (hold_next_read != 0) begin
            ret.due        = cycle + hold_next_read;
            hold_next_read = 0;
          end
          returns.push_back(ret);
        end
      end
    end
    if (wdata_expect.size() > 1) error("more than one write admitted in a cycle");
  endtask

  // ==========================================================================
  // Driving at the falling edge
  // ==========================================================================

  always @(negedge clk) begin
    drive_grants();
    drive_channel();
    drive_fabric();
  end

  task automatic drive_grants();
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      int candidates[$];
      grant_tenant[c] = -1;
      adm_grant[c]    = '0;
      for (int unsigned t = 0; t < TENANTS; t++) begin
        if (adm_valid[c][t]) candidates.push_back(int'(t));
      end
      if (rst_n && candidates.size() != 0 && $urandom_range(1, 100) <= grant_pct[c]) begin
        grant_tenant[c]               = candidates[$urandom_range(0, candidates.size() - 1)];
        adm_grant[c][grant_tenant[c]] = 1'b1;
      end
    end
  endtask

  task automatic drive_channel();
    int due[$];
    rsp_valid = 1'b0;
    rsp       = '0;
    if (!rst_n) return;
    for (int unsigned i = 0; i < returns.size(); i++) begin
      if (returns[i].due <= cycle) due.push_back(int'(i));
    end
    if (due.size() != 0) begin
      int pick;
      pick      = due[$urandom_range(0, due.size() - 1)];
      rsp_valid = 1'b1;
      rsp.slot  = returns[pick].slot;
      rsp.resp  = returns[pick].resp;
      rsp.data  = returns[pick].data;
      returns.delete(pick);
    end
  endtask

  task automatic drive_fabric();
    nat_req            = '0;
    nat_req.rsp_credit = rst_n && (rsp_credits < RSP_CREDIT_MAX) &&
        ($urandom_range(1, 100) <= rsp_credit_pct);
    if (rst_n && forced_reads.size() != 0 && rd_credits != 0) begin
      nat_req.valid = 1'b1;
      nat_req.tag   = rd_free_tags.pop_front();
      nat_req.addr  = forced_reads.pop_front();
      return;
    end
    if (!rst_n || !sending || $urandom_range(1, 100) > send_pct) return;
    if (rd_credits != 0 && (wr_credits == 0 || $urandom_range(0, 1) == 1)) begin
      nat_req.write = 1'b0;
      nat_req.tag   = rd_free_tags.pop_front();
    end else if (wr_credits != 0) begin
      nat_req.write = 1'b1;
      nat_req.tag   = wr_free_tags.pop_front();
    end else begin
      return;
    end
    nat_req.valid  = 1'b1;
    nat_req.tenant = multi_tenant ? stk_tenant_t'($urandom_range(0, TENANTS - 1)) :
        stk_tenant_t'($urandom);
    begin
      int unsigned    tenant;
      stk_line_addr_t offset;
      tenant = multi_tenant ? int'(nat_req.tenant) : int'(port_cfg.tenant_id);
      // A few hot lines make same-line meetings frequent
      offset = ($urandom_range(0, 3) == 0) ? stk_line_addr_t'($urandom_range(0, 15) * 37) :
          stk_line_addr_t'($urandom_range(0, (1 << WIN_LOG2) - 1));
      nat_req.addr = window_base(tenant) + offset;
      if ($urandom_range(1, 100) <= outside_pct) begin
        nat_req.addr = nat_req.addr + stk_line_addr_t'(1 << WIN_LOG2);
      end
    end
    if (nat_req.write) begin
      for (int unsigned w = 0; w < DATA_W / 32; w++) nat_req.data[32*w+:32] = $urandom;
      nat_req.strb = '1;
      if ($urandom_range(1, 100) <= partial_pct) nat_req.strb = {$urandom, $urandom};
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_phase(input int unsigned grant, input int unsigned credit);
    for (int unsigned c = 0; c < CHANNELS; c++) grant_pct[c] = grant;
    rsp_credit_pct = credit;
  endtask

  task automatic run_random(input int unsigned cycles);
    int unsigned done;
    done = 0;
    while (done < cycles) begin
      for (int unsigned c = 0; c < CHANNELS; c++) begin
        grant_pct[c] = ($urandom_range(0, 3) == 0) ? 5 : (($urandom_range(0, 1) == 0) ? 60 : 100);
      end
      case ($urandom_range(0, 3))
        0:       rsp_credit_pct = 0;
        1:       rsp_credit_pct = 15;
        default: rsp_credit_pct = 100;
      endcase
      wait_cycles(250);
      done += 250;
    end
  endtask

  task automatic drain(input string name);
    int unsigned waited;
    sending = 1'b0;
    set_phase(100, 100);
    waited = 0;
    while ((rd_out.size() != 0 || wr_out.size() != 0 || !idle) && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(4);
    if (waited >= DRAIN_LIMIT) begin
      error($sformatf("%s: drain timed out, %0d reads and %0d writes left", name, rd_out.size(),
                      wr_out.size()));
    end
    if (sample_expect.size() != 0) error($sformatf("%s: latency samples missing", name));
  endtask

  task automatic reset_port(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    models_clear();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic expect_credits(input string name, input int unsigned reads,
                                input int unsigned writes);
    if (rd_credits != reads || wr_credits != writes) begin
      error($sformatf("%s: fabric holds %0d read and %0d write credits, expected %0d and %0d",
                      name, rd_credits, wr_credits, reads, writes));
    end
  endtask

  initial begin
    rst_n          = 1'b1;
    #1;
    rst_n          = 1'b0;
    open           = 1'b0;
    open_before    = 1'b0;
    sending        = 1'b0;
    send_pct       = 80;
    rsp_credit_pct = 100;
    outside_pct    = 4;
    partial_pct    = 25;
    multi_tenant   = 1'b0;
    hold_next_read = 0;
    nat_req        = '0;
    rsp_valid      = 1'b0;
    rsp            = '0;
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      grant_tenant[c] = -1;
      adm_grant[c]    = '0;
    end

    map_cfg                = '0;
    map_cfg.col_sel        = {4'd3, 4'd2, 4'd1, 4'd0};
    map_cfg.channel_sel    = {4'd5, 4'd4};
    map_cfg.bank_group_sel = {4'd7, 4'd6};
    map_cfg.bank_sel       = {4'd9, 4'd8};
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      tenant_cfg[t]          = '0;
      tenant_cfg[t].enable   = 1'b1;
      tenant_cfg[t].win_base = window_base(t);
      tenant_cfg[t].win_log2 = WIN_LOG2_W'(WIN_LOG2);
      tenant_cfg[t].row_base = row_base(t);
    end
    port_cfg.tenant_src = TENANT_FROM_REG;
    port_cfg.tenant_id  = 3'd3;
    qos_cfg             = STK_QOS_CFG_RESET;
    models_clear();

    // ---- Closed port: no credits before open -----------------------------------
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(100);
    expect_credits("closed", 0, 0);

    // ---- Credits after open, one per cycle each --------------------------------
    @(negedge clk);
    open = 1'b1;
    wait_cycles(140);
    expect_credits("open", RD_CREDITS, WR_CREDITS);

    // ---- Random traffic, one tenant ---------------------------------------------
    sending = 1'b1;
    run_random(12000);

    // ---- Port closed in mid traffic: refused with NAT_DECERR -------------------
    // Credits pile up at the fabric first, so that many requests meet the
    // closed port
    send_pct = 5;
    set_phase(100, 100);
    wait_cycles(300);
    send_pct = 80;
    @(negedge clk);
    open = 1'b0;
    wait_cycles(60);
    @(negedge clk);
    open = 1'b1;
    run_random(3000);
    drain("single tenant");
    expect_credits("single tenant", RD_CREDITS, WR_CREDITS);
    if (!idle) error("port not idle after drain");

    // ---- Several tenants from the request field ---------------------------------
    multi_tenant        = 1'b1;
    port_cfg.tenant_src = TENANT_FROM_USER;
    sending             = 1'b1;
    run_random(12000);

    // ---- Reset in mid traffic ---------------------------------------------------
    sending = 1'b0;
    reset_port(7);
    wait_cycles(1);
    if (rd_credits != 0 || wr_credits != 0) error("credits granted in the first cycle after reset");
    wait_cycles(150);
    expect_credits("after reset", RD_CREDITS, WR_CREDITS);
    sending = 1'b1;
    run_random(6000);
    drain("after reset");
    expect_credits("after reset drain", RD_CREDITS, WR_CREDITS);

    // ---- Per-tenant caps, several tenants -----------------------------------------
    // Write lines are counted until admission, so no write leaves the window here.
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      qos_cfg.rd_slot_cap[t] = 8'(4 + 3 * t);
      qos_cfg.wr_line_cap[t] = 7'(2 + t);
    end
    outside_pct = 0;
    // Caps are set before the port opens, as software sets them before init
    reset_port(3);
    wait_cycles(150);
    sending = 1'b1;
    set_phase(20, 100);
    wait_cycles(4000);
    set_phase(5, 30);
    wait_cycles(4000);
    drain("caps, several tenants");

    // ---- Per-tenant caps, register tenant -------------------------------------------
    multi_tenant        = 1'b0;
    port_cfg.tenant_src = TENANT_FROM_REG;
    port_cfg.tenant_id  = 3'd6;
    sending             = 1'b1;
    set_phase(10, 100);
    wait_cycles(3000);
    drain("caps, register tenant");
    if (rd_credits + rd_out.size() > 32'(qos_cfg.rd_slot_cap[6]) ||
        wr_credits + wr_out.size() > 32'(qos_cfg.wr_line_cap[6])) begin
      error("register tenant holds more credits than its caps");
    end
    qos_cfg     = STK_QOS_CFG_RESET;
    outside_pct = 4;
    wait_cycles(200);
    expect_credits("caps lifted", RD_CREDITS, WR_CREDITS);

    // ---- Long waits: exact below 2^16 cycles, saturated above --------------------
    sending = 1'b0;
    set_phase(100, 100);
    hold_next_read = 40000;
    forced_reads.push_back(stk_line_addr_t'(window_base(6) + 12));
    wait_cycles(40100);
    hold_next_read = 70000;
    forced_reads.push_back(stk_line_addr_t'(window_base(6) + 13));
    wait_cycles(70100);
    drain("long waits");

    // ---- Final random run ---------------------------------------------------------
    sending = 1'b1;
    run_random(6000);
    drain("final");
    expect_credits("final", RD_CREDITS, WR_CREDITS);

    $display("reads %0d writes %0d decerr %0d poison %0d samples %0d out-of-order %0d",
             reads_done, writes_done, decerr_done, poison_done, samples_done, out_of_order);
    $display("max reads out %0d, cap hits %0d, sent while closed %0d, long samples %0d exact %0d saturated",
             max_rd_out, cap_hits, closed_sent, long_exact, long_saturated);
    if (reads_done < 10000 || writes_done < 5000 || decerr_done < 200 || poison_done < 20 ||
        out_of_order < 1000 || max_rd_out < RD_CREDITS || cap_hits < 100 || closed_sent < 20 || long_exact != 1 ||
        long_saturated != 1) begin
      error("test did not reach its traffic targets");
    end
    if (errors == 0) $display("PASS: test-port-nat");
    else $display("FAIL: test-port-nat (%0d errors)", errors);
    $finish;
  end

endmodule
