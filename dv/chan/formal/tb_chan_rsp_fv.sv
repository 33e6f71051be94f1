// ============================================================================
// tb_chan_rsp_fv.sv
// Random simulation of the response buffer and crossbar harnesses
// ============================================================================

module tb_chan_rsp_fv #(
    parameter int unsigned NUM_PORTS    = 4,
    parameter int unsigned NUM_CHANNELS = 2,
    parameter int unsigned DEPTH        = 4
);

  localparam int unsigned PORT_IDX_W = stk_pkg::stk_clog2(NUM_PORTS);
  localparam int unsigned MIN_LINES = 2000;

  logic                                    clk;
  logic                                    rst_n;
  logic                                    issue;
  logic                                    push_valid;
  logic [  PORT_IDX_W-1:0]                 push_port;
  logic                                    take;
  logic [  PORT_IDX_W-1:0]                 take_port;
  logic [   NUM_PORTS-1:0]                 avail;
  logic                                    rsp_valid;
  logic [NUM_CHANNELS-1:0]                 xbar_issue;
  logic [NUM_CHANNELS-1:0]                 xbar_push_valid;
  logic [NUM_CHANNELS-1:0][PORT_IDX_W-1:0] xbar_push_port;

  // ---- Harnesses -----------------------------------------------------------------
  // The buffer alone, with takes from the testbench, and the crossbar over
  // NUM_CHANNELS buffers

  stk_chan_rsp_fv #(
      .NUM_PORTS(NUM_PORTS),
      .DEPTH    (DEPTH)
  ) fv_rsp (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .issue_i     (issue),
      .push_valid_i(push_valid),
      .push_port_i (push_port),
      .take_i      (take),
      .take_port_i (take_port),
      .avail_o     (avail),
      .rsp_valid_o (rsp_valid),
      .rsp_o       ()
  );

  stk_xbar_fv #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .DEPTH       (DEPTH)
  ) fv_xbar (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .issue_i     (xbar_issue),
      .push_valid_i(xbar_push_valid),
      .push_port_i (xbar_push_port)
  );

  logic [NUM_CHANNELS-1:0] xbar_credit;
  logic [NUM_CHANNELS-1:0] xbar_owed;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan_state
    assign xbar_credit[c] = (fv_xbar.g_chan[c].u_chan.credit_q != '0);
    assign xbar_owed[c]   = (fv_xbar.g_chan[c].u_chan.owed_q != '0);
  end

  // A port shows a line for the next cycle, so takes follow last cycle's view
  logic [NUM_PORTS-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= avail;
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---- Stimulus ------------------------------------------------------------------
  // Inputs change at the falling edge and follow the harness rules: a read
  // issues only against a credit, a line is pushed only for an issued read,
  // and a take names a port that holds a line.

  int unsigned seed;
  int unsigned cycles;
  int unsigned rate;
  int unsigned take_rate;
  int unsigned port_bias;
  int unsigned rsp_lines;
  int unsigned xbar_lines;

  function automatic logic [PORT_IDX_W-1:0] pick_port();
    // half of the lines go to port 0 in the biased phases
    if (($urandom % 100) < port_bias) begin
      return '0;
    end
    return PORT_IDX_W'($urandom % NUM_PORTS);
  endfunction

  task automatic drive();
    int unsigned shown;
    int unsigned choice;

    issue      = (fv_rsp.credit_q != '0) && (($urandom % 100) < rate);
    push_valid = (fv_rsp.owed_q != '0) && (($urandom % 100) < rate);
    push_port  = pick_port();

    take       = 1'b0;
    take_port  = '0;
    shown      = 32'($countones(held_q));
    if (shown != 0 && (($urandom % 100) < take_rate)) begin
      choice = $urandom % shown;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (held_q[p]) begin
          if (choice == 0) begin
            take      = 1'b1;
            take_port = PORT_IDX_W'(p);
          end
          choice--;
        end
      end
    end

    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      xbar_issue[c]      = xbar_credit[c] && (($urandom % 100) < rate);
      xbar_push_valid[c] = xbar_owed[c] && (($urandom % 100) < rate);
      xbar_push_port[c]  = pick_port();
    end
  endtask

  task automatic clear_inputs();
    issue           = 1'b0;
    push_valid      = 1'b0;
    push_port       = '0;
    take            = 1'b0;
    take_port       = '0;
    xbar_issue      = '0;
    xbar_push_valid = '0;
    xbar_push_port  = '0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 40000;
    end
    void'($urandom(seed));
    rst_n = 1'b0;
    clear_inputs();
    rsp_lines  = 0;
    xbar_lines = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned c = 0; c < cycles; c++) begin
      // phases of full and light load, slow takes and one busy port
      if ((c % 1000) == 0) begin
        rate      = (($urandom % 3) == 0) ? 30 : 95;
        take_rate = (($urandom % 3) == 0) ? 20 : 90;
        port_bias = (($urandom % 3) == 0) ? 50 : 0;
      end
      // a reset under traffic halfway
      if (c == cycles / 2) begin
        rst_n = 1'b0;
        clear_inputs();
        @(negedge clk);
        rst_n = 1'b1;
      end
      drive();
      @(posedge clk);
      #1;
      if (rsp_valid) begin
        rsp_lines++;
      end
      xbar_lines += 32'($countones(fv_xbar.port_rsp_valid));
      @(negedge clk);
    end
    $display(
        "tb_chan_rsp_fv: %0d ports, %0d lines, %0d cycles, %0d lines from the buffer, %0d through the crossbar",
        NUM_PORTS, DEPTH, cycles, rsp_lines, xbar_lines);
    if (rsp_lines < MIN_LINES || xbar_lines < MIN_LINES) begin
      $display("FAIL: tb_chan_rsp_fv (too few lines)");
      $fatal(1);
    end
    $display("PASS: tb_chan_rsp_fv");
    $finish;
  end

endmodule
