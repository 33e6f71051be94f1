// ============================================================================
// tb_sched_live.sv
// Random simulation of the bounded-wait harness
// ============================================================================

module tb_sched_live #(
    parameter int unsigned QUEUE_DEPTH = 3,
    parameter int unsigned RMW_SLOTS   = 1,
    parameter int unsigned RSP_CREDITS = 1
);

  localparam int unsigned IDX_W = stk_pkg::stk_clog2(QUEUE_DEPTH);
  localparam int unsigned MIN_FINALS = 1000;
  localparam logic [1:0] KIND_READ = 2'd0;
  localparam logic [1:0] KIND_RMW = 2'd2;

  logic             clk;
  logic             rst_n;
  logic             enq_valid;
  logic             enq_write;
  logic             enq_partial;
  logic             enq_scrub;
  logic             enq_lc;
  logic             enq_bank;
  logic             enq_row;
  logic             enq_column;
  logic             rmw_done_valid;
  logic [IDX_W-1:0] rmw_done_entry;
  logic             rmw_done_skip;
  logic             wbuf_free_valid;
  logic [IDX_W-1:0] wbuf_free_entry;

  stk_sched_live_fv #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .RMW_SLOTS  (RMW_SLOTS),
      .RSP_CREDITS(RSP_CREDITS)
  ) fv (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .enq_valid_i      (enq_valid),
      .enq_write_i      (enq_write),
      .enq_partial_i    (enq_partial),
      .enq_scrub_i      (enq_scrub),
      .enq_lc_i         (enq_lc),
      .enq_bank_i       (enq_bank),
      .enq_row_i        (enq_row),
      .enq_column_i     (enq_column),
      .rmw_done_valid_i (rmw_done_valid),
      .rmw_done_entry_i (rmw_done_entry),
      .rmw_done_skip_i  (rmw_done_skip),
      .wbuf_free_valid_i(wbuf_free_valid),
      .wbuf_free_entry_i(wbuf_free_entry)
  );

  // ---- Clock -------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---- Stimulus ------------------------------------------------------------------
  // Inputs change at the falling edge and follow the harness assumptions:
  // an old line returns only to an RMW whose read has issued, a skip only for
  // a scrub, a write-buffer line is freed only after its write, and an owed
  // event that is due is always sent.

  int unsigned seed;
  int unsigned cycles;
  int unsigned finals;
  int unsigned max_wait;
  int unsigned mix;

  task automatic drive();
    logic [QUEUE_DEPTH-1:0] done_ok;
    logic [QUEUE_DEPTH-1:0] done_due;
    logic [QUEUE_DEPTH-1:0] free_ok;
    logic [QUEUE_DEPTH-1:0] free_due;
    int                     pick;

    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      done_ok[e] = fv.sh_pend_q[e] && (2'(fv.sh_kind_q[e]) == KIND_RMW) && fv.sh_rmw_read_q[e] &&
          !fv.sh_merged_q[e];
      done_due[e] = done_ok[e] && (32'(fv.owed_done_q[e]) >= fv.RETURN_DELAY);
      free_ok[e] = fv.sh_held_q[e] && !fv.sh_pend_q[e] && (2'(fv.sh_kind_q[e]) != KIND_READ);
      free_due[e] = free_ok[e] && (32'(fv.owed_free_q[e]) >= fv.RETURN_DELAY);
    end

    enq_valid      = fv.enq_ready && (($urandom % 100) < mix);
    enq_write      = 1'($urandom);
    enq_partial    = 1'($urandom);
    enq_scrub      = ($urandom % 3) == 0;
    enq_lc         = ($urandom % 4) == 0;
    enq_bank       = 1'($urandom);
    enq_row        = 1'($urandom);
    enq_column     = ($urandom % 4) == 0;

    rmw_done_valid = 1'b0;
    rmw_done_entry = '0;
    rmw_done_skip  = 1'b0;
    pick           = -1;
    for (int e = 0; e < int'(QUEUE_DEPTH); e++) begin
      if (done_due[e] || (done_ok[e] && (pick < 0) && (($urandom % 2) == 0))) begin
        pick = e;
      end
    end
    if (pick >= 0) begin
      rmw_done_valid = 1'b1;
      rmw_done_entry = IDX_W'(pick);
      rmw_done_skip  = fv.sh_scrub_q[pick] && (($urandom % 2) == 0);
    end

    wbuf_free_valid = 1'b0;
    wbuf_free_entry = '0;
    pick            = -1;
    for (int e = 0; e < int'(QUEUE_DEPTH); e++) begin
      if (free_due[e] || (free_ok[e] && (pick < 0) && (($urandom % 2) == 0))) begin
        pick = e;
      end
    end
    if (pick >= 0) begin
      wbuf_free_valid = 1'b1;
      wbuf_free_entry = IDX_W'(pick);
      if (rmw_done_skip && (2'(fv.sh_kind_q[pick]) == KIND_RMW)) begin
        rmw_done_skip = 1'b0;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 50000;
    end
    void'($urandom(seed));
    rst_n           = 1'b0;
    enq_valid       = 1'b0;
    enq_write       = 1'b0;
    enq_partial     = 1'b0;
    enq_scrub       = 1'b0;
    enq_lc          = 1'b0;
    enq_bank        = 1'b0;
    enq_row         = 1'b0;
    enq_column      = 1'b0;
    rmw_done_valid  = 1'b0;
    rmw_done_entry  = '0;
    rmw_done_skip   = 1'b0;
    wbuf_free_valid = 1'b0;
    wbuf_free_entry = '0;
    finals          = 0;
    max_wait        = 0;
    mix             = 60;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < cycles; c++) begin
      // alternate bursts of full load with lighter traffic
      if ((c % 2000) == 0) begin
        mix = ((c / 2000) % 2 == 0) ? 95 : 40;
      end
      drive();
      #1;
      if (fv.col_final) begin
        finals++;
      end
      @(posedge clk);
      #1;
      for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
        if (32'(fv.wait_q[e]) > max_wait) begin
          max_wait = 32'(fv.wait_q[e]);
        end
      end
      @(negedge clk);
    end
    $display(
        "tb_sched_live: depth %0d, %0d cycles, %0d final commands, longest wait %0d, bound %0d",
        QUEUE_DEPTH, cycles, finals, max_wait, fv.WAIT_BOUND);
    if (finals < MIN_FINALS) begin
      $display("FAIL: tb_sched_live (only %0d final commands)", finals);
      $fatal(1);
    end
    $display("PASS: tb_sched_live depth %0d", QUEUE_DEPTH);
    $finish;
  end

endmodule
