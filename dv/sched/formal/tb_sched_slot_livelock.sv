// ============================================================================
// tb_sched_slot_livelock.sv
// Directed case: RMW reads waiting on a held old-data slot
// ============================================================================

module tb_sched_slot_livelock;

  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned RMW_SLOTS = 1;
  localparam int unsigned RSP_CREDITS = 1;
  localparam int unsigned RUN_CYCLES = 200;

  // ---- Requests ------------------------------------------------------------------
  // One bank, two rows, one old-data slot: a read, a latency-class RMW to the
  // other row, an RMW to the first row, and later a second latency-class RMW.

  typedef struct packed {
    int unsigned cycle;
    logic        write;
    logic        partial;
    logic        lc;
    logic        row;
    logic        column;
  } request_t;

  localparam int unsigned REQUESTS = 4;
  localparam request_t REQUEST[REQUESTS] = '{
      '{cycle: 1, write: 1'b0, partial: 1'b0, lc: 1'b0, row: 1'b0, column: 1'b1},
      '{cycle: 2, write: 1'b1, partial: 1'b1, lc: 1'b1, row: 1'b1, column: 1'b0},
      '{cycle: 3, write: 1'b1, partial: 1'b1, lc: 1'b0, row: 1'b0, column: 1'b0},
      '{cycle: 7, write: 1'b1, partial: 1'b1, lc: 1'b1, row: 1'b1, column: 1'b1}
  };

  `include "stk_sched_live_tb_env.svh"

  // ---- Environment -----------------------------------------------------------------
  // An old line returns in the cycle after its read is seen, and a written
  // write-buffer line is freed at once.

  int unsigned finals;
  bit          verbose;

  task automatic drive(input int unsigned cycle);
    clear_inputs();
    enq_bank = 1'b1;
    for (int unsigned r = 0; r < REQUESTS; r++) begin
      if (REQUEST[r].cycle == cycle) begin
        enq_valid   = 1'b1;
        enq_write   = REQUEST[r].write;
        enq_partial = REQUEST[r].partial;
        enq_lc      = REQUEST[r].lc;
        enq_row     = REQUEST[r].row;
        enq_column  = REQUEST[r].column;
      end
    end
    if (enq_valid && !fv.enq_ready) begin
      $display("FAIL: tb_sched_slot_livelock (queue full at cycle %0d)", cycle);
      $fatal(1);
    end

    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      if (old_line_ok(e) && !rmw_done_valid) begin
        rmw_done_valid = 1'b1;
        rmw_done_entry = IDX_W'(e);
      end
      if (line_free_ok(e) && !wbuf_free_valid) begin
        wbuf_free_valid = 1'b1;
        wbuf_free_entry = IDX_W'(e);
      end
    end
  endtask

  initial begin
    rst_n   = 1'b0;
    finals  = 0;
    verbose = $test$plusargs("verbose");
    drive(0);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 1; c <= RUN_CYCLES; c++) begin
      drive(c);
      #1;
      if (fv.col_final) begin
        finals++;
      end
      if (verbose && (fv.row_cmd.valid || fv.col_cmd.valid)) begin
        $display("cycle %0d: row %s bank %0d row %0d, col %s bank %0d, entries held %b", c,
                 fv.row_cmd.valid ? fv.row_cmd.op.name() : "-", fv.row_bank, fv.row_cmd.addr[0],
                 fv.col_cmd.valid ? fv.col_cmd.op.name() : "-", fv.col_bank, fv.sh_held_q);
      end
      @(negedge clk);
    end
    // every request has issued its final command and the queue is empty
    if ((finals != REQUESTS) || (fv.sh_held_q != '0)) begin
      $display("FAIL: tb_sched_slot_livelock (%0d of %0d final commands, entries held %b)", finals,
               REQUESTS, fv.sh_held_q);
      $fatal(1);
    end
    $display("PASS: tb_sched_slot_livelock");
    $finish;
  end

endmodule
