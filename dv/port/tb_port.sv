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

  for (genvar c = 0; c < CHANNELS; c++) begin : g_grant
    assign bus.adm_grant[c] = bus.adm_valid[c] && bus.grant_en[c];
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
      .adm_valid_o (bus.adm_valid),
      .adm_req_o   (bus.adm_req),
      .adm_grant_i (bus.adm_grant),
      .wdata_o     (bus.wdata),
      .rsp_valid_i (bus.rsp_valid),
      .rsp_i       (bus.rsp),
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
            (bus.adm_valid[0] || bus.adm_valid[1] || bus.adm_valid[2] || bus.adm_valid[3])) begin
          adm_cycle = cycle;
        end
      end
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
    foreach (bus.grant_en[c]) bus.grant_en[c] = 1'b0;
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
    if (!all_done()) begin
      sb.fail($sformatf("%s: traffic did not drain in %0d cycles", phase, DRAIN_LIMIT));
      sb.report_leftovers();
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
  function automatic axi_burst line_read(bit [7:0] id, int unsigned channel, int unsigned index);
    axi_burst b;
    b = master.random_burst(0);
    b.id = id;
    b.tenant = 0;
    b.kind = AXI_BURST_INCR;
    b.size = $urandom_range(0, 6);
    b.len = (64 >> b.size) - 1;
    if (b.len > 15) b.len = 15;
    b.addr = (windows[0].base + (longint'(index) << 6) + (longint'(channel) << 4)) * LINE_BYTES;
    return b;
  endfunction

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

    $display("port: streaming");
    phase_stream(0, stream_rate);
    phase_stream(1, single_rate);
    $display("  R beats per cycle: 4 KiB bursts %0.3f, single lines of one ID %0.3f", stream_rate,
             single_rate);
    if (stream_rate < 0.95) sb.fail($sformatf("stream rate %0.3f below 0.95", stream_rate));
    if (single_rate < 0.95) sb.fail($sformatf("single-line rate %0.3f below 0.95", single_rate));

    phase_latency(latency);
    $display("  idle read: %0d cycles from AR handshake to adm_valid", latency);

    phase_reset();

    pass = (sb.errors == 0) && (closed_errors == 0);
    if (closed_errors != 0)
      $display("FAIL: ready high %0d times while closed or in reset", closed_errors);
    $display("  totals: %0d reads, %0d writes, %0d R beats, %0d B, %0d lines read, %0d written",
             sb.reads_done, sb.writes_done, sb.r_beats, sb.b_count, sb.lines_read,
             sb.lines_written);
    if (pass && sb.reads_done > 1000 && sb.writes_done > 300) begin
      $display("PASS: test-port");
      $finish;
    end else begin
      $display("FAIL: test-port (%0d errors)", sb.errors);
      $fatal(1);
    end
  end

endmodule
