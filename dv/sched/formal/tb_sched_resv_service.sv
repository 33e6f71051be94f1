// ============================================================================
// tb_sched_resv_service.sv
// Directed case: reservation held past its service time
// ============================================================================

module tb_sched_resv_service;

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned RMW_SLOTS = 1;
  localparam int unsigned RSP_CREDITS = 1;
  localparam int unsigned RUN_CYCLES = 60;

  // ---- Requests -------------------------------------------------------------------------
  // Every request is a partial write (an RMW, or a scrub when scrub is set)

  typedef struct packed {
    int unsigned cycle;
    logic        scrub;
    logic        lc;
    logic        bank;
    logic        row;
    logic        column;
  } request_t;

  localparam int unsigned REQUESTS = 4;
  localparam request_t REQUEST[REQUESTS] = '{
      '{cycle: 1, scrub: 1'b1, lc: 1'b0, bank: 1'b0, row: 1'b0, column: 1'b0},
      '{cycle: 4, scrub: 1'b1, lc: 1'b1, bank: 1'b1, row: 1'b0, column: 1'b1},
      '{cycle: 8, scrub: 1'b0, lc: 1'b1, bank: 1'b1, row: 1'b1, column: 1'b1},
      '{cycle: 13, scrub: 1'b0, lc: 1'b1, bank: 1'b0, row: 1'b0, column: 1'b0}
  };

  // ---- Old lines and write-buffer frees ----------------------------------------------------
  // The two scrubs are skipped in the cycle after their reads. Every other
  // old line and write-buffer line comes back as late as the harness allows,
  // so that an old-data slot is held as long as it can be.

  localparam int unsigned SKIPS = 2;
  localparam int unsigned SKIP_CYCLE[SKIPS] = '{6, 11};
  localparam int unsigned SKIP_ENTRY[SKIPS] = '{0, 1};

  `include "stk_sched_live_tb_env.svh"

  // ---- Stimulus ------------------------------------------------------------------------

  task automatic drive(input int unsigned cycle);
    clear_inputs();
    for (int unsigned r = 0; r < REQUESTS; r++) begin
      if (REQUEST[r].cycle == cycle) begin
        enq_valid   = 1'b1;
        enq_write   = 1'b1;
        enq_partial = 1'b1;
        enq_scrub   = REQUEST[r].scrub;
        enq_lc      = REQUEST[r].lc;
        enq_bank    = REQUEST[r].bank;
        enq_row     = REQUEST[r].row;
        enq_column  = REQUEST[r].column;
      end
    end
    for (int unsigned k = 0; k < SKIPS; k++) begin
      if (SKIP_CYCLE[k] == cycle) begin
        rmw_done_valid = 1'b1;
        rmw_done_entry = IDX_W'(SKIP_ENTRY[k]);
        rmw_done_skip  = 1'b1;
      end
    end
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      if (32'(fv.owed_done_q[e]) == fv.RETURN_DELAY) begin
        rmw_done_valid = 1'b1;
        rmw_done_entry = IDX_W'(e);
        rmw_done_skip  = 1'b0;
      end
      if (32'(fv.owed_free_q[e]) == fv.RETURN_DELAY) begin
        wbuf_free_valid = 1'b1;
        wbuf_free_entry = IDX_W'(e);
      end
    end
    if (enq_valid && !fv.enq_ready) begin
      $display("FAIL: tb_sched_resv_service (queue full at cycle %0d)", cycle);
      $fatal(1);
    end
  endtask

  // ---- Run -------------------------------------------------------------------------------
  // The reservation must end within S cycles of its start (Channel Scheduler
  // datasheet, section 8.4), that is the reserved entry issues its final
  // command by the cycle in which the reservation timer reads S.

  int unsigned finals;
  int unsigned longest_resv;
  int unsigned longest_wait;
  bit          verbose;

  initial begin
    rst_n        = 1'b0;
    finals       = 0;
    longest_resv = 0;
    longest_wait = 0;
    verbose      = $test$plusargs("verbose");
    drive(0);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 1; c <= RUN_CYCLES; c++) begin
      drive(c);
      #1;
      if (fv.col_final) begin
        finals++;
      end
      if (fv.resv_active && (32'(fv.resv_time_q) > longest_resv)) begin
        longest_resv = 32'(fv.resv_time_q);
      end
      for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
        if (32'(fv.entry_wait[e]) > longest_wait) begin
          longest_wait = 32'(fv.entry_wait[e]);
        end
      end
      if (verbose) begin
        $display(
            "cycle %0d: row %s bank %0d, col %s bank %0d, reservation %b time %0d, waits %0d %0d",
            c, fv.row_cmd.valid ? fv.row_cmd.op.name() : "-", fv.row_bank,
            fv.col_cmd.valid ? fv.col_cmd.op.name() : "-", fv.col_bank, fv.resv_active,
            fv.resv_time_q, fv.entry_wait[0], fv.entry_wait[1]);
      end
      @(negedge clk);
    end
    $display(
        "tb_sched_resv_service: %0d final commands, reservation timer %0d at most, S %0d, longest wait %0d, W %0d",
        finals, longest_resv, fv.SERVICE, longest_wait, fv.WAIT_BOUND);
    // two scrubs are skipped, the two RMWs issue their writes
    if ((finals != 2) || (fv.sh_held_q != '0)) begin
      $display("FAIL: tb_sched_resv_service (%0d of 2 final commands, entries held %b)", finals,
               fv.sh_held_q);
      $fatal(1);
    end
    if (longest_resv > fv.SERVICE) begin
      $display(
          "FAIL: tb_sched_resv_service (final command %0d cycles after the reservation start, S is %0d)",
          longest_resv, fv.SERVICE);
      $fatal(1);
    end
    $display("PASS: tb_sched_resv_service");
    $finish;
  end

endmodule
