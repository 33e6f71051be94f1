// ============================================================================
// tb_rmw_fv.sv
// Random simulation of the RMW harness
// ============================================================================

module tb_rmw_fv #(
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned RMW_SLOTS   = 2
);

  import stk_pkg::*;

  localparam int unsigned IDX_W = stk_clog2(QUEUE_DEPTH);
  localparam int unsigned SLOT_IDX_W = stk_clog2(RMW_SLOTS);
  localparam int unsigned MIN_WRITES = 1000;

  // Entry and slot states of stk_rmw_fv
  localparam logic [2:0] EN_FREE = 3'd0;
  localparam logic [2:0] EN_WRITE = 3'd1;
  localparam logic [2:0] EN_RMW = 3'd2;
  localparam logic [2:0] EN_READ = 3'd3;
  localparam logic [2:0] EN_MERGED = 3'd5;
  localparam logic [1:0] SL_FREE = 2'd0;

  logic                            clk;
  logic                            rst_n;
  logic           [           4:0] wl;
  logic                            alloc_valid;
  logic           [     IDX_W-1:0] alloc_entry;
  logic                            alloc_partial;
  logic                            alloc_scrub;
  stk_data_t                       wdata;
  stk_strb_t                       strb;
  logic                            read_valid;
  logic           [     IDX_W-1:0] read_entry;
  logic           [SLOT_IDX_W-1:0] read_slot;
  logic                            fill_valid;
  logic           [     IDX_W-1:0] fill_entry;
  stk_ecc_class_e                  fill_class;
  logic                            fill_outside;
  logic                            fill_missing;
  stk_data_t                       fill_data;
  logic                            write_valid;
  logic           [     IDX_W-1:0] write_entry;

  stk_rmw_fv #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .RMW_SLOTS  (RMW_SLOTS)
  ) fv (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .wl_i           (wl),
      .alloc_valid_i  (alloc_valid),
      .alloc_entry_i  (alloc_entry),
      .alloc_partial_i(alloc_partial),
      .alloc_scrub_i  (alloc_scrub),
      .wdata_i        (wdata),
      .strb_i         (strb),
      .read_valid_i   (read_valid),
      .read_entry_i   (read_entry),
      .read_slot_i    (read_slot),
      .fill_valid_i   (fill_valid),
      .fill_entry_i   (fill_entry),
      .fill_class_i   (fill_class),
      .fill_outside_i (fill_outside),
      .fill_missing_i (fill_missing),
      .fill_data_i    (fill_data),
      .write_valid_i  (write_valid),
      .write_entry_i  (write_entry)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---- Stimulus ------------------------------------------------------------------
  // Inputs change at the falling edge and follow the harness rules. Each
  // event picks a random entry in the state that allows it.

  int unsigned seed;
  int unsigned cycles;
  int unsigned rate;
  int unsigned writes;
  int unsigned bad_writes;
  int unsigned skips;

  function automatic int pick_entry(input logic [2:0] state_a, input logic [2:0] state_b);
    int chosen;
    int seen;
    chosen = -1;
    seen   = 0;
    for (int e = 0; e < int'(QUEUE_DEPTH); e++) begin
      if (fv.entry_state_q[e] == state_a || fv.entry_state_q[e] == state_b) begin
        seen++;
        if (($urandom % seen) == 0) begin
          chosen = e;
        end
      end
    end
    return chosen;
  endfunction

  function automatic stk_data_t random_line();
    stk_data_t line;
    for (int unsigned w = 0; w < DATA_W / 32; w++) begin
      line[w*32+:32] = $urandom;
    end
    return line;
  endfunction

  task automatic drive();
    int entry;
    int slot;
    int seen;

    alloc_valid   = 1'b0;
    alloc_entry   = '0;
    alloc_partial = 1'b0;
    alloc_scrub   = 1'b0;
    entry         = pick_entry(EN_FREE, EN_FREE);
    if (entry >= 0 && (($urandom % 100) < rate)) begin
      alloc_valid   = 1'b1;
      alloc_entry   = IDX_W'(entry);
      alloc_scrub   = ($urandom % 5) == 0;
      alloc_partial = alloc_scrub || (($urandom % 2) == 0);
    end
    wdata      = random_line();
    strb       = {$urandom, $urandom};

    read_valid = 1'b0;
    read_entry = '0;
    read_slot  = '0;
    entry      = pick_entry(EN_RMW, EN_RMW);
    slot       = -1;
    seen       = 0;
    for (int s = 0; s < int'(RMW_SLOTS); s++) begin
      if (fv.slot_state_q[s] == SL_FREE) begin
        seen++;
        if (($urandom % seen) == 0) begin
          slot = s;
        end
      end
    end
    if (entry >= 0 && slot >= 0 && (($urandom % 100) < rate)) begin
      read_valid = 1'b1;
      read_entry = IDX_W'(entry);
      read_slot  = SLOT_IDX_W'(slot);
    end

    fill_valid   = 1'b0;
    fill_entry   = '0;
    entry        = pick_entry(EN_READ, EN_READ);
    fill_class   = stk_ecc_class_e'($urandom % 4);
    fill_outside = 1'($urandom);
    fill_missing = ($urandom % 8) == 0;
    fill_data    = random_line();
    if (entry >= 0 && (($urandom % 100) < rate)) begin
      fill_valid = 1'b1;
      fill_entry = IDX_W'(entry);
    end

    write_valid = 1'b0;
    write_entry = '0;
    entry       = pick_entry(EN_WRITE, EN_MERGED);
    if (entry >= 0 && (($urandom % 100) < rate)) begin
      write_valid = 1'b1;
      write_entry = IDX_W'(entry);
    end
  endtask

  task automatic clear_inputs();
    alloc_valid   = 1'b0;
    alloc_entry   = '0;
    alloc_partial = 1'b0;
    alloc_scrub   = 1'b0;
    wdata         = '0;
    strb          = '0;
    read_valid    = 1'b0;
    read_entry    = '0;
    read_slot     = '0;
    fill_valid    = 1'b0;
    fill_entry    = '0;
    fill_class    = ECC_CLEAN;
    fill_outside  = 1'b0;
    fill_missing  = 1'b0;
    fill_data     = '0;
    write_valid   = 1'b0;
    write_entry   = '0;
  endtask

  initial begin
    int unsigned wl_arg;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 40000;
    end
    void'($urandom(seed));
    // WL is static, so it changes only across a reset
    if (!$value$plusargs("wl=%d", wl_arg)) begin
      wl_arg = 4 + ($urandom % 28);
    end
    wl    = 5'(wl_arg);
    rst_n = 1'b0;
    clear_inputs();
    writes     = 0;
    bad_writes = 0;
    skips      = 0;
    rate       = 80;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < cycles; c++) begin
      if ((c % 1000) == 0) begin
        rate = (($urandom % 3) == 0) ? 25 : 90;
      end
      drive();
      @(posedge clk);
      #1;
      if (fv.phy_wdata.valid) begin
        writes++;
        if (fv.word_bad_q[fv.wl_i-1'b1]) begin
          bad_writes++;
        end
      end
      if (fv.rmw_done.valid && fv.rmw_done.skip) begin
        skips++;
      end
      @(negedge clk);
    end
    $display(
        "tb_rmw_fv: WL %0d, %0d cycles, %0d codewords, %0d of them poisoned, %0d skipped scrubs",
        wl, cycles, writes, bad_writes, skips);
    if (writes < MIN_WRITES || bad_writes == 0 || skips == 0) begin
      $display("FAIL: tb_rmw_fv (too little traffic)");
      $fatal(1);
    end
    $display("PASS: tb_rmw_fv");
    $finish;
  end

endmodule
