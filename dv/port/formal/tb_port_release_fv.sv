// ============================================================================
// tb_port_release_fv.sv
// Random simulation of the read release harness
// ============================================================================

module tb_port_release_fv;

  import stk_pkg::*;

  localparam int unsigned SLOTS = 4;
  localparam int unsigned IDX_W = stk_clog2(SLOTS);
  localparam int unsigned MIN_TXNS = 1000;
  localparam int unsigned DRAIN_CYCLES = 2000;

  logic                               clk;
  logic                               rst_n;
  logic                               ar_valid;
  logic                               ar_id;
  logic        [      2:0]            ar_len;
  stk_tenant_t                        ar_tenant;
  logic                               split_valid;
  logic        [IDX_W-1:0]            split_tracker;
  logic        [      7:0]            split_addr;
  logic        [      2:0]            split_size;
  logic        [      1:0]            split_burst;
  logic                               map_busy;
  logic        [      1:0]            admit_valid;
  logic        [      1:0][IDX_W-1:0] admit_slot;
  logic                               rsp_valid;
  logic        [IDX_W-1:0]            rsp_slot;
  stk_resp_e                          rsp_resp;
  logic                               decerr_valid;
  logic        [IDX_W-1:0]            decerr_slot;
  logic                               r_ready;

  stk_port_release_fv #(
      .SLOTS(SLOTS)
  ) fv (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ar_valid_i     (ar_valid),
      .ar_id_i        (ar_id),
      .ar_len_i       (ar_len),
      .ar_tenant_i    (ar_tenant),
      .split_valid_i  (split_valid),
      .split_tracker_i(split_tracker),
      .split_addr_i   (split_addr),
      .split_size_i   (split_size),
      .split_burst_i  (split_burst),
      .map_busy_i     (map_busy),
      .admit_valid_i  (admit_valid),
      .admit_slot_i   (admit_slot),
      .rsp_valid_i    (rsp_valid),
      .rsp_slot_i     (rsp_slot),
      .rsp_resp_i     (rsp_resp),
      .decerr_valid_i (decerr_valid),
      .decerr_slot_i  (decerr_slot),
      .r_ready_i      (r_ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---- Burst shapes ----------------------------------------------------------------
  // The same rule as the harness environment: a legal shape of one to eight
  // lines. A shape that breaks it fails a_env_legal.

  function automatic logic shape_ok(input logic [2:0] len, input logic [7:0] addr,
                                    input logic [2:0] size, input logic [1:0] burst);
    logic [stk_port_pkg::BEATS_W-1:0] lines;
    lines = stk_port_pkg::burst_lines(addr[5:0], 8'(len), size, burst, 1'b0);
    if ((size > 3'd6) || (burst == 2'b11) || (lines == '0) || (lines > 8)) begin
      return 1'b0;
    end
    if (burst == AXI_BURST_WRAP) begin
      return (len inside {3'd1, 3'd3, 3'd7}) && ((addr[5:0] & 6'((1 << size) - 1)) == '0);
    end
    return 1'b1;
  endfunction

  // ---- Stimulus --------------------------------------------------------------------
  // Inputs change at the falling edge from the harness shadow.

  int unsigned seed;
  int unsigned cycles;
  int unsigned ar_rate;
  int unsigned return_rate;
  int unsigned admit_rate;
  int unsigned ready_rate;
  logic        draining;

  task automatic drive();
    int         pick;
    int         count;
    logic [2:0] len;

    ar_valid    = !draining && (($urandom % 100) < ar_rate);
    ar_id       = 1'($urandom);
    ar_len      = 3'($urandom);
    ar_tenant   = stk_tenant_t'($urandom % 2);
    map_busy    = ($urandom % 5) == 0;
    r_ready     = ($urandom % 100) < ready_rate;

    // Oldest waiting burst of one ID
    split_valid = 1'b0;
    count       = 0;
    pick        = 0;
    for (int t = 0; t < int'(SLOTS); t++) begin
      if (fv.live_q[t] && !fv.started_q[t] &&
          (fv.serial_q[t] == fv.split_count_q[fv.id_q[t]])) begin
        count++;
        if (($urandom % count) == 0) begin
          pick = t;
        end
      end
    end
    split_tracker = IDX_W'(pick);
    split_addr    = 8'($urandom);
    split_size    = 3'($urandom % 7);
    split_burst   = 2'($urandom % 3);
    if (count != 0) begin
      split_valid = ($urandom % 4) != 0;
      len         = fv.len_q[pick];
      for (
          int attempt = 0;
          attempt < 16 && !shape_ok(len, split_addr, split_size, split_burst);
          attempt++
      ) begin
        split_addr  = 8'($urandom);
        split_size  = 3'($urandom % 7);
        split_burst = 2'($urandom % 3);
      end
      if (!shape_ok(len, split_addr, split_size, split_burst)) begin
        split_addr  = '0;
        split_size  = 3'd0;
        split_burst = AXI_BURST_INCR;
      end
    end

    // Lines are refused by the map, granted by one of two channels, and come
    // back from their channel in random order
    decerr_valid = 1'b0;
    decerr_slot  = '0;
    count        = 0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      if (fv.held_q[s] && !fv.admitted_q[s]) begin
        count++;
        if (($urandom % count) == 0) begin
          pick = s;
        end
      end
    end
    if ((count != 0) && (($urandom % 100) < return_rate) && (($urandom % 10) == 0)) begin
      decerr_valid = 1'b1;
      decerr_slot  = IDX_W'(pick);
    end

    admit_valid = '0;
    admit_slot  = '0;
    for (int c = 0; c < 2; c++) begin
      count = 0;
      for (int s = 0; s < int'(SLOTS); s++) begin
        if (fv.held_q[s] && !fv.admitted_q[s] && !(decerr_valid && (32'(decerr_slot) == s)) &&
            !((c == 1) && admit_valid[0] && (32'(admit_slot[0]) == s))) begin
          count++;
          if (($urandom % count) == 0) begin
            pick = s;
          end
        end
      end
      if ((count != 0) && (($urandom % 100) < admit_rate)) begin
        admit_valid[c] = 1'b1;
        admit_slot[c]  = IDX_W'(pick);
      end
    end

    rsp_valid = 1'b0;
    rsp_slot  = '0;
    rsp_resp  = (($urandom % 8) == 0) ? RESP_SLVERR : RESP_OKAY;
    count     = 0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      if (fv.held_q[s] && fv.admitted_q[s] && !fv.landed_q[s]) begin
        count++;
        if (($urandom % count) == 0) begin
          pick = s;
        end
      end
    end
    if ((count != 0) && (($urandom % 100) < return_rate)) begin
      rsp_valid = 1'b1;
      rsp_slot  = IDX_W'(pick);
    end
  endtask

  // ---- Counts ----------------------------------------------------------------------

  int unsigned txns = 0;
  int unsigned beats = 0;
  int unsigned early_returns = 0;
  int unsigned full_cycles = 0;
  int unsigned partial_starts = 0;
  int unsigned id_passes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (fv.issue && fv.issue_last) begin
        txns <= txns + 1;
      end
      if (fv.r_pop) begin
        beats <= beats + 1;
      end
      if (fv.landed_early) begin
        early_returns <= early_returns + 1;
      end
      if (fv.held_q == '1) begin
        full_cycles <= full_cycles + 1;
      end
      if (fv.dut.pick_take && !fv.dut.trk_split_done[fv.dut.pick_index]) begin
        partial_starts <= partial_starts + 1;
      end
      if (fv.issue && fv.issue_last &&
          ((fv.older_q[fv.issue_trk] & fv.live_q &
            (fv.id_q[fv.issue_trk] ? ~fv.id_q : fv.id_q)) != '0)) begin
        id_passes <= id_passes + 1;
      end
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    void'($urandom(seed));
    draining    = 1'b0;
    ar_rate     = 50;
    return_rate = 40;
    admit_rate  = 50;
    ready_rate  = 70;
    rst_n       = 1'b0;
    drive();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // alternate light and heavy phases, with R stalls and slow returns
    for (int unsigned c = 0; c < cycles; c++) begin
      if ((c % 1000) == 0) begin
        ar_rate     = 20 + ($urandom % 80);
        return_rate = 10 + ($urandom % 90);
        admit_rate  = 5 + ($urandom % 96);
        ready_rate  = 10 + ($urandom % 91);
      end
      drive();
      @(negedge clk);
    end

    // Every split line must reach R once the environment returns them all
    draining    = 1'b1;
    return_rate = 100;
    admit_rate = 100;
    ready_rate  = 100;
    for (int unsigned c = 0; c < DRAIN_CYCLES && !fv.idle; c++) begin
      drive();
      @(negedge clk);
    end

    $display(
        "tb_port_release_fv: %0d cycles, %0d transactions, %0d R beats, %0d early returns, %0d full-slot cycles, %0d partial starts, %0d ID passes",
        cycles, txns, beats, early_returns, full_cycles, partial_starts, id_passes);
    if (!fv.idle || (fv.live_q != '0) || (fv.held_q != '0)) begin
      $display("FAIL: tb_port_release_fv (not idle after the drain)");
      $fatal(1);
    end
    if ((txns < MIN_TXNS) || (early_returns == 0) || (full_cycles == 0) || (partial_starts == 0) ||
        (id_passes == 0)) begin
      $display("FAIL: tb_port_release_fv (too little traffic or a case not reached)");
      $fatal(1);
    end
    $display("PASS: tb_port_release_fv seed %0d", seed);
    $finish;
  end

endmodule
