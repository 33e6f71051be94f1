// ============================================================================
// stk_init_tb.sv
// Directed training handshake and mode-register sequence test
// ============================================================================

module stk_init_tb
  import stk_pkg::*;
(
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  localparam int DEPTH = STK_CFG_AXI.init_table_depth;

  typedef enum int {
    PHY_DONE  = 0,
    PHY_ERROR = 1,
    PHY_BOTH  = 2,
    PHY_NONE  = 3
  } phy_answer_e;

  logic                   rst_n;
  logic                   start;
  stk_init_entry_t        table_entries[DEPTH];
  logic            [ 5:0] len;
  logic            [31:0] timeout;
  logic                   phy_req;
  logic                   phy_done;
  logic                   phy_error;
  logic                   mrs_ready;
  stk_row_cmd_t           cmd;
  logic                   busy;
  logic                   done;
  logic                   fail;

  stk_init #(
      .CFG(STK_CFG_AXI)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .start_i         (start),
      .table_i         (table_entries),
      .len_i           (len),
      .train_timeout_i (timeout),
      .phy_init_req_o  (phy_req),
      .phy_init_done_i (phy_done),
      .phy_init_error_i(phy_error),
      .mrs_ready_i     (mrs_ready),
      .cmd_o           (cmd),
      .busy_o          (busy),
      .done_o          (done),
      .fail_o          (fail)
  );

  int errors;

  // ---- One init run ------------------------------------------------------------
  // Start is pulsed in cycle 0, so the request is expected from cycle 1. The
  // PHY answers in cycle 1 + answer_delay. Entry i sends its MRS and the next
  // one follows 1 + WAIT cycles later, each in the first cycle from then on
  // in which the channels allow an MRS. They do not before held_until, as
  // after a commit made before init, and with stall set they withhold it in
  // one cycle of four at random. Extra start pulses are sent while busy and
  // after the end, and must change nothing.

  localparam int MAX_CYCLES = 4096;

  task automatic run(string scenario, int entries, int wait_max, int answer_delay,
                     phy_answer_e answer, int train_timeout, int held_until = 0,
                     bit stall = 0);
    bit ready[MAX_CYCLES];
    int waits[DEPTH];
    int mrs_cycle[DEPTH];
    int req_last;
    int end_cycle;
    bit passes;
    int mrs_seen;

    rst_n     = 0;
    start     = 0;
    phy_done  = 0;
    phy_error = 0;
    len       = 6'(entries);
    timeout   = 32'(train_timeout);
    for (int i = 0; i < DEPTH; i++) begin
      waits[i]                     = $urandom_range(wait_max, 0);
      table_entries[i].mr_addr     = 8'($urandom_range(255, 0));
      table_entries[i].mr_data     = 8'($urandom_range(255, 0));
      table_entries[i].wait_cycles = 16'(waits[i]);
    end
    for (int c = 0; c < MAX_CYCLES; c++) begin
      ready[c] = (c >= held_until) && !(stall && $urandom_range(3, 0) == 0);
    end
    mrs_ready = 0;
    repeat (2) @(negedge clk_i);
    rst_n  = 1;

    // Expected timeline
    passes = (answer == PHY_DONE) && (train_timeout == 0 || answer_delay < train_timeout);
    if (answer == PHY_NONE || (train_timeout != 0 && answer_delay >= train_timeout)) begin
      req_last  = train_timeout;
      end_cycle = train_timeout + 1;
    end else begin
      req_last  = 1 + answer_delay;
      end_cycle = 2 + answer_delay;
    end
    if (passes) begin
      for (int i = 0; i < entries; i++) begin
        while (!ready[end_cycle]) end_cycle++;
        mrs_cycle[i] = end_cycle;
        end_cycle += 1 + waits[i];
      end
    end

    mrs_seen = 0;
    for (int cycle = 0; cycle < end_cycle + 20; cycle++) begin
      bit want_req;
      bit want_mrs;
      bit want_busy;
      int index;

      start     = (cycle == 0) || ($urandom_range(7, 0) == 0);
      mrs_ready = ready[cycle];
      #1;
      phy_done  = (cycle == 1 + answer_delay) && (answer == PHY_DONE || answer == PHY_BOTH);
      phy_error = (cycle == 1 + answer_delay) && (answer == PHY_ERROR || answer == PHY_BOTH);

      want_req  = (cycle >= 1) && (cycle <= req_last);
      want_busy = (cycle >= 1) && (cycle < end_cycle);
      want_mrs  = 0;
      index     = 0;
      if (passes) begin
        for (int i = 0; i < entries; i++) begin
          if (mrs_cycle[i] == cycle) begin
            want_mrs = 1;
            index    = i;
          end
        end
      end

      if (phy_req !== want_req || cmd.valid !== want_mrs || busy !== want_busy ||
          done !== (passes && cycle >= end_cycle) || fail !== (!passes && cycle >= end_cycle)) begin
        errors++;
        if (errors <= 10)
          $display(
              "ERROR: stk_init %s cycle %0d: req %0b/%0b mrs %0b/%0b busy %0b/%0b done %0b fail %0b",
              scenario,
              cycle,
              phy_req,
              want_req,
              cmd.valid,
              want_mrs,
              busy,
              want_busy,
              done,
              fail
          );
      end
      if (want_mrs && cmd.valid) begin
        mrs_seen++;
        if (cmd.op != ROW_MRS || cmd.slot != '0 ||
            cmd.addr != {table_entries[index].mr_addr, table_entries[index].mr_data}) begin
          errors++;
          $display("ERROR: stk_init %s: MRS %0d carries the wrong opcode, slot or payload",
                   scenario, index);
        end
      end
      @(negedge clk_i);
    end
    start     = 0;
    phy_done  = 0;
    phy_error = 0;
    if (passes && mrs_seen != entries) begin
      errors++;
      $display("ERROR: stk_init %s: %0d MRS seen, %0d expected", scenario, mrs_seen, entries);
    end
  endtask

  // ---- Scenarios ---------------------------------------------------------------

  initial begin
    errors = 0;
    done_o = 0;
    rst_n  = 0;
    start  = 0;
    run("table", 6, 20, 5, PHY_DONE, 0);
    run("full table", DEPTH, 3, 0, PHY_DONE, 50);
    run("empty table", 0, 0, 3, PHY_DONE, 0);
    run("training error", 4, 5, 4, PHY_ERROR, 100);
    run("error with done", 4, 5, 2, PHY_BOTH, 0);
    run("time-out", 4, 5, 0, PHY_NONE, 6);
    run("done in last cycle", 3, 5, 5, PHY_DONE, 6);
    run("done one cycle late", 3, 5, 6, PHY_DONE, 6);
    run("MRS held past training", 5, 6, 3, PHY_DONE, 0, 300);
    run("MRS held at random", 8, 4, 2, PHY_DONE, 0, 40, 1);
    run("MRS held, no wait", 6, 0, 1, PHY_DONE, 0, 20, 1);
    $display("stk_init: %0d errors", errors);
    errors_o = errors;
    done_o   = 1;
  end

endmodule
