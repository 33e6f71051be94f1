// ============================================================================
// stk_nat_tb_tests.svh
// stk_nat top-level tests, selected by +test=NAME
// ============================================================================

class stk_nat_tb_tests;
  stk_nat_tb_env env;
  stk_tb_rng     rng;
  int unsigned   txns;

  function new(stk_nat_tb_env env, longint unsigned seed);
    this.env = env;
    rng = new(seed ^ 64'h4E41_5400);
    if (!$value$plusargs("txns=%d", txns)) txns = 1000;
  endfunction

  // ---- Helpers -------------------------------------------------------------------

  // One request of a tenant. The tenant field carries the tenant, which the
  // port uses only when PORT_CFG.TENANT_SRC is set.
  function stk_nat_tb_req make(int unsigned port, bit write, int unsigned tenant,
                               longint unsigned line, stk_strb_t strb = '1);
    stk_nat_tb_req req;
    req              = new();
    req.port         = port;
    req.write        = write;
    req.tenant       = env.port_from_field[port] ? tenant : env.port_tenant[port];
    req.tenant_field = 3'(tenant);
    req.line         = line;
    req.phys         = env.map.decode_line(req.tenant, line);
    req.data         = rng.data();
    req.strb         = write ? strb : '0;
    return req;
  endfunction

  function longint unsigned base(int unsigned tenant);
    return env.setup.tenant[tenant].base_line;
  endfunction

  task wait_done(stk_nat_tb_req req, int unsigned limit = 20000);
    for (int i = 0; i < int'(limit) && !req.done; i++) @(env.clock.tick);
    if (!req.done) stk_tb_log::error({"no response in time: ", req.text()});
  endtask

  task run_req(stk_nat_tb_req req);
    env.nat[req.port].push(req);
    wait_done(req);
  endtask

  function void expect_status(stk_nat_tb_req req, stk_nat_status_e expected, string what);
    if (!req.done) return;
    if (req.status != expected)
      stk_tb_log::error(
          $sformatf(
          "%s: status %s, expected %s, %s", what, req.status.name(), expected.name(), req.text()));
  endfunction

  function void expect_data(stk_nat_tb_req req, stk_data_t expected, string what);
    if (!req.done) return;
    expect_status(req, NAT_OK, what);
    if (req.rdata != expected)
      stk_tb_log::error($sformatf(
                        "%s: read data differs from the expected line, %s", what, req.text()));
  endfunction

  function stk_data_t merge(stk_data_t old_data, stk_data_t new_data, stk_strb_t strb);
    stk_data_t value;
    value = old_data;
    for (int lane = 0; lane < STRB_W; lane++)
    if (strb[lane]) value[lane*8+:8] = new_data[lane*8+:8];
    return value;
  endfunction

  function stk_data_t background(int unsigned tenant, longint unsigned line);
    stk_tb_phys_t phys;
    phys = env.map.decode_line(tenant, line);
    return stk_tb_background(
        phys.channel, stk_tb_key(phys.bank_group, phys.bank, phys.row, phys.column)
    );
  endfunction

  function int unsigned key_of(int unsigned tenant, longint unsigned line);
    stk_tb_phys_t phys;
    phys = env.map.decode_line(tenant, line);
    return stk_tb_key(phys.bank_group, phys.bank, phys.row, phys.column);
  endfunction

  task expect_counter(int unsigned channel, int unsigned which, longint expected, string what);
    bit [31:0] value;
    env.apb.read(REG_CNT + 'h10 * channel + 4 * which, value);
    if (value != expected)
      stk_tb_log::error($sformatf(
                        "%s: ch%0d counter 0x%03h is %0d, expected %0d",
                        what,
                        channel,
                        REG_CNT + 'h10 * channel + 4 * which,
                        value,
                        expected
                        ));
  endtask

  // Random response-credit grants and request gaps on every port
  function void randomize_ports();
    foreach (env.nat[p]) begin
      env.nat[p].rsp_percent  = rng.chance(30) ? 100 : rng.range(20, 95);
      env.nat[p].rsp_hold_max = rng.chance(50) ? 255 : rng.range(1, 12);
      env.nat[p].gap_percent  = rng.chance(50) ? 0 : rng.range(5, 40);
      env.nat[p].tag_range    = rng.chance(25) ? rng.range(8, 40) : 256;
      stk_tb_log::info($sformatf(
                       "port %0d: tenant %s, response credit %0d%% holding at most %0d, gap %0d%%, %0d tags",
                       p,
                       env.port_from_field[p] ? "from the request" : $sformatf(
                           "%0d from PORT_CFG", env.port_tenant[p]
                       ),
                       env.nat[p].rsp_percent,
                       env.nat[p].rsp_hold_max,
                       env.nat[p].gap_percent,
                       env.nat[p].tag_range
                       ));
    end
  endfunction

  task run_traffic(int unsigned count);
    foreach (env.nat[p]) env.start_traffic(p, count);
    env.drain("traffic");
  endtask

  // Full writes of a range of a tenant's lines, so later reads carry known data
  task fill(int unsigned tenant, longint unsigned first, longint unsigned count,
            int unsigned port = 0);
    for (longint unsigned i = 0; i < count; i++) begin
      env.nat[port].push(make(port, 1, tenant, base(tenant) + first + i));
      while (env.nat[port].queued() > 8) @(env.clock.tick);
    end
    env.drain("fill");
  endtask

  // ---- Dispatcher ------------------------------------------------------------------

  task run(string name);
    case (name)
      "smoke":           smoke();
      "random":          random_traffic();
      "order":           order();
      "poison":          poison();
      "decerr":          decerr();
      "reset_mid":       reset_mid();
      "fair_share":      fair_share();
      "r13_counters":    r13_counters();
      "counters_snap":   counters_snap();
      "counters_reset":  counters_reset();
      "latency_limit":   latency_limit();
      "counters_closed": counters_closed();
      "reset_first_cycle": reset_first_cycle();
      "lc_isolation":    lc_isolation();
      default: begin
        stk_tb_log::error({"unknown test ", name});
      end
    endcase
  endtask

  // ---- Smoke -------------------------------------------------------------------------

  task smoke();
    stk_nat_tb_req write;
    stk_nat_tb_req read;
    stk_data_t     expected;
    stk_strb_t     strb;
    env.bring_up();

    // full write and read back, tenant from the request field
    write = make(0, 1, 3, base(3) + 100);
    run_req(write);
    expect_status(write, NAT_OK, "smoke write");
    read = make(0, 0, 3, base(3) + 100);
    run_req(read);
    expect_data(read, write.data, "smoke read after write");

    // tenant from PORT_CFG, the request field is ignored
    write = make(1, 1, 6, base(1) + 7);
    write.tenant_field = 3'd6;
    run_req(write);
    read = make(1, 0, 5, base(1) + 7);
    run_req(read);
    expect_data(read, write.data, "smoke read with the tenant of PORT_CFG");

    // fresh line
    read = make(2, 0, 2, base(2) + 5000);
    run_req(read);
    expect_data(read, background(2, base(2) + 5000), "smoke read of a fresh line");

    // partial write and an empty-strobe write
    strb  = rng.strb();
    write = make(4, 1, 3, base(3) + 100, strb);
    run_req(write);
    expected = merge(env.sb.find(3, base(3) + 100).base_data, write.data, strb);
    write = make(4, 1, 3, base(3) + 100, '0);
    run_req(write);
    expect_status(write, NAT_OK, "smoke write with no strobe");
    read = make(6, 0, 3, base(3) + 100);
    run_req(read);
    expect_data(read, expected, "smoke read after a partial write");

    // outside the window
    read = make(0, 0, 3, base(3) - 1);
    run_req(read);
    expect_status(read, NAT_DECERR, "smoke read outside the window");
    write = make(0, 1, 3, base(3) + env.setup.tenant[3].lines());
    run_req(write);
    expect_status(write, NAT_DECERR, "smoke write outside the window");

    // unmapped APB address
    begin
      bit [31:0] value;
      env.apb.read('h1000 - 4 * 3, value, 1);
    end
    env.quiesce();
  endtask

  // ---- Constrained-random traffic on all eight ports ---------------------------------

  task random_traffic();
    env.bring_up();
    randomize_ports();
    foreach (env.traffic[p]) begin
      env.traffic[p].read_percent    = rng.range(30, 70);
      env.traffic[p].partial_percent = rng.range(5, 30);
      env.traffic[p].region_lines    = rng.chance(50) ? 256 : 4096;
    end
    run_traffic(txns);
    env.quiesce();
  endtask

  // ---- Same-address order --------------------------------------------------------------

  task order();
    int unsigned rounds;
    rounds = 24;
    // every port with tenant 0, half of them through PORT_CFG
    foreach (env.port_tenant[p]) env.port_tenant[p] = 0;
    env.bring_up();

    // one port: read, write, read, partial write, read, write, read, sent
    // back to back against credits already held
    for (int i = 0; i < int'(rounds); i++) begin
      stk_nat_tb_req   reads [4];
      stk_nat_tb_req   writes[3];
      longint unsigned line;
      int unsigned     port;
      stk_data_t       value;
      stk_strb_t       strb;
      port = rng.below(8);
      line = base(0) + 64 * i + rng.below(64);
      value = env.sb.find(0, line).base_data;
      strb = rng.strb();
      reads[0] = make(port, 0, 0, line);
      writes[0] = make(port, 1, 0, line);
      reads[1] = make(port, 0, 0, line);
      writes[1] = make(port, 1, 0, line, strb);
      reads[2] = make(port, 0, 0, line);
      writes[2] = make(port, 1, 0, line);
      reads[3] = make(port, 0, 0, line);
      env.nat[port].push(reads[0]);
      env.nat[port].push(writes[0]);
      env.nat[port].push(reads[1]);
      env.nat[port].push(writes[1]);
      env.nat[port].push(reads[2]);
      env.nat[port].push(writes[2]);
      env.nat[port].push(reads[3]);
      foreach (reads[k]) wait_done(reads[k]);
      foreach (writes[k]) wait_done(writes[k]);
      expect_data(reads[0], value, "order: read before a write of its port");
      expect_data(reads[1], writes[0].data, "order: read after a write of its port");
      expect_data(reads[2], merge(writes[0].data, writes[1].data, strb),
                  "order: read after a partial write of its port");
      expect_data(reads[3], writes[2].data, "order: read after a second full write");
    end

    // across ports: a read sent after another port's write response returns
    // that write, at gaps of 0 to 7 cycles
    for (int i = 0; i < int'(rounds); i++) begin
      stk_nat_tb_req   write;
      stk_nat_tb_req   read;
      longint unsigned line;
      int unsigned     writer;
      int unsigned     reader;
      writer = rng.below(8);
      reader = (writer + 1 + rng.below(7)) % 8;
      line   = base(0) + 4096 + rng.below(64);
      write  = make(writer, 1, 0, line, rng.chance(30) ? rng.strb() : '1);
      run_req(write);
      env.clock.wait_cycles(rng.below(8));
      read = make(reader, 0, 0, line);
      run_req(read);
      expect_data(read, env.sb.find(0, line).base_data, "order: read after another port's write");
    end
    env.quiesce();

    // hot lines: all eight ports on 16 lines, many partial writes
    randomize_ports();
    foreach (env.traffic[p]) begin
      env.traffic[p].tenants         = '{0};
      env.traffic[p].region_start    = 8192;
      env.traffic[p].region_lines    = 16;
      env.traffic[p].partial_percent = 40;
      env.traffic[p].outside_percent = 0;
    end
    run_traffic(txns / 4);
    env.quiesce();
  endtask

  // ---- Poison and PHY faults --------------------------------------------------------------

  task poison();
    stk_nat_tb_req   req;
    longint unsigned line;
    int unsigned     key;
    stk_tb_phys_t    phys;
    stk_strb_t       strb;
    env.bring_up();

    line = base(0) + 300;
    phys = env.map.decode_line(0, line);
    key  = key_of(0, line);
    run_req(make(0, 1, 0, line));
    env.quiesce();

    // uncorrectable line, read and partial write
    env.phy.chan[phys.channel].corrupt(key, 9);
    env.sb.mark_uncorrectable(0, line);
    req = make(0, 0, 0, line);
    run_req(req);
    expect_status(req, NAT_POISON, "poison: read of an uncorrectable line");
    strb = rng.strb();
    if (strb == '1) strb[0] = 0;
    req = make(2, 1, 0, line, strb);
    run_req(req);
    expect_status(req, NAT_OK, "poison: partial write to an uncorrectable line");
    env.quiesce();
    if (!env.phy.chan[phys.channel].stored_poison.exists(key))
      stk_tb_log::error("poison: merged line was not stored with the poison pattern");
    req = make(4, 0, 0, line);
    run_req(req);
    expect_status(req, NAT_POISON, "poison: read after the partial write");
    expect_counter(phys.channel, 1, 2, "poison: CNT_UNCORRECTABLE (read and RMW read)");
    expect_counter(phys.channel, 2, 1, "poison: CNT_POISON");
    env.apb.expect_read(REG_IRQ_STATUS, (1 << IRQ_UNCORRECTABLE) | (1 << IRQ_POISON),
                        (1 << IRQ_UNCORRECTABLE) | (1 << IRQ_POISON), "poison: IRQ_STATUS");

    // a full write makes it good again
    req = make(6, 1, 0, line);
    run_req(req);
    begin
      stk_nat_tb_req read;
      read = make(2, 0, 0, line);
      run_req(read);
      expect_data(read, req.data, "poison: read after a full write");
    end

    // correctable errors are corrected
    line = base(0) + 301;
    key  = key_of(0, line);
    phys = env.map.decode_line(0, line);
    env.phy.chan[phys.channel].corrupt(key, 3);
    req = make(6, 0, 0, line);
    run_req(req);
    expect_data(req, background(0, line), "poison: read of a line with three symbol errors");
    run_req(make(0, 1, 0, line));

    // a dropped read-valid poisons that read only
    env.quiesce();
    line = base(0) + 302;
    phys = env.map.decode_line(0, line);
    env.phy.chan[phys.channel].drop_next = 1;
    req = make(4, 0, 0, line);
    run_req(req);
    expect_status(req, NAT_POISON, "poison: read whose read-valid was dropped");
    env.quiesce();
    req = make(4, 0, 0, line);
    run_req(req);
    expect_data(req, background(0, line), "poison: read again after the dropped read-valid");
    env.apb.expect_read(REG_PHY_ERROR, 1 << phys.channel, 32'hFF, "poison: PHY_ERROR");

    // random traffic with PHY errors on one channel
    foreach (env.traffic[p]) env.traffic[p].region_lines = 512;
    env.phy.chan[2].error_percent = 20;
    env.phy.chan[2].error_max = 4;
    run_traffic(txns / 4);
    env.phy.chan[2].error_percent = 0;
    env.phy.chan[2].error_max = 0;
    env.quiesce();
  endtask

  // ---- Requests outside the tenant window --------------------------------------------------

  task decerr();
    longint count_col;
    stk_nat_tb_req reqs[$];
    env.setup.tenant[7].enable = 0;
    env.bring_up();
    fill(5, 0, 32, 5);
    env.quiesce();

    count_col = 0;
    foreach (env.phy.chan[c]) count_col += env.phy.chan[c].count_rd + env.phy.chan[c].count_wr;

    // below and above each window, and anywhere in a disabled one, from
    // every port, reads and writes back to back
    for (int i = 0; i < 64; i++) begin
      int unsigned     port;
      int unsigned     tenant;
      longint unsigned line;
      stk_nat_tb_req   req;
      port   = rng.below(8);
      tenant = env.port_from_field[port] ? rng.below(8) : env.port_tenant[port];
      case (rng.below(
          3
      ))
        0: line = base(tenant) - 1 - rng.below(1000);
        1: line = base(tenant) + env.setup.tenant[tenant].lines() * rng.range(1, 4) + rng.below(32);
        default: line = base(tenant) + env.setup.tenant[tenant].lines() + rng.below(32);
      endcase
      if (tenant == 7) line = base(7) + rng.below(32);
      req = make(port, rng.chance(50), tenant, line, rng.chance(50) ? '1 : rng.strb());
      if (req.phys.in_window) continue;
      reqs.push_back(req);
      env.nat[port].push(req);
    end
    foreach (reqs[i]) wait_done(reqs[i]);
    foreach (reqs[i]) expect_status(reqs[i], NAT_DECERR, "decerr");
    foreach (env.phy.chan[c]) count_col -= env.phy.chan[c].count_rd + env.phy.chan[c].count_wr;
    if (count_col != 0)
      stk_tb_log::error(
          $sformatf("decerr: %0d column commands for requests outside their window", -count_col));
    stk_tb_log::info($sformatf("decerr: %0d requests outside their window answered", reqs.size()));

    // outside writes aliasing filled lines, mixed with reads of them
    for (int i = 0; i < 32; i++) begin
      env.nat[5].push(make(5, 1, 5, base(5) + env.setup.tenant[5].lines() + i));
      env.nat[5].push(make(5, 0, 5, base(5) + i));
    end
    env.drain("aliases");

    // random traffic with more requests outside
    foreach (env.traffic[p]) env.traffic[p].outside_percent = 25;
    run_traffic(txns / 2);
    env.quiesce();
  endtask

  // ---- Reset in mid-traffic and the first cycles after it ---------------------------------

  // Resets with an APB read of ID queued, so it starts in the first cycle
  // after rst_ni rises. Port 0 and 1 give a response credit in the first
  // cycle out of reset, port 2 also one two cycles earlier, which the port
  // must ignore.
  task reset_with_first_access(int unsigned cycles);
    stk_tb_apb_op id_read;
    fork
      env.reset(cycles, 0);
      begin
        env.clock.wait_cycles(1);
        id_read = new();
        id_read.addr = REG_ID;
        env.apb.queue.push_back(id_read);
      end
    join
    while (!id_read.done) @(env.clock.tick);
    if (id_read.rdata != ID_VALUE || id_read.slverr)
      stk_tb_log::error(
          $sformatf("APB read of ID in the first cycle after reset returned 0x%08h", id_read.rdata
          ));
  endtask

  task reset_mid();
    stk_nat_tb_req first[3][2];
    env.bring_up();
    fill(0, 0, 64);
    env.quiesce();

    foreach (env.traffic[p]) begin
      env.traffic[p].tenants      = '{1, 2, 3};
      env.traffic[p].region_lines = 512;
    end
    randomize_ports();
    foreach (env.nat[p]) env.start_traffic(p, 100000);
    env.clock.wait_cycles(800 + rng.below(400));

    // reset with traffic in flight
    stk_tb_log::info("asserting reset with traffic in flight");
    foreach (env.nat[p]) begin
      env.nat[p].rsp_percent  = 100;
      env.nat[p].rsp_hold_max = 255;
      env.nat[p].gap_percent  = 0;
      env.nat[p].tag_range    = 256;
      env.nat[p].rsp_budget   = (p < 5 && p % 2 == 0) ? 0 : -1;
    end
    reset_with_first_access(20);

    // reset again during training
    env.program_registers();
    env.apb.write(REG_CTRL, 32'h1);
    env.clock.wait_cycles(10);
    stk_tb_log::info("asserting reset during training");
    env.nat[0].release_pulses = '{2};
    env.nat[2].release_pulses = '{2};
    env.nat[4].release_pulses = '{0, 2};
    reset_with_first_access(5);

    // requests waiting before the ports open, sent with the first credit.
    // Port 2 sends a write, ports 0 and 4 reads.
    for (int q = 0; q < 3; q++) begin
      int unsigned port;
      port = 2 * q;
      env.nat[port].early_credit = 1;
      first[q][0] = make(port, q == 1, 0, base(0) + 10 + q);
      first[q][1] = make(port, q == 1, 0, base(0) + 20 + q);
      env.nat[port].push(first[q][0]);
      if (q == 2) env.nat[port].push(first[q][1]);
    end
    env.bring_up();
    for (int q = 0; q < 3; q++) begin
      int unsigned port;
      longint      credit;
      port = 2 * q;
      credit = (q == 1) ? env.nat[port].first_wr : env.nat[port].first_rd;
      env.nat[port].early_credit = 0;
      if (first[q][0].send_cycle != credit)
        stk_tb_log::error($sformatf(
                          "reset_mid: port %0d sent its first request at cycle %0d, first credit at %0d",
                          port,
                          first[q][0].send_cycle,
                          credit
                          ));
    end
    env.clock.wait_cycles(1000);
    // Port 4 has two reads, and either may take its one response credit.
    for (int q = 0; q < 3; q++) begin
      if (!first[q][0].done && !(q == 2 && first[q][1].done))
        stk_tb_log::error($sformatf(
                          "reset_mid: port %0d got no response against the credit of the first cycle out of reset",
                          2 * q
                          ));
    end
    if (first[2][0].done && first[2][1].done)
      stk_tb_log::error("reset_mid: port 4 got two responses for one counted response credit");
    expect_data(first[0][0], env.sb.find(0, base(0) + 10).base_data,
                "reset_mid: read sent with the first credit");
    expect_status(first[1][0], NAT_OK, "reset_mid: write sent with the first credit");
    foreach (env.nat[p]) env.nat[p].rsp_budget = -1;
    wait_done(first[2][0]);
    wait_done(first[2][1]);

    // data from before the reset is still there, traffic works again
    for (int i = 0; i < 64; i++) begin
      stk_nat_tb_req read;
      read = make(2 * (i % 4), 0, 0, base(0) + i);
      env.nat[read.port].push(read);
    end
    env.drain("reads of data written before the reset");
    randomize_ports();
    run_traffic(txns / 2);
    env.quiesce();
  endtask

  // ---- Fair shares with eight saturating ports -------------------------------------------
  // Four tenants with quanta 4:3:2:1, each carried by two ports (p and p + 4),
  // so that the read credits of a port do not limit its tenant. Every port
  // offers a request in every cycle, twice what the four channels can serve.
  // Shares are data-bus cycles over the window.

  task fair_share();
    int unsigned cycles;
    int unsigned warm;
    int unsigned write_percent;
    int unsigned region;
    int unsigned quantum       [4];
    longint      busy          [4];
    longint      sent          [8];
    longint      total;
    int unsigned quantum_sum;
    if (!$value$plusargs("window=%d", cycles)) cycles = 200000;
    if (!$value$plusargs("write_percent=%d", write_percent)) write_percent = 50;
    if (!$value$plusargs("region=%d", region)) region = 2048;
    warm = 5000;
    env.max_cycles = longint'(cycles) + 100000;
    quantum = '{4, 3, 2, 1};
    foreach (env.port_from_field[p]) begin
      env.port_from_field[p] = 0;
      env.port_tenant[p] = p % 4;
    end
    foreach (quantum[t]) env.setup.quantum[t] = quantum[t];
    env.bring_up();
    foreach (env.traffic[p]) begin
      env.traffic[p].read_percent    = 100 - write_percent;
      env.traffic[p].partial_percent = 0;
      env.traffic[p].empty_percent   = 0;
      env.traffic[p].outside_percent = 0;
      env.traffic[p].region_lines    = region;
    end
    foreach (env.nat[p]) env.start_traffic(p, 1 << 30);
    env.clock.wait_cycles(warm);
    env.start_window();
    foreach (sent[p]) sent[p] = env.nat[p].count_rd + env.nat[p].count_wr;
    env.clock.wait_cycles(cycles);
    total = 0;
    quantum_sum = 0;
    foreach (busy[t]) begin
      busy[t] = 0;
      foreach (env.phy.chan[c]) busy[t] += env.phy.chan[c].busy_tenant[t];
      total += busy[t];
      quantum_sum += quantum[t];
    end
    foreach (sent[p]) sent[p] = env.nat[p].count_rd + env.nat[p].count_wr - sent[p];
    foreach (busy[t]) begin
      real share;
      real target;
      share  = (total == 0) ? 0.0 : real'(busy[t]) / real'(total);
      target = real'(quantum[t]) / real'(quantum_sum);
      stk_tb_log::info($sformatf(
                       "fair_share: tenant %0d %.2f%% of %0d data-bus cycles, target %.2f%%, %0d and %0d requests sent",
                       t,
                       100.0 * share,
                       total,
                       100.0 * target,
                       sent[t],
                       sent[t+4]
                       ));
      if (share < 0.95 * target || share > 1.05 * target)
        stk_tb_log::error($sformatf(
                          "fair_share: tenant %0d share %.2f%% is not within 5%% of %.2f%%",
                          t,
                          100.0 * share,
                          100.0 * target
                          ));
    end
    foreach (env.phy.chan[c]) total -= env.phy.chan[c].busy_cycles;
    if (total != 0)
      stk_tb_log::error($sformatf("fair_share: %0d data-bus cycles on rows of no tenant", -total));
    env.report_bus("fair_share");
    foreach (env.nat[p]) env.traffic_left[p] = 0;
    env.quiesce();
  endtask

  // ---- APB and native requests around the release of reset ---------------------------
  // Each reset falls with traffic in flight. Every port sends a read or write
  // request in every cycle of the reset and of the two cycles after rst_ni
  // rises, which the block must ignore, so no response may carry them. An APB
  // access starts between three cycles before the rise and two after it. One
  // started before the block leaves reset completes exactly two cycles after
  // the rise, a later one with no wait state.

  task reset_first_cycle();
    stk_tb_apb_op op;
    longint       release_cycle;
    longint       expected;
    string        what;
    env.bring_up();
    fill(0, 0, 64);
    env.quiesce();
    foreach (env.traffic[p]) begin
      env.traffic[p].tenants      = '{1, 2, 3};
      env.traffic[p].region_lines = 512;
    end
    randomize_ports();

    for (int i = 0; i < 12; i++) begin
      int        start;
      bit        write;
      bit [31:0] value;
      int        cycles;
      start  = i / 2 - 3;
      write  = i % 2;
      value  = 32'h100 | 32'(i);
      cycles = 3 + rng.below(8);
      what   = $sformatf("APB %s starting %0d cycles after rst_ni rose",
                         write ? "write" : "read", start);
      foreach (env.nat[p]) env.start_traffic(p, 100000);
      env.clock.wait_cycles(200 + rng.below(400));

      env.apb_in_reset      = (start < 0);
      env.requests_in_reset = 1;
      fork
        env.reset(cycles, 0);
        begin
          env.clock.wait_cycles(cycles + start);
          op = new();
          op.write = write;
          op.addr  = write ? REG_IRQ_ENABLE : REG_ID;
          op.wdata = value;
          env.apb.queue.push_back(op);
        end
      join
      while (!op.done) @(env.clock.tick);
      env.clock.wait_cycles(2);
      env.apb_in_reset      = 0;
      env.requests_in_reset = 0;

      release_cycle = env.apb.release_cycle;
      expected = release_cycle + start + 1;
      if (expected < release_cycle + 2) expected = release_cycle + 2;
      stk_tb_log::info($sformatf("%s: completed %0d cycles after the rise, expected %0d", what,
                                 op.cycle - release_cycle, expected - release_cycle));
      if (op.cycle != expected)
        stk_tb_log::error($sformatf("%s: completed %0d cycles after the rise, expected %0d",
                                    what, op.cycle - release_cycle, expected - release_cycle));
      if (op.slverr) stk_tb_log::error({what, ": PSLVERR"});
      if (!write && op.rdata != ID_VALUE)
        stk_tb_log::error($sformatf("%s: ID read 0x%08h", what, op.rdata));
      if (write) env.apb.expect_read(REG_IRQ_ENABLE, value, 32'h1FF, {what, ", IRQ_ENABLE"});
      env.apb.expect_read(REG_IRQ_STATUS, 0, '1, {what, ", IRQ_STATUS"});
      env.bring_up();
      run_traffic(40);
    end
    for (int i = 0; i < 64; i++) begin
      stk_nat_tb_req read;
      read = make(2 * (i % 4), 0, 0, base(0) + i);
      env.nat[read.port].push(read);
    end
    env.drain("reads of data written before the resets");
    env.quiesce();
  endtask

  `include "stk_nat_tb_tests_counters.svh"
  `include "stk_nat_tb_tests_perf.svh"
endclass
