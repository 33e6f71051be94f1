// ============================================================================
// tb_xbar.sv
// Random test of the response crossbar matching
// ============================================================================

module tb_xbar #(
    parameter stk_pkg::stk_cfg_t CFG  = stk_pkg::STK_CFG_AXI,
    parameter string             NAME = "xbar"
);

  import stk_pkg::*;

  localparam int unsigned NUM_PORTS = CFG.num_ports;
  localparam int unsigned NUM_CHANNELS = CFG.num_channels;
  localparam int unsigned PORT_IDX_W = stk_clog2(NUM_PORTS);
  localparam int unsigned WAIT_LIMIT = NUM_CHANNELS * NUM_PORTS;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned PHASE = 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Only the test named on the command line runs and gets a clock
  bit selected;
  string test_name;


  always #5 if (selected) clk = ~clk;

  // ---- Device under test -----------------------------------------------------

  logic          [NUM_CHANNELS-1:0][ NUM_PORTS-1:0] avail;
  logic          [NUM_CHANNELS-1:0]                 take;
  logic          [NUM_CHANNELS-1:0][PORT_IDX_W-1:0] take_port;
  logic          [NUM_CHANNELS-1:0]                 chan_rsp_valid;
  stk_line_rsp_t [NUM_CHANNELS-1:0]                 chan_rsp;
  logic          [   NUM_PORTS-1:0]                 port_rsp_valid;
  stk_line_rsp_t [   NUM_PORTS-1:0]                 port_rsp;

  stk_xbar #(
      .CFG  (CFG),
      .rsp_t(stk_line_rsp_t)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .avail_i         (avail),
      .take_o          (take),
      .take_port_o     (take_port),
      .chan_rsp_valid_i(chan_rsp_valid),
      .chan_rsp_i      (chan_rsp),
      .port_rsp_valid_o(port_rsp_valid),
      .port_rsp_o      (port_rsp)
  );

  // ---- Model -----------------------------------------------------------------

  class xbar_model;
    stk_line_rsp_t queue      [NUM_CHANNELS] [NUM_PORTS] [$];
    int unsigned   wait_cycles[NUM_CHANNELS] [NUM_PORTS];
    bit            sent_valid [NUM_CHANNELS];
    stk_line_rsp_t sent       [NUM_CHANNELS];
    int unsigned   sent_port  [NUM_CHANNELS];
    int unsigned   errors;
    int unsigned   lines;
    int unsigned   max_wait;
    int unsigned   arrive_pct [NUM_CHANNELS] [NUM_PORTS];
    logic          [NUM_CHANNELS-1:0][NUM_PORTS-1:0] shown;

    function new();
      errors = 0;
      lines = 0;
      max_wait = 0;
      clear();
    endfunction

    function void clear();
      foreach (queue[c, p]) begin
        queue[c][p].delete();
        wait_cycles[c][p] = 0;
      end
      foreach (sent_valid[c]) sent_valid[c] = 1'b0;
      shown = '0;
    endfunction

    function void error(string what);
      errors++;
      if (errors <= 10) $display("ERROR %0t: %s", $time, what);
    endfunction

    function void new_phase(int unsigned kind);
      foreach (arrive_pct[c, p]) begin
        case (kind)
          0: arrive_pct[c][p] = 100;
          1: arrive_pct[c][p] = (p == 0) ? 100 : 0;
          2: arrive_pct[c][p] = (c == 0) ? 100 : 5;
          default: arrive_pct[c][p] = $urandom_range(60, 0);
        endcase
      end
    endfunction

    function stk_line_rsp_t random_line();
      stk_line_rsp_t line;
      line.slot = RSP_SLOT_W'($urandom());
      line.resp = stk_resp_e'($urandom_range(3, 0));
      for (int w = 0; w < DATA_W / 32; w++) line.data[w*32+:32] = $urandom();
      return line;
    endfunction
  endclass

  xbar_model model;

  task automatic drive_avail();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        avail[c][p] = (model.queue[c][p].size() != 0);
      end
    end
  endtask

  // One cycle: lines taken last cycle leave, this cycle's registered takes
  // are checked against the matching rules, and the next-cycle availability
  // after the takes and arrivals is shown
  task automatic step(bit arrivals);
    logic [NUM_PORTS-1:0] served;

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      chan_rsp_valid[c] = model.sent_valid[c];
      chan_rsp[c] = model.sent_valid[c] ? model.sent[c] : model.random_line();
    end
    #1;

    // Ports receive what was taken for them last cycle
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit expected = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (model.sent_valid[c] && model.sent_port[c] == p) begin
          expected = 1'b1;
          if (port_rsp[p] !== model.sent[c]) model.error($sformatf("port %0d got other line", p));
        end
      end
      if (port_rsp_valid[p] != expected) begin
        model.error($sformatf("port %0d valid %0b, expected %0b", p, port_rsp_valid[p], expected));
      end
    end

    // Waiting lines
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (model.queue[c][p].size() == 0 || (take[c] && take_port[c] == p)) begin
          model.wait_cycles[c][p] = 0;
        end else begin
          model.wait_cycles[c][p]++;
          if (model.wait_cycles[c][p] > model.max_wait) model.max_wait = model.wait_cycles[c][p];
          if (model.wait_cycles[c][p] == WAIT_LIMIT + 1) begin
            model.error($sformatf("channel %0d port %0d waited over %0d cycles", c, p, WAIT_LIMIT));
          end
        end
      end
    end

    // Matching rules, applied to the takes made from last cycle's view
    served = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      model.sent_valid[c] = take[c];
      if (take[c]) begin
        int unsigned p = take_port[c];
        if (p >= NUM_PORTS || model.queue[c][p].size() == 0) begin
          model.error($sformatf("channel %0d took port %0d with nothing held", c, p));
          model.sent_valid[c] = 1'b0;
        end else begin
          if (served[p]) model.error($sformatf("port %0d served twice", p));
          served[p] = 1'b1;
          model.sent[c] = model.queue[c][p].pop_front();
          model.sent_port[c] = p;
          model.lines++;
        end
      end
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (!take[c] && (model.shown[c] & ~served) != '0) begin
        model.error($sformatf("channel %0d idle while a port it holds lines for is free", c));
      end
    end

    // Arrivals, then the view for the next matching
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (arrivals && model.queue[c][p].size() < 8 && $urandom_range(
                99, 0
            ) < model.arrive_pct[c][p]) begin
          model.queue[c][p].push_back(model.random_line());
        end
      end
    end
    drive_avail();
    model.shown = avail;
    @(negedge clk);
  endtask

  // ---- Sequence --------------------------------------------------------------

  task automatic run();
    int unsigned seed;
    bit drained;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new();
    avail = '0;
    chan_rsp_valid = '0;
    chan_rsp = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int phase = 0; phase * PHASE < CYCLES; phase++) begin
      model.new_phase(phase % 5);
      for (int k = 0; k < PHASE; k++) step(1'b1);
      if (phase == 7) begin
        // Reset under traffic
        rst_n = 1'b0;
        avail = '0;
        chan_rsp_valid = '0;
        @(negedge clk);
        if (take != '0 || port_rsp_valid != '0) model.error("crossbar active in reset");
        model.clear();
        rst_n = 1'b1;
      end
    end
    for (int k = 0; k < 200; k++) step(1'b0);
    drained = 1'b1;
    foreach (model.queue[c, p]) if (model.queue[c][p].size() != 0) drained = 1'b0;
    if (!drained) model.error("lines left after drain");
    if (model.lines < CYCLES) model.error($sformatf("only %0d lines moved", model.lines));

    $display("%s: seed %0d, %0d lines, longest wait %0d cycles (limit %0d), %0d errors", NAME,
             seed, model.lines, model.max_wait, WAIT_LIMIT, model.errors);
    if (model.errors != 0) begin
      $display("FAIL %s", NAME);
      $fatal(1);
    end
    $display("PASS %s", NAME);
    $finish;
  endtask

  initial begin
    selected = $value$plusargs("test=%s", test_name) && (test_name == NAME);
    if (selected) run();
  end

endmodule
