// ============================================================================
// tb_port.sv
// AXI port testbench top and test sequence
// ============================================================================

module tb_port;

  import stk_pkg::*;
  import tb_port_pkg::*;

  localparam int unsigned DRAIN_LIMIT = 200000;

  // ==========================================================================
  // Clock, DUT and models
  // ==========================================================================

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_port_if #(.CHANNELS(CHANNELS)) bus (.clk(clk));

  // One tenant per channel and cycle, from a random starting tenant, never a
  // held tenant
  function automatic logic [NUM_TENANTS-1:0] pick_grant(logic enable, int unsigned start,
                                                        logic [NUM_TENANTS-1:0] valid,
                                                        logic [NUM_TENANTS-1:0] hold);
    logic [NUM_TENANTS-1:0] grant;
    grant = '0;
    for (int unsigned k = 0; k < NUM_TENANTS; k++) begin
      int unsigned t;
      t = (start + k) % NUM_TENANTS;
      if (enable && grant == '0 && valid[t] && !hold[t]) grant[t] = 1'b1;
    end
    return grant;
  endfunction

  for (genvar c = 0; c < CHANNELS; c++) begin : g_grant
    assign bus.adm_grant[c] = pick_grant(
        bus.grant_en[c],
        bus.grant_start[c],
        bus.adm_valid[c],
        bus.tenant_hold | bus.chan_hold[c] | bus.rate_hold[c]
    );
  end

  stk_tenant_cfg_t tenant_cfg[NUM_TENANTS];
  stk_port_cfg_t   port_cfg;
  stk_map_cfg_t    map;

  stk_port_axi #(
      .CFG       (STK_CFG_AXI),
      .PORT_INDEX(PORT_INDEX)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (bus.rst_n),
      .open_i      (bus.open),
      .axi_req_i   (bus.axi_req),
      .axi_rsp_o   (bus.axi_rsp),
      .port_cfg_i  (port_cfg),
      .map_cfg_i   (map),
      .tenant_cfg_i(tenant_cfg),
      .qos_cfg_i   (bus.qos_cfg),
      .adm_valid_o (bus.adm_valid),
      .adm_req_o   (bus.adm_req),
      .adm_grant_i (bus.adm_grant),
      .wdata_o     (bus.wdata),
      .rsp_valid_i (bus.rsp_valid),
      .rsp_i       (bus.rsp),
      .lat_sample_o(bus.lat_sample),
      .idle_o      (bus.idle)
  );

  scoreboard       sb;
  axi_master       master;
  channel_model    chan;
  bit              running;
  bit              measuring;
  longint unsigned ar_cycle;
  longint unsigned adm_cycle;
  int unsigned     closed_errors;
  longint unsigned cycle;

  // Sample at the rising edge, drive at the falling edge
  always @(posedge clk) begin
    cycle++;
    if (running && bus.rst_n) begin
      if (measuring) begin
        if (bus.axi_req.ar_valid && bus.axi_rsp.ar_ready) ar_cycle = cycle;
        if (ar_cycle != 0 && adm_cycle == 0 &&
            (bus.adm_valid[0] != '0 || bus.adm_valid[1] != '0 || bus.adm_valid[2] != '0 ||
             bus.adm_valid[3] != '0)) begin
          adm_cycle = cycle;
        end
      end
      sb.now = cycle;
      sb.check_sample(bus.lat_sample);
      master.sample();
      chan.sample();
    end
    if (!bus.rst_n || !bus.open) begin
      if (bus.axi_rsp.ar_ready || bus.axi_rsp.aw_ready || bus.axi_rsp.w_ready) begin
        closed_errors++;
      end
    end
  end

  always @(negedge clk) begin
    if (running && bus.rst_n) begin
      master.drive();
      chan.drive();
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================

  task automatic quiet_inputs();
    bus.axi_req   = '0;
    bus.rsp_valid = 1'b0;
    bus.rsp       = '0;
    foreach (bus.grant_en[c]) begin
      bus.grant_en[c]    = 1'b0;
      bus.grant_start[c] = 0;
      bus.chan_hold[c]   = '0;
      bus.rate_hold[c]   = '0;
    end
  endtask

  function automatic bit all_done();
    return master.idle() && sb.empty() && chan.outstanding() == 0 && !chan.capture.valid &&
        bus.idle;
  endfunction

  task automatic drain(string phase);
    int unsigned waited;
    waited = 0;
    while (!all_done() && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    // Later phases would wait on the stuck traffic, so the run stops here
    if (!all_done()) begin
      sb.fail($sformatf("%s: traffic did not drain in %0d cycles", phase, DRAIN_LIMIT));
      sb.report_leftovers();
      $display("FAIL: test-port (%0d errors)", sb.errors);
      $fatal(1);
    end
    repeat (4) @(posedge clk);
    if (!bus.idle) sb.fail({phase, ": idle_o low after drain"});
  endtask

  task automatic default_knobs();
    master.ar_gap_pct  = 20;
    master.aw_gap_pct  = 20;
    master.w_gap_pct   = 20;
    master.r_stall_pct = 25;
    master.b_stall_pct = 25;
    master.w_paused    = 0;
    master.id_range    = 8;
    foreach (chan.grant_pct[c]) chan.grant_pct[c] = 60;
    chan.rsp_pct     = 70;
    chan.min_latency = 4;
    chan.max_latency = 60;
    chan.in_order    = 0;
  endtask

  task automatic queue_random(int unsigned reads, int unsigned writes);
    int unsigned r;
    int unsigned w;
    r = 0;
    w = 0;
    while (r < reads || w < writes) begin
      if (r < reads && ($urandom_range(0, 2) != 0 || w >= writes)) begin
        master.queue_read(master.random_burst(0));
        r++;
      end else begin
        master.queue_write(master.random_burst(1));
        w++;
      end
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    bus.rst_n = 1'b0;
    quiet_inputs();
    master.flush();
    chan.flush();
    sb.flush();
    repeat (cycles) @(posedge clk);
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic phase_random();
    $display("port: random bursts with backpressure on every channel");
    default_knobs();
    queue_random(700, 350);
    drain("random");
    $display("  %0d reads, %0d writes, %0d R beats (%0d DECERR, %0d SLVERR)", sb.reads_done,
             sb.writes_done, sb.r_beats, sb.decerr_beats, sb.slverr_beats);
  endtask

  // W beats held back far behind their AW while reads keep flowing
  task automatic phase_aw_before_w();
    int unsigned reads_before;
    int unsigned writes_before;
    int unsigned waited;
    $display("port: AW long before W");
    default_knobs();
    master.w_paused = 1;
    writes_before   = sb.writes_done;
    for (int i = 0; i < 80; i++) master.queue_write(master.random_burst(1));
    repeat (50) @(posedge clk);
    reads_before = sb.reads_done;
    for (int i = 0; i < 150; i++) master.queue_read(master.random_burst(0));
    waited = 0;
    while (sb.reads_done - reads_before < 150 && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (sb.reads_done - reads_before != 150) begin
      sb.fail(
          $sformatf(
          "aw before w: %0d of 150 reads completed while W was held", sb.reads_done - reads_before
          ));
    end
    if (sb.writes_done != writes_before) sb.fail("aw before w: B sent before any W data");
    $display("  150 reads completed in %0d cycles with %0d writes waiting for data", waited, 80);
    master.w_paused = 0;
    drain("aw before w");
  endtask

  // One channel grants nothing for a long time while the port streams reads
  // to the other channels
  task automatic phase_channel_held();
    int unsigned reads_before;
    int unsigned waited;
    $display("port: one channel held busy");
    default_knobs();
    chan.grant_pct[1]  = 0;
    master.r_stall_pct = 0;
    for (int i = 0; i < 20; i++) master.queue_read(line_read(200, 1, i));
    repeat (100) @(posedge clk);
    reads_before = sb.reads_done;
    for (int i = 0; i < 400; i++) begin
      master.queue_read(
          line_read(8'($urandom_range(0, 7)), (i % 3 == 0) ? 0 : (i % 3 == 1) ? 2 : 3, i + 100));
    end
    waited = 0;
    while (sb.reads_done - reads_before < 400 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (sb.reads_done - reads_before != 400) begin
      sb.fail(
          $sformatf(
          "channel held: %0d of 400 reads to other channels completed", sb.reads_done - reads_before
          ));
    end
    $display("  400 reads to the other channels completed in %0d cycles", waited);
    chan.grant_pct[1] = 60;
    drain("channel held");
  endtask

  // Read of one line on a given channel; narrow bursts stay inside the line
  function automatic axi_burst line_read(bit [7:0] id, int unsigned channel, int unsigned index,
                                         int unsigned tenant = 0);
    axi_burst b;
    b = master.random_burst(0);
    b.id = id;
    b.tenant = tenant;
    b.kind = AXI_BURST_INCR;
    b.size = $urandom_range(0, 6);
    b.len = (64 >> b.size) - 1;
    if (b.len > 15) b.len = 15;
    b.addr = (windows[tenant].base + (longint'(index) << 6) + (longint'(channel) << 4)) *
        LINE_BYTES;
    return b;
  endfunction

  // Write of one whole or partial line on a given channel. IDs 0 to 7 are
  // used by tenant 3 and IDs from 200 by the other tenants, unless the ID is
  // given, so that the tenants share no ID.
  function automatic axi_burst line_write(int unsigned channel, int unsigned index,
                                          int unsigned tenant, int id = -1);
    axi_burst b;
    b = master.random_burst(1);
    b.tenant = tenant;
    if (id >= 0) b.id = 8'(id);
    else if (tenant == 3) b.id = 8'($urandom_range(0, 7));
    else b.id = 8'($urandom_range(200, 207));
    b.kind = AXI_BURST_INCR;
    b.size = 6;
    b.len = 0;
    b.addr = (windows[tenant].base + (longint'(index) << 6) + (longint'(channel) << 4)) *
        LINE_BYTES;
    b.make_payload();
    return b;
  endfunction

  task automatic wait_reads(int unsigned target, int unsigned start_count, int unsigned limit,
                            output int unsigned waited);
    waited = 0;
    while (sb.reads_done - start_count < target && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // A tenant that admission never serves holds 32 reads to channel 1, and
  // another tenant's reads to that channel still complete
  task automatic phase_tenant_hold();
    int unsigned reads_before;
    int unsigned waited;
    $display("port: a held tenant does not block another tenant on its channel");
    default_knobs();
    master.r_stall_pct = 0;
    bus.tenant_hold = NUM_TENANTS'(1);
    for (int i = 0; i < 32; i++) master.queue_read(line_read(8'd200, 1, i, 0));
    repeat (200) @(posedge clk);
    reads_before = sb.reads_done;
    for (int i = 0; i < 100; i++) master.queue_read(line_read(8'(i % 8), 1, i, 3));
    wait_reads(100, reads_before, 20000, waited);
    if (sb.reads_done - reads_before != 100) begin
      sb.fail($sformatf(
              "tenant hold: %0d of 100 reads of tenant 3 completed", sb.reads_done - reads_before));
    end
    if (!sb.read_q.exists(200) || sb.read_q[200].size() != 32) begin
      sb.fail("tenant hold: reads of the held tenant completed while it was held");
    end
    $display("  100 reads of tenant 3 completed in %0d cycles behind 32 held reads of tenant 0",
             waited);
    bus.tenant_hold = '0;
    drain("tenant hold");
  endtask

  // Single-line bursts, so a tenant may hold at most its cap. Reads are
  // counted from admission to RLAST, which trails the slot release by up to
  // R_SLACK lines (the R queue and the beat in flight).
  localparam int unsigned R_SLACK = 5;

  task automatic phase_caps();
    int unsigned rd_cap;
    int unsigned wr_cap;
    $display("port: tenant caps on response slots and write buffer lines");
    rd_cap = 4;
    wr_cap = 3;
    default_knobs();
    bus.qos_cfg.rd_slot_cap[0] = 8'(rd_cap);
    bus.qos_cfg.wr_line_cap[0] = 7'(wr_cap);
    master.r_stall_pct = 85;
    sb.clear_max();
    for (int i = 0; i < 150; i++) begin
      master.queue_read(line_read(8'($urandom_range(0, 7)), $urandom_range(0, 3), i, 0));
    end
    drain("caps, reads");
    if (sb.rd_out_max[0] > int'(rd_cap + R_SLACK) || sb.rd_out_max[0] < int'(rd_cap)) begin
      sb.fail($sformatf(
              "caps: tenant 0 held up to %0d read lines with a cap of %0d", sb.rd_out_max[0], rd_cap
              ));
    end
    $display("  reads: at most %0d lines admitted and not returned, cap %0d", sb.rd_out_max[0],
             rd_cap);

    default_knobs();
    foreach (chan.grant_pct[c]) chan.grant_pct[c] = 4;
    sb.clear_max();
    for (int i = 0; i < 60; i++) master.queue_write(line_write($urandom_range(0, 3), i, 0));
    drain("caps, writes");
    if (sb.wr_wait_max[0] > int'(wr_cap) || sb.wr_wait_max[0] < 1) begin
      sb.fail($sformatf(
              "caps: tenant 0 held up to %0d complete write lines with a cap of %0d",
              sb.wr_wait_max[0],
              wr_cap
              ));
    end
    $display("  writes: at most %0d complete lines waiting for admission, cap %0d",
             sb.wr_wait_max[0], wr_cap);

    // Bursts longer than the cap start when their tenant holds nothing
    $display("port: random bursts under small caps");
    default_knobs();
    bus.qos_cfg.rd_slot_cap[0] = 8'd16;
    bus.qos_cfg.wr_line_cap[0] = 7'd8;
    bus.qos_cfg.rd_slot_cap[1] = 8'd2;
    bus.qos_cfg.wr_line_cap[1] = 7'd1;
    queue_random(300, 150);
    drain("caps, random");
    bus.qos_cfg = STK_QOS_CFG_RESET;
  endtask

  // Wait until a tenant has completed a number of reads or writes
  task automatic wait_tenant(bit write, int unsigned tenant, int unsigned target,
                             int unsigned limit, output int unsigned waited);
    waited = 0;
    while ((write ? sb.tenant_writes[tenant] : sb.tenant_reads[tenant]) < target &&
           waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // Tenant 0 is never granted and fills its cap of four slots. Its next read
  // waits for room, and the reads of tenant 3 accepted behind it complete.
  task automatic phase_cap_reads_other();
    int unsigned before_0;
    int unsigned before_3;
    int unsigned waited;
    axi_burst    long_read;
    $display("port: a tenant at its slot cap does not hold back another tenant's reads");
    default_knobs();
    master.r_stall_pct = 0;
    bus.qos_cfg.rd_slot_cap[0] = 8'd4;
    bus.tenant_hold = NUM_TENANTS'(1);
    before_0 = sb.tenant_reads[0];
    before_3 = sb.tenant_reads[3];
    for (int i = 0; i < 4; i++) master.queue_read(line_read(8'd210, i % 4, i, 0));
    long_read = line_read(8'd211, 2, 40, 0);
    long_read.size = 6;
    long_read.len = 3;
    master.queue_read(long_read);
    for (int i = 0; i < 60; i++) master.queue_read(line_read(8'(i % 8), i % 4, i, 3));
    wait_tenant(0, 3, before_3 + 60, 20000, waited);
    if (sb.tenant_reads[3] - before_3 != 60) begin
      sb.fail($sformatf(
              "cap, reads: %0d of 60 reads of tenant 3 completed behind a capped tenant",
              sb.tenant_reads[3] - before_3
              ));
    end
    if (sb.tenant_reads[0] != before_0) begin
      sb.fail("cap, reads: a read of the held tenant completed while it was held");
    end
    if (long_read.ar_cycle == 0) sb.fail("cap, reads: the read beyond the cap was not accepted");
    $display("  60 reads of tenant 3 completed in %0d cycles behind a read waiting at its cap",
             waited);
    bus.tenant_hold = '0;
    drain("cap, reads");
    bus.qos_cfg = STK_QOS_CFG_RESET;
  endtask

  // Tenant 0 is never granted and fills its cap of two write lines. The
  // writes of tenant 3 ahead of its next write in W order complete. The ones
  // after it wait for its W beats, which AXI4 sends in AW order and which
  // have no line to go to until tenant 0 is granted again.
  task automatic phase_cap_writes_other();
    int unsigned before_0;
    int unsigned before_3;
    int unsigned waited;
    axi_burst    after[$];
    $display("port: a tenant at its write-line cap and another tenant's writes");
    default_knobs();
    master.b_stall_pct = 0;
    bus.qos_cfg.wr_line_cap[0] = 7'd2;
    bus.tenant_hold = NUM_TENANTS'(1);
    before_0 = sb.tenant_writes[0];
    before_3 = sb.tenant_writes[3];
    for (int i = 0; i < 2; i++) master.queue_write(line_write(i, i, 0));
    for (int i = 0; i < 40; i++) master.queue_write(line_write(i % 4, i, 3));
    master.queue_write(line_write(1, 50, 0));
    for (int i = 0; i < 10; i++) begin
      axi_burst b;
      b = line_write(i % 4, 60 + i, 3);
      after.push_back(b);
      master.queue_write(b);
    end
    wait_tenant(1, 3, before_3 + 40, 20000, waited);
    repeat (300) @(posedge clk);
    if (sb.tenant_writes[3] - before_3 != 40) begin
      sb.fail($sformatf(
              "cap, writes: %0d of 40 writes of tenant 3 ahead in W order completed",
              sb.tenant_writes[3] - before_3
              ));
    end
    if (sb.tenant_writes[0] != before_0) begin
      sb.fail("cap, writes: a write of the held tenant completed while it was held");
    end
    foreach (after[i]) begin
      if (after[i].done_cycle != 0) begin
        sb.fail("cap, writes: a write behind the capped write in W order completed first");
      end
    end
    $display("  40 writes of tenant 3 completed in %0d cycles beside 2 held lines of tenant 0",
             waited);
    bus.tenant_hold = '0;
    drain("cap, writes");
    bus.qos_cfg = STK_QOS_CFG_RESET;
  endtask

  // ---- Exact cap count --------------------------------------------------------
  // Tenant 0 is never granted, so the slots (lines) it holds are exactly the
  // line requests of the bursts already cut. A filler on channel 0 leaves
  // room for a probe burst on channel 1 of exactly its line requests, or one
  // less. The probe must start in the first case and wait in the second. Its
  // start shows as a tenant 0 head on channel 1.

  localparam int unsigned EXACT_RD_CAP = 8;
  localparam int unsigned EXACT_WR_CAP = 6;
  localparam int unsigned EXACT_WAIT = 300;

  typedef struct {
    bit [1:0]    kind;
    int unsigned size;
    int unsigned len;
    int unsigned offset;
  } shape_t;

  function automatic axi_burst exact_burst(bit write, int unsigned channel, int unsigned index,
                                           bit [7:0] id, shape_t shape);
    axi_burst b;
    b = master.random_burst(write);
    b.tenant = 0;
    b.id = id;
    b.kind = shape.kind;
    b.size = shape.size;
    b.len = shape.len;
    b.addr = (windows[0].base + (longint'(index) << 6) + (longint'(channel) << 4)) * LINE_BYTES +
        longint'(shape.offset);
    if (write) b.make_payload();
    return b;
  endfunction

  function automatic int unsigned line_requests(axi_burst b);
    visit_t list[$];
    b.visits(list);
    return list.size();
  endfunction

  task automatic wait_head(int unsigned channel, int unsigned limit, output bit seen);
    seen = 0;
    for (int unsigned i = 0; i < limit && !seen; i++) begin
      @(posedge clk);
      seen = bus.adm_valid[channel][0];
    end
  endtask

  task automatic cap_exact_case(bit write, shape_t shape, bit over, int unsigned index);
    axi_burst    filler;
    axi_burst    probe;
    int unsigned cap;
    int unsigned lines;
    bit          seen;
    string       name;
    string       direction;
    cap = write ? EXACT_WR_CAP : EXACT_RD_CAP;
    direction = "read";
    if (write) direction = "write";
    probe = exact_burst(write, 1, index, 8'd231, shape);
    lines = line_requests(probe);
    name = $sformatf(
        "cap exact: %s burst=%0d size=%0d len=%0d offset=%0d (%0d lines)",
        direction,
        shape.kind,
        shape.size,
        shape.len,
        shape.offset,
        lines
    );
    if (lines >= cap) begin
      sb.fail({name, ": shape does not leave room for a filler"});
      return;
    end

    bus.tenant_hold = NUM_TENANTS'(1);
    filler = exact_burst(write, 0, index, 8'd230, '{AXI_BURST_INCR, 6, cap - lines - 1 + over, 0});
    if (write) master.queue_write(filler);
    else master.queue_read(filler);
    wait_head(0, EXACT_WAIT, seen);
    if (!seen) sb.fail({name, ": the filler was not cut"});
    repeat (40) @(posedge clk);

    if (write) master.queue_write(probe);
    else master.queue_read(probe);
    wait_head(1, EXACT_WAIT, seen);
    if (!over && !seen)
      sb.fail({name, ": did not start with exactly its lines free under the cap"});
    if (over && seen) sb.fail({name, ": started with one line too few free under the cap"});
    bus.tenant_hold = '0;
    drain("cap exact");
  endtask

  task automatic phase_cap_exact();
    shape_t reads[$];
    shape_t writes[$];
    int unsigned index;
    $display("port: caps count the line requests of each burst shape exactly");
    default_knobs();
    master.r_stall_pct = 0;
    master.b_stall_pct = 0;
    bus.qos_cfg.rd_slot_cap[0] = 8'(EXACT_RD_CAP);
    bus.qos_cfg.wr_line_cap[0] = 7'(EXACT_WR_CAP);

    reads = '{
        '{AXI_BURST_INCR, 6, 0, 0},
        '{AXI_BURST_INCR, 6, 3, 0},
        '{AXI_BURST_INCR, 3, 15, 32},
        '{AXI_BURST_INCR, 0, 15, 8},
        '{AXI_BURST_FIXED, 6, 2, 0},
        '{AXI_BURST_FIXED, 2, 4, 4},
        '{AXI_BURST_FIXED, 0, 6, 9},
        '{AXI_BURST_WRAP, 6, 3, 64},
        '{AXI_BURST_WRAP, 5, 3, 32},
        '{AXI_BURST_WRAP, 4, 1, 16}
    };
    writes = '{
        '{AXI_BURST_INCR, 6, 0, 0},
        '{AXI_BURST_INCR, 6, 3, 0},
        '{AXI_BURST_INCR, 4, 7, 0},
        '{AXI_BURST_INCR, 2, 31, 60},
        '{AXI_BURST_FIXED, 6, 3, 0},
        '{AXI_BURST_FIXED, 3, 7, 8},
        '{AXI_BURST_WRAP, 5, 3, 32},
        '{AXI_BURST_WRAP, 6, 1, 0}
    };

    index = 100;
    foreach (reads[i]) begin
      for (int over = 0; over < 2; over++) cap_exact_case(0, reads[i], over[0], index++);
    end
    foreach (writes[i]) begin
      for (int over = 0; over < 2; over++) cap_exact_case(1, writes[i], over[0], index++);
    end
    $display("  %0d read and %0d write shapes, each at the cap and one line over", reads.size(),
             writes.size());
    bus.qos_cfg = STK_QOS_CFG_RESET;
  endtask

  // One ID used by tenant 0, which is held, and then by tenant 3. The second
  // AR (AW) is accepted only after the first has left. For writes both
  // tenants share a window, so both writes go to the same line and the
  // scoreboard checks that they are admitted in AW order.
  task automatic phase_id_tenant();
    axi_burst first;
    axi_burst second;
    window_t  saved;
    $display("port: one tenant per ID at a time");
    default_knobs();
    master.r_stall_pct = 0;
    master.b_stall_pct = 0;
    bus.tenant_hold = NUM_TENANTS'(1);
    first = line_read(8'd77, 1, 5, 0);
    second = line_read(8'd77, 2, 6, 3);
    master.queue_read(first);
    master.queue_read(second);
    repeat (300) @(posedge clk);
    if (first.ar_cycle == 0) sb.fail("id tenant: first read not accepted");
    if (second.ar_cycle != 0) begin
      sb.fail("id tenant: read of a second tenant accepted on an ID with an outstanding read");
    end
    bus.tenant_hold = '0;
    drain("id tenant, reads");
    if (second.ar_cycle <= first.ar_cycle + 300) begin
      sb.fail("id tenant: second read accepted while the first was held");
    end

    @(negedge clk);
    saved = windows[3];
    windows[3] = windows[0];
    tenant_cfg[3] = window_cfg(3);
    repeat (4) @(posedge clk);
    for (int round = 0; round < 8; round++) begin
      bus.tenant_hold = NUM_TENANTS'(1);
      first = line_write(round % 4, 100 + round, 0);
      second = line_write(round % 4, 100 + round, 3);
      first.id = 8'(90 + round);
      second.id = 8'(90 + round);
      master.queue_write(first);
      master.queue_write(second);
      repeat (200) @(posedge clk);
      if (second.ar_cycle != 0) begin
        sb.fail("id tenant: write of a second tenant accepted on an ID with an outstanding write");
      end
      bus.tenant_hold = '0;
      drain("id tenant, writes");
      if (second.ar_cycle < first.done_cycle) begin
        sb.fail("id tenant: second write accepted before the first write's B");
      end
    end
    @(negedge clk);
    windows[3] = saved;
    tenant_cfg[3] = window_cfg(3);
    repeat (4) @(posedge clk);
  endtask

  // Tenant 0 is never granted and keeps write heads on every channel. The
  // presented write rotates past them, so tenant 3's writes to the same
  // channels complete.
  task automatic phase_write_rotation();
    int unsigned before_0;
    int unsigned before_3;
    int unsigned waited;
    $display("port: write presentation rotates past a tenant that is never granted");
    default_knobs();
    master.b_stall_pct = 0;
    bus.tenant_hold = NUM_TENANTS'(1);
    before_0 = sb.tenant_writes[0];
    before_3 = sb.tenant_writes[3];
    for (int i = 0; i < 8; i++) master.queue_write(line_write(i % 4, i, 0));
    for (int i = 0; i < 100; i++) master.queue_write(line_write(i % 4, i, 3));
    wait_tenant(1, 3, before_3 + 100, 20000, waited);
    if (sb.tenant_writes[3] - before_3 != 100) begin
      sb.fail(
          $sformatf(
          "write rotation: %0d of 100 writes of tenant 3 completed", sb.tenant_writes[3] - before_3
          ));
    end
    if (sb.tenant_writes[0] != before_0) begin
      sb.fail("write rotation: a write of the held tenant completed while it was held");
    end
    $display("  100 writes of tenant 3 completed in %0d cycles beside 8 held writes of tenant 0",
             waited);
    bus.tenant_hold = '0;
    drain("write rotation");
  endtask

  // 127 single-line reads of a held tenant take every slot but one. A
  // two-line read of tenant 3 takes the last slot for its first line, which
  // lands. It must not start on R before its second line has a slot, or the
  // held reads, which hold the slots it needs, could never be sent.
  task automatic phase_partial_split();
    axi_burst    two_line;
    int unsigned before_3;
    int unsigned waited;
    $display("port: a read part way through its split with every other slot held");
    default_knobs();
    master.r_stall_pct = 0;
    master.ar_gap_pct = 0;
    bus.tenant_hold = NUM_TENANTS'(1);
    for (int i = 0; i < 127; i++) master.queue_read(line_read(8'(i), i % 4, i, 0));
    two_line = line_read(8'd200, 1, 300, 3);
    two_line.size = 6;
    two_line.len = 1;
    master.queue_read(two_line);
    before_3 = sb.tenant_reads[3];
    waited   = 0;
    while (two_line.ar_cycle == 0 && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    repeat (300) @(posedge clk);
    if (two_line.ar_cycle == 0) sb.fail("partial split: two-line read not accepted");
    if (two_line.beats_seen != 0) begin
      sb.fail("partial split: read started on R with its second line still unsplit");
    end
    bus.tenant_hold = '0;
    drain("partial split");
    if (sb.tenant_reads[3] - before_3 != 1) sb.fail("partial split: two-line read lost");
  endtask

  // Reads held on R for long enough to pass 2^15, 2^16 and 2^17 cycles
  task automatic phase_latency_long();
    int unsigned holds[4] = '{20000, 65400, 70000, 140000};
    int unsigned saturated_before;
    $display("port: long read latency and saturation");
    saturated_before = sb.lat_saturated;
    foreach (holds[i]) begin
      default_knobs();
      master.r_stall_pct = 100;
      master.queue_read(line_read(8'd9, 2, i, 3));
      repeat (holds[i]) @(posedge clk);
      master.r_stall_pct = 0;
      drain("latency long");
    end
    if (sb.lat_saturated - saturated_before != 2) begin
      sb.fail($sformatf(
              "latency long: %0d saturated samples, expected 2", sb.lat_saturated - saturated_before
              ));
    end
  endtask

  // Full-rate streaming of R beats
  task automatic phase_stream(bit single, output real rate);
    int unsigned beats_before;
    longint unsigned start;
    longint unsigned stop;
    default_knobs();
    master.ar_gap_pct  = 0;
    master.r_stall_pct = 0;
    foreach (chan.grant_pct[c]) chan.grant_pct[c] = 100;
    chan.rsp_pct     = 100;
    chan.min_latency = 6;
    chan.max_latency = 6;
    chan.in_order    = 1;
    for (int i = 0; i < 200; i++) begin
      axi_burst b;
      b = master.random_burst(0);
      b.tenant = 0;
      b.kind = AXI_BURST_INCR;
      b.size = 6;
      if (single) begin
        b.id   = 8'd5;
        b.len  = 0;
        b.addr = windows[0].base * LINE_BYTES + longint'(i) * 64;
      end else begin
        b.id   = 8'(i % 4);
        b.len  = 63;
        b.addr = windows[0].base * LINE_BYTES + longint'(i) * 4096;
      end
      master.queue_read(b);
    end
    beats_before = sb.r_beats;
    while (sb.r_beats == beats_before) @(posedge clk);
    start = cycle - 1;
    while (sb.r_beats - beats_before < (single ? 200 : 200 * 64)) @(posedge clk);
    stop = cycle - 1;
    rate = real'(sb.r_beats - beats_before) / real'(stop - start + 1);
    drain(single ? "stream single" : "stream");
  endtask

  task automatic phase_latency(output int unsigned latency);
    axi_burst b;
    int unsigned waited;
    default_knobs();
    foreach (chan.grant_pct[c]) chan.grant_pct[c] = 100;
    b = master.random_burst(0);
    b.tenant = 0;
    b.kind = AXI_BURST_INCR;
    b.size = 6;
    b.len = 0;
    b.addr = windows[0].base * LINE_BYTES + 64'h1_2340;
    master.ar_gap_pct = 0;
    ar_cycle = 0;
    adm_cycle = 0;
    measuring = 1;
    master.queue_read(b);
    waited = 0;
    while (adm_cycle == 0 && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    measuring = 0;
    if (adm_cycle == 0) sb.fail("latency: read never presented");
    latency = int'(adm_cycle - ar_cycle);
    drain("latency");
  endtask

  // Reset in the middle of traffic, then an access in the first cycle after
  task automatic phase_reset();
    axi_burst b;
    $display("port: reset in mid-traffic");
    default_knobs();
    queue_random(200, 100);
    repeat (400) @(posedge clk);
    apply_reset(3);
    if (!bus.idle) sb.fail("reset: idle_o low in reset");

    // First cycle after reset: an AR and an AW are already valid. The port
    // takes them once its ready flop has left reset.
    b = master.random_burst(0);
    b.tenant = 0;
    b.addr = windows[0].base * LINE_BYTES + 64'h4_5678;
    master.queue_read(b);
    b = master.random_burst(1);
    master.queue_write(b);
    master.ar_gap_pct = 0;
    master.aw_gap_pct = 0;
    master.w_gap_pct  = 0;
    @(negedge clk);
    bus.rst_n = 1'b1;
    master.drive();
    chan.drive();
    repeat (2) @(posedge clk);
    @(negedge clk);
    if (sb.empty()) sb.fail("reset: AR or AW not accepted within two cycles after reset");
    default_knobs();
    queue_random(200, 100);
    drain("after reset");
  endtask

  // ==========================================================================
  // Read start rule
  // ==========================================================================
  // The scoreboard checks at the first beat of every read that each of its
  // line requests has been granted or lies outside the window. The phases
  // below build the cases in which a read would otherwise start early.

  function automatic axi_burst shaped_read(bit [7:0] id, int unsigned tenant, longint unsigned line,
                                           bit [1:0] kind, int unsigned size, int unsigned len,
                                           int unsigned offset = 0);
    axi_burst b;
    b = master.random_burst(0);
    b.id = id;
    b.tenant = tenant;
    b.kind = kind;
    b.size = size;
    b.len = len;
    b.addr = line * LINE_BYTES + longint'(offset);
    return b;
  endfunction

  function automatic longint unsigned tenant_line(int unsigned tenant, int unsigned index,
                                                  int unsigned channel, int unsigned column);
    return windows[tenant].base + (longint'(index) << 6) + (longint'(channel) << 4) +
        longint'(column);
  endfunction

  task automatic wait_accepted(axi_burst b, string phase);
    int unsigned waited;
    waited = 0;
    while (b.ar_cycle == 0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (b.ar_cycle == 0) sb.fail({phase, ": read not accepted"});
  endtask

  task automatic expect_no_beat(axi_burst b, string phase);
    if (b.beats_seen != 0) begin
      sb.fail(
          $sformatf(
          "%s: %0d beats sent before every line was admitted, %s", phase, b.beats_seen, b.describe()
          ));
    end
  endtask

  task automatic expect_started_after_admission(axi_burst b, string phase);
    if (b.done_cycle == 0) sb.fail({phase, ": read did not complete"});
    else if (b.start_cycle <= b.last_admit_cycle) begin
      sb.fail($sformatf(
              "%s: first beat in cycle %0d, last line admitted in cycle %0d",
              phase,
              b.start_cycle,
              b.last_admit_cycle
              ));
    end
  endtask

  // A 64-line read over four channels whose channels grant one after the
  // other in the order 3, 1, 2, 0, and a read over two channels granted
  // last channel first
  task automatic phase_admit_order();
    int unsigned order[4] = '{3, 1, 2, 0};
    axi_burst    wide;
    axi_burst    pair;
    $display("port: a read whose lines are admitted out of order across channels");
    default_knobs();
    master.r_stall_pct = 0;
    foreach (chan.grant_pct[c]) chan.grant_pct[c] = 0;
    wide = shaped_read(8'd60, 0, tenant_line(0, 20, 0, 0), AXI_BURST_INCR, 6, 63);
    master.queue_read(wide);
    wait_accepted(wide, "admit order");
    repeat (100) @(posedge clk);
    foreach (order[k]) begin
      chan.grant_pct[order[k]] = 100;
      repeat (150) @(posedge clk);
      if (k < 3) expect_no_beat(wide, "admit order");
    end
    drain("admit order");
    expect_started_after_admission(wide, "admit order");

    foreach (chan.grant_pct[c]) chan.grant_pct[c] = 0;
    pair = shaped_read(8'd61, 0, tenant_line(0, 21, 1, 12), AXI_BURST_INCR, 6, 7);
    master.queue_read(pair);
    wait_accepted(pair, "admit order");
    chan.grant_pct[2] = 100;
    repeat (200) @(posedge clk);
    expect_no_beat(pair, "admit order");
    chan.grant_pct[1] = 100;
    drain("admit order");
    expect_started_after_admission(pair, "admit order");
    $display("  64 lines over channels 3, 1, 2, 0: last grant in cycle %0d, first beat in %0d",
             wide.last_admit_cycle - wide.ar_cycle, wide.start_cycle - wide.ar_cycle);
  endtask

  // Tenant 0 reads two lines, on channels 0 and 1, and admission holds
  // tenant 0 on channel 1 only. Its first line is admitted and lands. Reads
  // of tenant 3 on every channel, on other IDs, must complete meanwhile.
  task automatic phase_admit_held(int unsigned r_stall);
    axi_burst    held;
    axi_burst    others[$];
    int unsigned before_3;
    int unsigned waited;
    longint unsigned worst;
    $display("port: a read with one line held by admission, R stalled %0d %%", r_stall);
    default_knobs();
    master.r_stall_pct = r_stall;
    bus.chan_hold[1] = NUM_TENANTS'(1);
    held = shaped_read(8'd62, 0, tenant_line(0, 30, 0, 15), AXI_BURST_INCR, 6, 1);
    master.queue_read(held);
    wait_accepted(held, "admit held");
    repeat (400) @(posedge clk);
    if (held.lines_admitted != 1) begin
      sb.fail($sformatf(
              "admit held: %0d lines of the held read admitted, expected 1", held.lines_admitted));
    end
    before_3 = sb.tenant_reads[3];
    for (int i = 0; i < 40; i++) begin
      axi_burst b;
      b = line_read(8'(i % 8), i % 4, 200 + i, 3);
      others.push_back(b);
      master.queue_read(b);
    end
    wait_tenant(0, 3, before_3 + 40, 5000, waited);
    if (sb.tenant_reads[3] - before_3 != 40) begin
      sb.fail($sformatf(
              "admit held: %0d of 40 reads of tenant 3 completed beside the held read",
              sb.tenant_reads[3] - before_3
              ));
    end
    expect_no_beat(held, "admit held");
    worst = 0;
    foreach (others[i]) begin
      if (others[i].done_cycle != 0 && others[i].done_cycle - others[i].ar_cycle > worst) begin
        worst = others[i].done_cycle - others[i].ar_cycle;
      end
    end
    $display("  40 reads of tenant 3 completed in %0d cycles, longest %0d, beside the held read",
             waited, worst);
    bus.chan_hold[1] = '0;
    drain("admit held");
    expect_started_after_admission(held, "admit held");
  endtask

  // A read of tenant 1 whose first two lines lie below its window and last
  // two inside it sends nothing while no channel grants. Reads wholly
  // outside a window, or of the disabled tenant 2, complete meanwhile.
  task automatic phase_admit_decerr();
    axi_burst    mixed;
    axi_burst    outside;
    axi_burst    disabled;
    int unsigned waited;
    $display("port: DECERR lines and the read start");
    default_knobs();
    master.r_stall_pct = 0;
    foreach (chan.grant_pct[c]) chan.grant_pct[c] = 0;
    mixed = shaped_read(8'd70, 1, windows[1].base - 2, AXI_BURST_INCR, 6, 3);
    outside = shaped_read(8'd71, 1, windows[1].base + 64, AXI_BURST_INCR, 6, 3);
    disabled = shaped_read(8'd72, 2, windows[0].base + 64'h400, AXI_BURST_INCR, 5, 5, 32);
    master.queue_read(mixed);
    master.queue_read(outside);
    master.queue_read(disabled);
    waited = 0;
    while ((outside.done_cycle == 0 || disabled.done_cycle == 0) && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    if (outside.done_cycle == 0 || disabled.done_cycle == 0) begin
      sb.fail("admit decerr: a read wholly outside its window waited for admission");
    end
    repeat (300) @(posedge clk);
    if (mixed.lines_in_window != 2) begin
      sb.fail($sformatf("admit decerr: %0d lines in the window, expected 2", mixed.lines_in_window
              ));
    end
    expect_no_beat(mixed, "admit decerr");
    foreach (chan.grant_pct[c]) chan.grant_pct[c] = 60;
    drain("admit decerr");
    expect_started_after_admission(mixed, "admit decerr");
  endtask

  // Shapes at slow grants: a WRAP whose start line is requested twice, an
  // INCR over a 4 KiB boundary, and an INCR of 256 lines that is longer than
  // the slots and starts once it holds all of them
  task automatic phase_admit_shapes();
    axi_burst wrap;
    axi_burst crossing;
    axi_burst long_read;
    $display("port: the read start for WRAP, 4 KiB crossing and 256-line reads");
    default_knobs();
    foreach (chan.grant_pct[c]) chan.grant_pct[c] = 3;
    wrap = shaped_read(8'd80, 0, tenant_line(0, 40, 2, 4), AXI_BURST_WRAP, 5, 7, 96);
    crossing = shaped_read(8'd81, 0, tenant_line(0, 50, 3, 8), AXI_BURST_INCR, 6, 15);
    master.queue_read(wrap);
    master.queue_read(crossing);
    drain("admit shapes");
    if (wrap.line_requests != 5) begin
      sb.fail($sformatf("admit shapes: WRAP has %0d line requests, expected 5", wrap.line_requests
              ));
    end
    expect_started_after_admission(wrap, "admit shapes, wrap");
    expect_started_after_admission(crossing, "admit shapes, 4 KiB");

    foreach (chan.grant_pct[c]) chan.grant_pct[c] = 30;
    long_read = shaped_read(8'd82, 0, tenant_line(0, 60, 0, 0), AXI_BURST_INCR, 6, 255);
    master.queue_read(long_read);
    drain("admit shapes, long");
    if (long_read.line_requests != 256) begin
      sb.fail($sformatf(
              "admit shapes: long read has %0d line requests, expected 256", long_read.line_requests
              ));
    end
    if (sb.start_checks_long == 0) sb.fail("admit shapes: no read longer than the slots started");
  endtask

  // Random traffic with R mostly stalled and slow grants
  task automatic phase_admit_backpressure();
    $display("port: random reads and writes with R stalled 70 %% and slow grants");
    default_knobs();
    master.r_stall_pct = 70;
    foreach (chan.grant_pct[c]) chan.grant_pct[c] = 15;
    queue_random(200, 60);
    drain("admit backpressure");
  endtask

  // ---- Isolation between tenants ---------------------------------------------
  // Tenant 3 sends single-line reads. Tenant 0 is throttled by a token
  // bucket to one line every ISO_PERIOD cycles and keeps two 64-line reads
  // waiting. Its slot cap of one such read leaves the other slots to tenant
  // 3, whose 99th percentile latency is compared with its value with tenant
  // 0 idle.

  localparam int unsigned ISO_READS = 3000;
  localparam int unsigned ISO_PERIOD = 256;
  localparam int unsigned ISO_LIMIT = 200000;
  localparam int unsigned ISO_CAP = 64;

  task automatic isolation_run(bit loaded, output longint unsigned p99, output int unsigned a_done);
    axi_burst        reads    [$];
    longint unsigned latency  [$];
    int unsigned     sent;
    int unsigned     a_before;
    int unsigned     b_before;
    int unsigned     waited;
    int unsigned     a_queued;
    int unsigned     index;
    default_knobs();
    master.r_stall_pct = 0;
    master.ar_gap_pct  = 0;
    foreach (chan.grant_pct[c]) chan.grant_pct[c] = 100;
    chan.throttle_period[0] = loaded ? ISO_PERIOD : 0;
    chan.tokens[0] = 0;
    bus.qos_cfg.rd_slot_cap[0] = 8'(ISO_CAP);
    a_before = sb.tenant_reads[0];
    a_queued = 0;
    sent = 0;
    index = 0;
    b_before = sb.tenant_reads[3];
    waited = 0;
    while (sb.tenant_reads[3] - b_before < ISO_READS && waited < ISO_LIMIT) begin
      if (sent < ISO_READS && master.ar_q.size() == 0 && $urandom_range(0, 9) == 0) begin
        axi_burst b;
        b = line_read(8'(sent % 8), $urandom_range(0, 3), sent % 512, 3);
        reads.push_back(b);
        master.queue_read(b);
        sent++;
      end
      if (loaded && a_queued - (sb.tenant_reads[0] - a_before) < 2 && master.ar_q.size() == 0) begin
        master.queue_read(
            shaped_read(
            8'(100 + a_queued % 4), 0, tenant_line(0, 100 + index, 0, 0), AXI_BURST_INCR, 6, 63));
        a_queued++;
        index = (index + 1) % 200;
      end
      @(posedge clk);
      waited++;
    end
    if (waited == ISO_LIMIT) begin
      sb.fail($sformatf(
              "isolation: %0d of %0d reads of tenant 3 completed in %0d cycles",
              sb.tenant_reads[3] - b_before,
              ISO_READS,
              ISO_LIMIT
              ));
    end
    a_done = sb.tenant_reads[0] - a_before;
    // A read still waiting counts with its wait so far
    foreach (reads[i]) begin
      if (reads[i].done_cycle != 0) latency.push_back(reads[i].done_cycle - reads[i].ar_cycle);
      else if (reads[i].ar_cycle != 0) latency.push_back(cycle - reads[i].ar_cycle);
      else latency.push_back(64'(ISO_LIMIT));
    end
    latency.sort();
    p99 = latency[(latency.size()*99+99)/100-1];
    chan.throttle_period[0] = 0;
    drain("isolation");
    bus.qos_cfg = STK_QOS_CFG_RESET;
  endtask

  task automatic phase_isolation();
    longint unsigned idle_p99;
    longint unsigned loaded_p99;
    int unsigned     a_done;
    $display("port: single-line reads beside a throttled tenant's 64-line reads");
    isolation_run(0, idle_p99, a_done);
    isolation_run(1, loaded_p99, a_done);
    $display("  tenant 3 p99 %0d cycles alone, %0d beside tenant 0 at one line per %0d cycles",
             idle_p99, loaded_p99, ISO_PERIOD);
    $display("  (%0d reads of 64 lines of tenant 0 completed)", a_done);
    if (a_done == 0) sb.fail("isolation: no read of the throttled tenant completed");
    if (real'(loaded_p99) > 1.2 * real'(idle_p99)) begin
      sb.fail(
          $sformatf(
          "isolation: p99 %0d beside the throttled tenant, above 1.2 x %0d", loaded_p99, idle_p99));
    end
  endtask

  // ---- Writes beside a throttled tenant -------------------------------------
  // The same measurement for writes, from AW handshake to B handshake.
  // Tenant 0 keeps four 4-line writes outstanding under a write-line cap of
  // eight. Writes are split in AW order, so tenant 3's writes queue behind
  // tenant 0's write that waits for room under its cap. This is a known
  // failure of the port.

  localparam int unsigned WISO_WRITES = 1500;
  localparam int unsigned WISO_CAP = 8;

  function automatic bit known_fail(string name);
    string list;
    if (!$value$plusargs("known_fail=%s", list)) return 0;
    for (int i = 0; i + name.len() <= list.len(); i++) begin
      if (list.substr(i, i + name.len() - 1) == name) return 1;
    end
    return 0;
  endfunction

  // A failed check named in the known-failure list is reported and not
  // counted. A listed check that passes fails the run, so the list stays true.
  task automatic check_known(string name, bit ok, string what);
    if (known_fail(name)) begin
      if (ok) sb.fail({"XPASS: ", name, " is listed as a known failure and passed: ", what});
      else $display("XFAIL: %s: %s", name, what);
    end else if (!ok) begin
      sb.fail({name, ": ", what});
    end
  endtask

  task automatic write_isolation_run(bit loaded, output longint unsigned p99);
    axi_burst        writes   [$];
    longint unsigned latency  [$];
    int unsigned     sent;
    int unsigned     a_before;
    int unsigned     b_before;
    int unsigned     a_queued;
    int unsigned     waited;
    default_knobs();
    master.b_stall_pct = 0;
    master.aw_gap_pct  = 0;
    master.w_gap_pct   = 0;
    foreach (chan.grant_pct[c]) chan.grant_pct[c] = 100;
    chan.throttle_period[0] = loaded ? ISO_PERIOD : 0;
    chan.tokens[0] = 0;
    bus.qos_cfg.wr_line_cap[0] = 7'(WISO_CAP);
    a_before = sb.tenant_writes[0];
    b_before = sb.tenant_writes[3];
    a_queued = 0;
    sent = 0;
    waited = 0;
    while (sb.tenant_writes[3] - b_before < WISO_WRITES && waited < ISO_LIMIT) begin
      if (sent < WISO_WRITES && master.aw_q.size() == 0 && $urandom_range(0, 9) == 0) begin
        axi_burst b;
        b = line_write($urandom_range(0, 3), sent % 512, 3, int'(sent % 8));
        writes.push_back(b);
        master.queue_write(b);
        sent++;
      end
      if (loaded && a_queued - (sb.tenant_writes[0] - a_before) < 4 && master.aw_q.size() == 0)
      begin
        axi_burst a;
        a = line_write(0, 300 + a_queued % 200, 0, int'(200 + a_queued % 4));
        a.len = 3;
        a.make_payload();
        master.queue_write(a);
        a_queued++;
      end
      @(posedge clk);
      waited++;
    end
    if (waited == ISO_LIMIT) begin
      $display("  %0d of %0d writes of tenant 3 answered in %0d cycles",
               sb.tenant_writes[3] - b_before, WISO_WRITES, ISO_LIMIT);
    end
    foreach (writes[i]) begin
      if (writes[i].done_cycle != 0) latency.push_back(writes[i].done_cycle - writes[i].ar_cycle);
      else if (writes[i].ar_cycle != 0) latency.push_back(cycle - writes[i].ar_cycle);
      else latency.push_back(64'(ISO_LIMIT));
    end
    latency.sort();
    p99 = latency[(latency.size()*99+99)/100-1];
    chan.throttle_period[0] = 0;
    drain("write isolation");
    bus.qos_cfg = STK_QOS_CFG_RESET;
  endtask

  task automatic phase_write_isolation();
    longint unsigned idle_p99;
    longint unsigned loaded_p99;
    $display("port: single-line writes beside a throttled tenant's 4-line writes");
    write_isolation_run(0, idle_p99);
    write_isolation_run(1, loaded_p99);
    $display(
        "  tenant 3 write p99 %0d cycles alone, %0d beside tenant 0 at one line per %0d cycles",
        idle_p99, loaded_p99, ISO_PERIOD);
    check_known("write_isolation", real'(loaded_p99) <= 1.2 * real'(idle_p99), $sformatf(
                "write p99 %0d beside the throttled tenant, above 1.2 x %0d", loaded_p99, idle_p99
                ));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    real stream_rate;
    real single_rate;
    int unsigned latency;
    bit pass;

    cycle = 0;
    measuring = 0;
    closed_errors = 0;
    running = 0;
    setup_windows();
    foreach (tenant_cfg[t]) tenant_cfg[t] = window_cfg(t);
    map = map_cfg();
    port_cfg.tenant_src = TENANT_FROM_USER;
    port_cfg.tenant_id = '0;
    bus.qos_cfg = STK_QOS_CFG_RESET;
    bus.tenant_hold = '0;

    sb = new();
    master = new(bus, sb);
    chan = new(bus, sb);

    bus.rst_n = 1'b0;
    bus.open = 1'b0;
    quiet_inputs();
    repeat (5) @(posedge clk);

    // Out of reset but closed: nothing is accepted
    @(negedge clk);
    bus.rst_n = 1'b1;
    running   = 1;
    default_knobs();
    master.queue_read(master.random_burst(0));
    master.queue_write(master.random_burst(1));
    repeat (20) @(posedge clk);
    if (sb.empty() == 0) sb.fail("closed port accepted a request");
    @(negedge clk);
    bus.open = 1'b1;
    drain("open");

    phase_random();
    phase_aw_before_w();
    phase_channel_held();
    phase_tenant_hold();
    phase_caps();
    phase_cap_reads_other();
    phase_cap_writes_other();
    phase_cap_exact();
    phase_id_tenant();
    phase_write_rotation();
    phase_partial_split();
    phase_admit_order();
    phase_admit_held(0);
    phase_admit_held(60);
    phase_admit_decerr();
    phase_admit_shapes();
    phase_admit_backpressure();
    phase_isolation();
    phase_write_isolation();

    $display("port: streaming");
    phase_stream(0, stream_rate);
    phase_stream(1, single_rate);
    $display("  R beats per cycle: 4 KiB bursts %0.3f, single lines of one ID %0.3f", stream_rate,
             single_rate);
    if (stream_rate < 0.95) sb.fail($sformatf("stream rate %0.3f below 0.95", stream_rate));
    if (single_rate < 0.95) sb.fail($sformatf("single-line rate %0.3f below 0.95", single_rate));

    phase_latency(latency);
    $display("  idle read: %0d cycles from AR handshake to adm_valid", latency);

    phase_latency_long();
    phase_reset();

    pass = (sb.errors == 0) && (closed_errors == 0);
    if (closed_errors != 0)
      $display("FAIL: ready high %0d times while closed or in reset", closed_errors);
    $display("  totals: %0d reads, %0d writes, %0d R beats, %0d B, %0d lines read, %0d written",
             sb.reads_done, sb.writes_done, sb.r_beats, sb.b_count, sb.lines_read,
             sb.lines_written);
    $display("  latency samples: %0d checked, %0d saturated", sb.lat_samples, sb.lat_saturated);
    $display("  start rule checked on %0d reads and %0d reads longer than the slots",
             sb.start_checks, sb.start_checks_long);
    if (sb.lat_samples < 1000) pass = 0;
    if (sb.start_checks < 1000) pass = 0;
    if (pass && sb.reads_done > 1000 && sb.writes_done > 300) begin
      $display("PASS: test-port");
      $finish;
    end else begin
      $display("FAIL: test-port (%0d errors)", sb.errors);
      $fatal(1);
    end
  end

endmodule
