// ============================================================================
// tb_rfm_chan_fv.sv
// Random simulation of the refresh-management channel harness
// ============================================================================

module tb_rfm_chan_fv #(
    parameter int unsigned NUM_BANKS = 2,
    parameter int unsigned ENTRIES   = 2,
    parameter int unsigned SERVICE   = 3
);

  import stk_pkg::*;
  import stk_rfm_pkg::*;

  localparam int unsigned BANK_W = stk_clog2(NUM_BANKS);
  localparam int unsigned ROWS = 4;
  localparam int unsigned MIN_EVENTS = 100;

  logic          clk;
  logic          rst_n;
  stk_rfm_regs_t free_regs;
  stk_rfm_obs_t  free_obs;
  stk_rfm_regs_t serve_regs;
  stk_rfm_obs_t  serve_obs;

  // ---- Harnesses -----------------------------------------------------------------
  // Free commands and register writes in one, and in the other a channel
  // that obeys the hold and serves the requests, with the progress bounds

  stk_rfm_chan_fv #(
      .NUM_BANKS(NUM_BANKS),
      .ENTRIES  (ENTRIES)
  ) fv_free (
      .clk_i (clk),
      .rst_ni(rst_n),
      .regs_i(free_regs),
      .obs_i (free_obs)
  );

  stk_rfm_chan_fv #(
      .NUM_BANKS(NUM_BANKS),
      .ENTRIES  (ENTRIES),
      .SERVE    (1'b1),
      .SERVICE  (SERVICE)
  ) fv_serve (
      .clk_i (clk),
      .rst_ni(rst_n),
      .regs_i(serve_regs),
      .obs_i (serve_obs)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---- Register values -------------------------------------------------------------
  // Small levels so that holds, requests and clears are frequent

  function automatic stk_rfm_regs_t random_regs(input logic enable, input logic [3:0] window_log2);
    stk_rfm_regs_t regs;
    int unsigned   imt;
    int unsigned   threshold;
    int unsigned   slack;
    imt                  = 1 + ($urandom % 4);
    threshold            = 1 + ($urandom % 5);
    slack                = $urandom % 3;
    regs                 = RFM_REGS_RESET;
    regs.enable          = enable;
    regs.raa_imt         = RAA_W'(imt);
    regs.raa_mmt         = RAA_W'(imt + ($urandom % 4));
    regs.raa_ref_dec     = RAA_W'($urandom % 3);
    regs.raa_rfm_dec     = RAA_W'(1 + ($urandom % 3));
    regs.threshold       = THRESHOLD_W'(threshold);
    regs.slack           = SLACK_W'(slack);
    regs.threshold_slack = PROG_W'(threshold + slack);
    regs.window_log2     = window_log2;
    regs.window_restart  = 1'b0;
    return regs;
  endfunction

  // ---- Commands ----------------------------------------------------------------------

  function automatic stk_rfm_obs_t command(input stk_row_op_e op, input int unsigned bank,
                                           input logic [ROW_W-1:0] row);
    stk_rfm_obs_t obs;
    obs                 = '0;
    obs.cmd.valid       = 1'b1;
    obs.cmd.op          = op;
    obs.cmd.bank        = BA_W'(bank);
    obs.cmd.addr        = CMD_ADDR_W'(row);
    obs.cmd.slot        = SLOT_W'($urandom);
    obs.tenant          = TENANT_W'($urandom);
    return obs;
  endfunction

  // Any command, with DRFMs that name the shown row half of the time
  function automatic stk_rfm_obs_t free_command();
    int unsigned        choice;
    int unsigned        bank;
    logic [ROW_W-1:0]   row;
    choice = $urandom % 100;
    bank   = $urandom % NUM_BANKS;
    row    = ROW_W'($urandom % ROWS);
    if (choice < 35) begin
      return command(ROW_ACT, bank, row);
    end else if (choice < 40) begin
      return command(ROW_REFAB, bank, row);
    end else if (choice < 48) begin
      return command(ROW_REFPB, bank, row);
    end else if (choice < 63) begin
      return command(ROW_RFM, bank, row);
    end else if (choice < 82) begin
      if (($urandom % 2) == 0) begin
        row = fv_free.req[bank].row;
      end
      return command(ROW_DRFM, bank, row);
    end else if (choice < 90) begin
      return command(stk_row_op_e'($urandom % 16), bank, row);
    end
    return '0;
  endfunction

  // The serving channel: a request is served before its age reaches
  // SERVICE, the oldest first, an ACT waits out the hold and three cycles
  // after the last ACT of its bank, and no mitigation is issued unasked.
  function automatic stk_rfm_obs_t serve_command();
    int          oldest;
    int unsigned oldest_age;
    int unsigned bank;
    oldest     = -1;
    oldest_age = 0;
    for (int b = 0; b < int'(NUM_BANKS); b++) begin
      if ((fv_serve.req[b].kind != RFM_REQ_NONE) &&
          ((oldest < 0) || (32'(fv_serve.age[b]) > oldest_age))) begin
        oldest     = b;
        oldest_age = 32'(fv_serve.age[b]);
      end
    end
    if ((oldest >= 0) && ((oldest_age + 2 >= SERVICE) || (($urandom % 100) < 30))) begin
      if (fv_serve.req[oldest].kind == RFM_REQ_RFM) begin
        return command(ROW_RFM, oldest, '0);
      end
      return command(ROW_DRFM, oldest, fv_serve.req[oldest].row);
    end
    bank = $urandom % NUM_BANKS;
    if ((($urandom % 100) < 70) && !fv_serve.hold_prev_q[bank] && !fv_serve.hold[bank] &&
        !fv_serve.act_prev_q[bank] && !fv_serve.act_prev2_q[bank]) begin
      return command(ROW_ACT, bank, ROW_W'($urandom % ROWS));
    end
    if (($urandom % 100) < 5) begin
      return command(ROW_REFPB, bank, '0);
    end
    if (($urandom % 100) < 3) begin
      return command(ROW_REFAB, bank, '0);
    end
    return '0;
  endfunction

  // ---- Stimulus ----------------------------------------------------------------------
  // Inputs change at the falling edge. The free harness takes writes of the
  // levels, ENABLE flips and TRACK_WINDOW writes with their restart. The
  // serving harness keeps its registers from one reset to the next.

  int unsigned seed;
  int unsigned cycles;
  int unsigned free_holds;
  int unsigned free_drfm_served;
  int unsigned free_restarts;
  int unsigned free_clears;
  int unsigned serve_holds;
  int unsigned serve_rfms;
  int unsigned serve_drfms;
  int unsigned serve_longest;

  task automatic drive(input int unsigned cycle);
    logic [3:0] window_log2;

    free_regs.window_restart = 1'b0;
    if (($urandom % 50) == 0) begin
      free_regs.enable = !free_regs.enable;
    end
    if (($urandom % 40) == 0) begin
      free_regs = random_regs(free_regs.enable, free_regs.window_log2);
    end
    if (!free_regs.enable && (($urandom % 8) == 0)) begin
      window_log2              = 4'($urandom % 4);
      free_regs.window_log2    = window_log2;
      free_regs.window_restart = 1'b1;
    end
    free_obs = (($urandom % 100) < 85) ? free_command() : '0;

    if ((cycle % 4000) == 0) begin
      serve_regs = random_regs(($urandom % 4) != 0, 4'($urandom % 4));
    end
    serve_obs = serve_command();
  endtask

  task automatic count_events();
    for (int b = 0; b < int'(NUM_BANKS); b++) begin
      free_holds += 32'(fv_free.hold[b]);
      serve_holds += 32'(fv_serve.hold[b]);
      free_drfm_served += 32'(fv_free.named[b] && (fv_free.req[b].kind == RFM_REQ_DRFM));
      free_clears += 32'(fv_free.clear[b] && !free_regs.window_restart && (fv_free.table_q[b] != '0));
      serve_rfms += 32'(fv_serve.named[b] && (fv_serve.req[b].kind == RFM_REQ_RFM));
      serve_drfms += 32'(fv_serve.named[b] && (fv_serve.req[b].kind == RFM_REQ_DRFM));
    end
    serve_longest = (32'(fv_serve.g_bank[0].hold_run_q) > serve_longest) ? 32'(fv_serve.g_bank[0].hold_run_q)
                  : serve_longest;
    serve_longest = (32'(fv_serve.g_bank[1].hold_run_q) > serve_longest) ? 32'(fv_serve.g_bank[1].hold_run_q)
                  : serve_longest;
    free_restarts += 32'(free_regs.window_restart);
  endtask

  task automatic reset_unit();
    rst_n = 1'b0;
    free_obs  = '0;
    serve_obs = '0;
    free_regs.window_restart = 1'b0;
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 40000;
    end
    void'($urandom(seed));
    free_regs        = random_regs(1'b1, 4'd2);
    serve_regs       = random_regs(1'b1, 4'd2);
    free_obs         = '0;
    serve_obs        = '0;
    free_holds       = 0;
    free_drfm_served = 0;
    free_restarts    = 0;
    free_clears      = 0;
    serve_holds      = 0;
    serve_rfms       = 0;
    serve_drfms      = 0;
    serve_longest    = 0;
    rst_n            = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 1; c <= cycles; c++) begin
      // a reset under traffic, and new serving registers, every 4000 cycles
      if ((c % 4000) == 0) begin
        reset_unit();
      end
      drive(c);
      #1;
      if (rst_n && fv_free.ready_q) begin
        count_events();
      end
      @(negedge clk);
    end
    $display("tb_rfm_chan_fv: %0d cycles, free: %0d held bank cycles, %0d DRFMs served, %0d clears, %0d restarts",
             cycles, free_holds, free_drfm_served, free_clears, free_restarts);
    $display("tb_rfm_chan_fv: serving: %0d held bank cycles, %0d RFMs, %0d DRFMs, longest hold %0d cycles",
             serve_holds, serve_rfms, serve_drfms, serve_longest);
    if ((free_holds < MIN_EVENTS) || (free_drfm_served < MIN_EVENTS) || (free_clears < MIN_EVENTS) ||
        (free_restarts < MIN_EVENTS) || (serve_holds < MIN_EVENTS) || (serve_rfms < MIN_EVENTS) ||
        (serve_drfms < MIN_EVENTS)) begin
      $display("FAIL: tb_rfm_chan_fv (too few events)");
      $fatal(1);
    end
    $display("PASS: tb_rfm_chan_fv");
    $finish;
  end

endmodule
