// ============================================================================
// tb_chan.sv
// Channel-level random test with a PHY and stack model
// ============================================================================

module tb_chan;

  import stk_pkg::*;

  localparam stk_cfg_t CFG = STK_CFG_AXI;
  localparam int unsigned NUM_PORTS = CFG.num_ports;
  localparam int unsigned PORT_SLOTS = CFG.rd_outstanding;
  localparam int unsigned PORT_IDX_W = stk_clog2(NUM_PORTS);
  localparam int unsigned POOL_ROWS = 3;
  localparam int unsigned POOL_COLS = 4;
  localparam int unsigned POOL = NUM_BANKS * POOL_ROWS * POOL_COLS;
  localparam int unsigned TRAFFIC_CYCLES = 6000;
  localparam int unsigned DRAIN_LIMIT = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  // Only the test named on the command line runs and gets a clock
  bit selected;

  string test_name;


  always #5 if (selected) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ---- Device under test -----------------------------------------------------

  logic                            enable;
  logic                            init_busy;
  stk_row_cmd_t                    init_cmd;
  stk_timing_t                     timing_shadow;
  logic                            timing_commit;
  logic                            timing_pending;
  stk_chan_ctrl_t                  chan_ctrl;
  logic                            enq_valid;
  stk_chan_req_t                   enq_req;
  logic                            enq_ready;
  stk_wdata_t                      wdata;
  stk_lane_mask_t                  erasure_mask;
  logic                            erasure_load;
  logic                            erasure_busy;
  logic                            erasure_full;
  stk_ecc_evt_t                    ecc_evt;
  logic                            record_overflow;
  logic                            phy_missing;
  logic                            phy_spurious;
  logic           [ NUM_PORTS-1:0] rsp_avail;
  logic                            rsp_take;
  logic           [PORT_IDX_W-1:0] rsp_take_port;
  logic                            rsp_valid;
  stk_line_rsp_t                   rsp;
  stk_phy_cmd_t                    phy_cmd;
  stk_phy_wdata_t                  phy_wdata;
  stk_phy_rdata_t                  phy_rdata;
  logic                            idle;

  stk_chan #(
      .CFG    (CFG),
      .req_t  (stk_chan_req_t),
      .wdata_t(stk_wdata_t),
      .rsp_t  (stk_line_rsp_t),
      .tag_t  (stk_rd_tag_t)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .enable_i        (enable),
      .init_busy_i     (init_busy),
      .init_cmd_i      (init_cmd),
      .timing_shadow_i (timing_shadow),
      .timing_commit_i (timing_commit),
      .timing_pending_o(timing_pending),
      .chan_ctrl_i     (chan_ctrl),
      .enq_valid_i     (enq_valid),
      .enq_req_i       (enq_req),
      .enq_ready_o     (enq_ready),
      .wdata_i         (wdata),
      .erasure_mask_i  (erasure_mask),
      .erasure_load_i  (erasure_load),
      .erasure_busy_o  (erasure_busy),
      .erasure_full_o  (erasure_full),
      .ecc_evt_o       (ecc_evt),
      .record_overflow_o(record_overflow),
      .phy_missing_o   (phy_missing),
      .phy_spurious_o  (phy_spurious),
      .rsp_avail_o     (rsp_avail),
      .rsp_take_i      (rsp_take),
      .rsp_take_port_i (rsp_take_port),
      .rsp_valid_o     (rsp_valid),
      .rsp_o           (rsp),
      .phy_cmd_o       (phy_cmd),
      .phy_wdata_o     (phy_wdata),
      .phy_rdata_i     (phy_rdata),
      .idle_o          (idle)
  );

  // A port shows a line for the next cycle, so takes follow last cycle's view
  logic [NUM_PORTS-1:0] rsp_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_held_q <= '0;
    end else begin
      rsp_held_q <= rsp_avail;
    end
  end

  // ---- Reference timing set --------------------------------------------------
  // The values of the Timing registers table in the interface specification

  function automatic stk_timing_t reference_timing();
    stk_timing_t t;
    t.t_rcd_rd  = 8'd20;
    t.t_rcd_wr  = 8'd14;
    t.t_rp      = 8'd20;
    t.t_ras     = 8'd45;
    t.t_rc      = 8'd65;
    t.t_rrd_s   = 8'd6;
    t.t_rrd_l   = 8'd9;
    t.t_faw     = 8'd22;
    t.t_ccd_s   = 8'd2;
    t.t_ccd_l   = 8'd4;
    t.t_rd2wr   = 8'd16;
    t.t_wr2rd_s = 8'd14;
    t.t_wr2rd_l = 8'd21;
    t.t_rd2pre  = 8'd6;
    t.t_wr2pre  = 8'd32;
    t.t_rrefd   = 8'd12;
    t.t_rfc_ab  = 12'd504;
    t.t_rfc_pb  = 12'd230;
    t.t_refi    = 16'd5616;
    t.t_xp      = 8'd11;
    t.t_cke     = 8'd8;
    t.t_xs      = 12'd519;
    t.t_ckesr   = 8'd11;
    t.t_mod     = 8'd22;
    return t;
  endfunction

  // ---- Line keys -------------------------------------------------------------

  function automatic int unsigned line_key(int unsigned bank, int unsigned row,
                                           int unsigned column);
    return (bank << (ROW_W + COL_W)) | (row << COL_W) | column;
  endfunction

  function automatic int unsigned pool_key(int unsigned index);
    int unsigned rows[POOL_ROWS] = '{0, 1, 32767};
    int unsigned bank = index % NUM_BANKS;
    int unsigned row = rows[(index/NUM_BANKS)%POOL_ROWS];
    int unsigned column = index / (NUM_BANKS * POOL_ROWS);
    return line_key(bank, row, column * 5);
  endfunction

  function automatic stk_data_t random_data();
    stk_data_t data;
    for (int w = 0; w < DATA_W / 32; w++) data[w*32+:32] = $urandom();
    return data;
  endfunction

  // ---- Scoreboard ------------------------------------------------------------

  typedef enum int {
    OP_READ,
    OP_WRITE,
    OP_RMW
  } op_kind_e;

  typedef struct {
    op_kind_e    kind;
    int unsigned port;
    int unsigned slot;
  } op_t;

  typedef struct {
    bit          busy;
    int unsigned key;
    stk_data_t   data;
    bit          bad;
  } expect_t;

  class chan_scoreboard;
    // Line contents in admission order, and lines known to read back bad
    stk_data_t   model[int unsigned];
    bit          bad[int unsigned];
    op_t         ops[int unsigned]              [         $];
    expect_t     expected            [NUM_PORTS][PORT_SLOTS];
    int unsigned reads_out;
    int unsigned errors;
    int unsigned reads_done;
    int unsigned writes_done;
    int unsigned rmws_done;
    int unsigned slverr_seen;

    function new();
      errors = 0;
      reads_done = 0;
      writes_done = 0;
      rmws_done = 0;
      slverr_seen = 0;
      clear();
    endfunction

    function void clear();
      model.delete();
      bad.delete();
      ops.delete();
      foreach (expected[p, s]) expected[p][s].busy = 1'b0;
      reads_out = 0;
    endfunction

    function void error(string what);
      errors++;
      if (errors <= 12) $display("ERROR cycle %0d: %s", cycle, what);
    endfunction

    function int free_slot(int unsigned port);
      int unsigned first = $urandom_range(PORT_SLOTS - 1, 0);
      for (int k = 0; k < PORT_SLOTS; k++) begin
        int unsigned s = (first + k) % PORT_SLOTS;
        if (!expected[port][s].busy) return s;
      end
      return -1;
    endfunction

    function int unsigned pending(int unsigned key);
      return ops.exists(key) ? ops[key].size() : 0;
    endfunction

    function void admit_read(int unsigned key, int unsigned port, int unsigned slot);
      op_t op;
      expected[port][slot].busy = 1'b1;
      expected[port][slot].key = key;
      expected[port][slot].data = model[key];
      expected[port][slot].bad = bad[key];
      op.kind = OP_READ;
      op.port = port;
      op.slot = slot;
      ops[key].push_back(op);
      reads_out++;
    endfunction

    function void admit_write(int unsigned key, stk_wdata_t line, bit partial);
      op_t op;
      if (partial && model.exists(key)) begin
        for (int b = 0; b < STRB_W; b++) begin
          if (line.strb[b]) model[key][b*8+:8] = line.data[b*8+:8];
        end
      end else begin
        model[key] = line.data;
        bad[key]   = 1'b0;
      end
      op.kind = partial ? OP_RMW : OP_WRITE;
      op.port = 0;
      op.slot = 0;
      ops[key].push_back(op);
    endfunction

    // The oldest write or RMW of a line completes when its data reaches the PHY
    function void write_arrived(int unsigned key);
      if (pending(key) == 0) begin
        error($sformatf("write data for line %0h with no write admitted", key));
        return;
      end
      for (int i = 0; i < ops[key].size(); i++) begin
        if (ops[key][i].kind != OP_READ) begin
          if (ops[key][i].kind == OP_RMW) rmws_done++;
          else writes_done++;
          ops[key].delete(i);
          return;
        end
      end
      error($sformatf("write data for line %0h, only reads admitted", key));
    endfunction

    function void response(int unsigned port, stk_line_rsp_t line);
      expect_t exp = expected[port][line.slot];
      bit want_error;
      if (!exp.busy) begin
        error($sformatf("port %0d slot %0d returned with no read outstanding", port, line.slot));
        return;
      end
      want_error = exp.bad;
      if (want_error && line.resp != RESP_SLVERR) begin
        error($sformatf(
              "port %0d slot %0d line %0h: resp %0d, expected SLVERR",
              port,
              line.slot,
              exp.key,
              line.resp
              ));
      end
      if (!want_error && line.resp != RESP_OKAY) begin
        error($sformatf(
              "port %0d slot %0d line %0h: resp %0d, expected OKAY",
              port,
              line.slot,
              exp.key,
              line.resp
              ));
      end
      if (!want_error && line.data !== exp.data) begin
        error($sformatf(
              "port %0d slot %0d line %0h: data differs from the admitted writes",
              port,
              line.slot,
              exp.key
              ));
      end
      if (line.resp == RESP_SLVERR) slverr_seen++;
      for (int i = 0; i < ops[exp.key].size(); i++) begin
        if (ops[exp.key][i].kind == OP_READ && ops[exp.key][i].port == port
            && ops[exp.key][i].slot == line.slot) begin
          ops[exp.key].delete(i);
          break;
        end
      end
      expected[port][line.slot].busy = 1'b0;
      reads_out--;
      reads_done++;
    endfunction

    function bit quiet();
      foreach (ops[key]) begin
        if (ops[key].size() != 0) return 1'b0;
      end
      return 1'b1;
    endfunction
  endclass

  // ---- PHY and stack model ---------------------------------------------------

  typedef struct {
    longint unsigned due;
    int unsigned     key;
  } access_t;

  class phy_model;
    stk_word_t      memory[int unsigned];
    bit             open                 [NUM_BANKS];
    int unsigned    open_row             [NUM_BANKS];
    access_t        writes               [        $];
    access_t        reads                [        $];
    int unsigned    rl;
    int unsigned    wl;
    stk_lane_mask_t erased;
    int unsigned    missing_injected;
    int unsigned    spurious_injected;
    int unsigned    errors_injected;
    int unsigned    lines_returned;
    int unsigned    mrs_seen;

    function new();
      missing_injected = 0;
      spurious_injected = 0;
      errors_injected = 0;
      lines_returned = 0;
      mrs_seen = 0;
      erased = '0;
      clear();
    endfunction

    function void clear();
      foreach (open[b]) open[b] = 1'b0;
      writes.delete();
      reads.delete();
    endfunction

    function bit read_due(longint unsigned now);
      return reads.size() != 0 && reads[0].due == now;
    endfunction

    function bit read_pending();
      return reads.size() != 0;
    endfunction
  endclass

  chan_scoreboard sb;
  phy_model       phy;

  // ---- Stimulus state --------------------------------------------------------

  int unsigned    read_pct;
  int unsigned    write_pct;
  int unsigned    partial_pct;
  int unsigned    take_pct;
  bit             inject;
  bit             traffic;
  int unsigned    prefill_index;
  stk_wdata_t     pending_line;
  bit             last_take;
  bit             commit_request;
  bit             load_request;
  int unsigned    last_take_port;
  int unsigned    missing_pulses;
  int unsigned    spurious_pulses;
  int unsigned    ecc_events;
  int unsigned    lines_due;

  task automatic clear_inputs();
    enq_valid     = 1'b0;
    enq_req       = '0;
    rsp_take      = 1'b0;
    rsp_take_port = '0;
    phy_rdata     = '0;
    erasure_load  = 1'b0;
    timing_commit = 1'b0;
    init_cmd      = '0;
  endtask

  task automatic apply_reset(int unsigned rl, int unsigned wl, stk_ref_mode_e mode);
    rst_n = 1'b0;
    enable = 1'b0;
    init_busy = 1'b0;
    clear_inputs();
    wdata = '0;
    chan_ctrl = '0;
    chan_ctrl.rl = 5'(rl);
    chan_ctrl.wl = 5'(wl);
    chan_ctrl.ref_mode = mode;
    chan_ctrl.ref_postpone_max = 4'd8;
    chan_ctrl.ref_pullin_max = 4'd2;
    chan_ctrl.idle_close = 8'd16;
    timing_shadow = reference_timing();
    erasure_mask = '0;
    repeat (3) @(negedge clk);
    sb.clear();
    phy.clear();
    phy.rl = rl;
    phy.wl = wl;
    phy.erased = '0;
    prefill_index = 0;
    last_take = 1'b0;
    rst_n = 1'b1;
  endtask

  // Init owns the row lane while busy, and the channel is enabled after it
  // The row lane is registered at the PHY boundary, so each init command shows
  // one cycle after it is driven.
  task automatic run_init();
    stk_row_cmd_t driven;
    init_busy = 1'b1;
    driven = '0;
    for (int k = 0; k < 24; k++) begin
      clear_inputs();
      if (k % 6 == 1) begin
        init_cmd.valid = 1'b1;
        init_cmd.op = ROW_MRS;
        init_cmd.addr = 16'(k * 257);
        init_cmd.slot = 2'(k);
      end
      #1;
      if (phy_cmd.row !== driven) sb.error("row lane does not carry the init command");
      driven = init_cmd;
      if (phy_cmd.col.valid) sb.error("column command during init");
      if (phy_cmd.row.valid && phy_cmd.row.op == ROW_MRS) phy.mrs_seen++;
      @(negedge clk);
    end
    init_busy = 1'b0;
    enable = 1'b1;
  endtask

  // ---- One cycle -------------------------------------------------------------

  task automatic drive_phy_read(longint unsigned now);
    access_t access;
    stk_word_t word;
    int unsigned key;
    int unsigned count;
    op_t op;

    phy_rdata = '0;
    if (!phy.read_due(now)) begin
      if (inject && !phy.read_pending() && $urandom_range(999, 0) < 3) begin
        phy_rdata.valid = 1'b1;
        phy_rdata.data  = {$urandom(), $urandom()};
        phy.spurious_injected++;
      end
      return;
    end

    access = phy.reads.pop_front();
    key = access.key;
    lines_due++;
    word  = phy.memory.exists(key) ? phy.memory[key] : '0;
    count = sb.pending(key);
    if (count == 0) sb.error($sformatf("read of line %0h with nothing in flight", key));
    if (count == 1) begin
      op = sb.ops[key][0];
      if (op.kind == OP_WRITE)
        sb.error($sformatf("read of line %0h with only a write in flight", key));
    end

    if (inject && count == 1 && $urandom_range(99, 0) < 4) begin
      // Read-valid dropped for a line with one request in flight, so the
      // request it belongs to is known
      phy.missing_injected++;
      if (op.kind == OP_READ) sb.expected[op.port][op.slot].bad = 1'b1;
      else sb.bad[key] = 1'b1;
      return;
    end

    if (inject && count == 1 && op.kind == OP_READ && !sb.expected[op.port][op.slot].bad
        && phy.erased == '0 && $urandom_range(
            99, 0
        ) < 10) begin
      // One correctable symbol error
      int unsigned lane = $urandom_range(SYMBOLS - 1, 0);
      word[lane*8+:8] ^= 8'($urandom_range(255, 1));
      phy.errors_injected++;
    end

    for (int lane = 0; lane < SYMBOLS; lane++) begin
      if (phy.erased[lane]) word[lane*8+:8] = 8'($urandom());
    end

    phy_rdata.valid = 1'b1;
    phy_rdata.data  = word;
    phy.lines_returned++;
  endtask

  task automatic choose_take();
    rsp_take = 1'b0;
    rsp_take_port = '0;
    if (rsp_held_q != '0 && $urandom_range(99, 0) < take_pct) begin
      int unsigned first = $urandom_range(NUM_PORTS - 1, 0);
      for (int k = 0; k < NUM_PORTS; k++) begin
        int unsigned p = (first + k) % NUM_PORTS;
        if (rsp_held_q[p] && !rsp_take) begin
          rsp_take = 1'b1;
          rsp_take_port = PORT_IDX_W'(p);
        end
      end
    end
  endtask

  task automatic choose_request();
    int unsigned key;
    int unsigned draw;
    int slot;
    int unsigned port;
    stk_wdata_t line;
    bit partial;

    enq_valid = 1'b0;
    enq_req   = '0;
    if (!enq_ready) return;

    if (prefill_index < POOL) begin
      key  = pool_key(prefill_index);
      draw = 100;
    end else if (traffic) begin
      key  = pool_key($urandom_range(POOL - 1, 0));
      draw = $urandom_range(99, 0);
      if (draw >= read_pct + write_pct) return;
    end else begin
      return;
    end

    enq_req.bank_group = BG_W'(key >> (ROW_W + COL_W + BA_W));
    enq_req.bank = BA_W'(key >> (ROW_W + COL_W));
    enq_req.row = ROW_W'(key >> COL_W);
    enq_req.column = COL_W'(key);
    enq_req.tenant = TENANT_W'($urandom_range(7, 0));

    if (draw < read_pct) begin
      port = $urandom_range(NUM_PORTS - 1, 0);
      slot = sb.free_slot(port);
      if (slot < 0) return;
      enq_req.write = 1'b0;
      enq_req.port  = PORT_W'(port);
      enq_req.slot  = RSP_SLOT_W'(slot);
      sb.admit_read(key, port, slot);
    end else begin
      partial   = (prefill_index >= POOL) && ($urandom_range(99, 0) < partial_pct);
      line.data = random_data();
      line.strb = '1;
      if (partial) begin
        line.strb = {$urandom(), $urandom()};
        if ($urandom_range(3, 0) == 0) line.strb = '0;
        if (line.strb == '1) line.strb[5] = 1'b0;
      end
      enq_req.write = 1'b1;
      enq_req.partial = partial;
      enq_req.port = PORT_W'($urandom_range(NUM_PORTS - 1, 0));
      enq_req.slot = RSP_SLOT_W'($urandom_range(63, 0));
      sb.admit_write(key, line, partial);
      pending_line = line;
      if (prefill_index < POOL) prefill_index++;
    end
    enq_valid = 1'b1;
  endtask

  task automatic observe(longint unsigned now);
    int unsigned bank;
    int unsigned key;
    access_t access;

    // Row lane
    if (phy_cmd.row.valid) begin
      bank = {phy_cmd.row.bank_group, phy_cmd.row.bank};
      case (phy_cmd.row.op)
        ROW_ACT: begin
          if (phy.open[bank]) sb.error($sformatf("ACT to open bank %0d", bank));
          phy.open[bank] = 1'b1;
          phy.open_row[bank] = phy_cmd.row.addr[ROW_W-1:0];
        end
        ROW_PRE:   phy.open[bank] = 1'b0;
        ROW_PREA:  foreach (phy.open[b]) phy.open[b] = 1'b0;
        ROW_REFAB: begin
          foreach (phy.open[b]) begin
            if (phy.open[b]) sb.error($sformatf("REFAB with bank %0d open", b));
          end
        end
        ROW_REFPB: if (phy.open[bank]) sb.error($sformatf("REFPB to open bank %0d", bank));
        ROW_MRS:   sb.error("MRS from the scheduler");
        default:   ;
      endcase
    end

    // Column lane
    if (phy_cmd.col.valid) begin
      bank = {phy_cmd.col.bank_group, phy_cmd.col.bank};
      if (!phy.open[bank]) begin
        sb.error($sformatf("column command to closed bank %0d", bank));
      end else begin
        key = line_key(bank, phy.open_row[bank], phy_cmd.col.column);
        access.key = key;
        if (phy_cmd.col.op inside {COL_RD, COL_RDA}) begin
          access.due = now + phy.rl;
          phy.reads.push_back(access);
        end else begin
          access.due = now + phy.wl;
          phy.writes.push_back(access);
        end
        if (phy_cmd.col.op inside {COL_RDA, COL_WRA}) phy.open[bank] = 1'b0;
      end
    end

    // Write data exactly WL after its WR
    if (phy.writes.size() != 0 && phy.writes[0].due == now) begin
      access = phy.writes.pop_front();
      if (!phy_wdata.valid) begin
        sb.error($sformatf("write data for line %0h missing at WL", access.key));
      end else begin
        phy.memory[access.key] = phy_wdata.data;
        sb.write_arrived(access.key);
      end
    end else if (phy_wdata.valid) begin
      sb.error("write data with no WR due");
    end

    // Responses
    if (rsp_valid) begin
      if (!last_take) sb.error("response without a take");
      else sb.response(last_take_port, rsp);
    end else if (last_take) begin
      sb.error("take without a response");
    end
    last_take = rsp_take;
    last_take_port = rsp_take_port;

    if (phy_missing) missing_pulses++;
    if (phy_spurious) spurious_pulses++;
    if (ecc_evt.valid) ecc_events++;
  endtask

  task automatic step();
    longint unsigned now = cycle;
    clear_inputs();
    timing_commit  = commit_request;
    erasure_load   = load_request;
    commit_request = 1'b0;
    load_request   = 1'b0;
    drive_phy_read(now);
    wdata = pending_line;
    choose_take();
    #1;
    choose_request();
    #1;
    observe(now);
    @(negedge clk);
  endtask

  task automatic run_phase(int unsigned cycles);
    for (int k = 0; k < cycles; k++) step();
  endtask

  task automatic drain();
    int unsigned k;
    traffic  = 1'b0;
    take_pct = 100;
    for (k = 0; k < DRAIN_LIMIT && !(sb.quiet() && idle); k++) step();
    if (!sb.quiet()) sb.error($sformatf("requests still outstanding after %0d cycles", k));
    if (!idle) sb.error("channel not idle after drain");
  endtask

  task automatic new_mix();
    read_pct = $urandom_range(70, 30);
    write_pct = $urandom_range(100 - read_pct, 10);
    partial_pct = $urandom_range(40, 5);
    take_pct = $urandom_range(100, 30);
  endtask

  // ---- Sequence --------------------------------------------------------------

  task automatic run();
    int unsigned seed;
    int unsigned resets;
    int unsigned wait_cycles;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    sb = new();
    phy = new();
    missing_pulses = 0;
    spurious_pulses = 0;
    ecc_events = 0;
    lines_due = 0;
    resets = 0;
    inject = 1'b0;
    traffic = 1'b0;
    pending_line = '0;
    commit_request = 1'b0;
    load_request = 1'b0;

    // Reset values of LATENCY, per-bank refresh
    apply_reset(8, 6, REF_PER_BANK);
    run_init();
    new_mix();
    traffic = 1'b1;
    run_phase(TRAFFIC_CYCLES / 2);

    // PHY faults: dropped and spurious read-valid, symbol errors
    inject = 1'b1;
    new_mix();
    run_phase(TRAFFIC_CYCLES / 2);

    // Timing commit under traffic
    timing_shadow.t_rcd_rd = 8'd24;
    commit_request = 1'b1;
    step();
    for (wait_cycles = 0; wait_cycles < 2000 && timing_pending; wait_cycles++) step();
    if (timing_pending) sb.error("timing commit never applied");
    new_mix();
    run_phase(TRAFFIC_CYCLES / 4);

    // Two erased lanes, read back with garbage in them
    drain();
    inject = 1'b0;
    erasure_mask = '0;
    erasure_mask[5] = 1'b1;
    erasure_mask[67] = 1'b1;
    load_request = 1'b1;
    step();
    for (wait_cycles = 0; wait_cycles < 200 && erasure_busy; wait_cycles++) step();
    if (erasure_busy) sb.error("erasure load never finished");
    if (erasure_full) sb.error("erasure full with two lanes");
    run_phase(20);
    phy.erased = erasure_mask;
    traffic = 1'b1;
    new_mix();
    run_phase(TRAFFIC_CYCLES / 4);

    // Reset under traffic, then the shortest latencies and all-bank refresh
    apply_reset(2, 4, REF_ALL_BANK);
    resets++;
    if (rsp_avail != '0 || rsp_valid || phy_wdata.valid || phy_cmd.row.valid
        || phy_cmd.col.valid) begin
      sb.error("outputs active after reset");
    end
    enable  = 1'b1;
    traffic = 1'b1;
    inject  = 1'b1;
    new_mix();
    run_phase(TRAFFIC_CYCLES / 2);

    // Longest latencies
    drain();
    apply_reset(31, 31, REF_PER_BANK);
    resets++;
    enable  = 1'b1;
    traffic = 1'b1;
    new_mix();
    run_phase(TRAFFIC_CYCLES / 2);
    drain();

    if (missing_pulses != phy.missing_injected) begin
      sb.error($sformatf(
               "%0d missing read-valids pulsed, %0d injected", missing_pulses, phy.missing_injected
               ));
    end
    if (spurious_pulses != phy.spurious_injected) begin
      sb.error(
          $sformatf(
          "%0d spurious read-valids pulsed, %0d injected", spurious_pulses, phy.spurious_injected));
    end
    if (phy.mrs_seen == 0) sb.error("no init command reached the row lane");
    if (sb.reads_done < 1000 || sb.writes_done < 500 || sb.rmws_done < 50) begin
      sb.error($sformatf(
               "too little traffic: %0d reads, %0d writes, %0d merges",
               sb.reads_done,
               sb.writes_done,
               sb.rmws_done
               ));
    end
    if (phy.missing_injected == 0 || phy.spurious_injected == 0 || phy.errors_injected == 0) begin
      sb.error("a PHY fault was never injected");
    end
    $display("tb_chan: seed %0d, %0d reads, %0d writes, %0d merges, %0d SLVERR", seed,
             sb.reads_done, sb.writes_done, sb.rmws_done, sb.slverr_seen);
    $display("tb_chan: %0d missing, %0d spurious, %0d symbol errors injected, %0d ecc events",
             phy.missing_injected, phy.spurious_injected, phy.errors_injected, ecc_events);
    if (sb.errors != 0) begin
      $display("FAIL tb_chan (%0d errors)", sb.errors);
      $fatal(1);
    end
    $display("PASS tb_chan");
    $finish;
  endtask

  initial begin
    selected = $value$plusargs("test=%s", test_name) && (test_name == "chan");
    if (selected) run();
  end

endmodule
