// ============================================================================
// tb_sched_live.sv
// Random simulation of the bounded-wait harness
// ============================================================================

module tb_sched_live #(
    parameter int unsigned QUEUE_DEPTH = 3,
    parameter int unsigned RMW_SLOTS   = 1,
    parameter int unsigned RSP_CREDITS = 1
);

  localparam int unsigned MIN_FINALS = 1000;

  `include "stk_sched_live_tb_env.svh"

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
      done_ok[e]  = old_line_ok(e);
      done_due[e] = old_line_due(e);
      free_ok[e]  = line_free_ok(e);
      free_due[e] = line_free_due(e);
    end

    enq_valid      = fv.enq_ready && (($urandom % 100) < mix);
    enq_write      = 1'($urandom);
    enq_partial    = 1'($urandom);
    enq_scrub      = ($urandom % 3) == 0;
    enq_lc         = ($urandom % 4) == 0;
    enq_bank       = 1'($urandom);
    enq_row        = 1'($urandom);
    enq_column     = ($urandom % 4) == 0;
    track          = ($urandom % 4) == 0;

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
    rst_n = 1'b0;
    clear_inputs();
    finals   = 0;
    max_wait = 0;
    mix      = 60;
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
        if (32'(fv.entry_wait[e]) > max_wait) begin
          max_wait = 32'(fv.entry_wait[e]);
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
