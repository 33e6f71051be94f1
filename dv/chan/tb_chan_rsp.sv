// ============================================================================
// tb_chan_rsp.sv
// Random test of the channel response buffer
// ============================================================================

module tb_chan_rsp;

  import stk_pkg::*;

  localparam stk_cfg_t CFG = STK_CFG_AXI;
  localparam int unsigned NUM_PORTS = CFG.num_ports;
  localparam int unsigned DEPTH = CFG.chan_rsp_depth;
  localparam int unsigned PORT_IDX_W = stk_clog2(NUM_PORTS);
  localparam int unsigned CYCLES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Only the test named on the command line runs and gets a clock
  bit selected;

  string test_name;


  always #5 if (selected) clk = ~clk;

  // ---- Device under test -----------------------------------------------------

  logic                           push_valid;
  logic          [PORT_IDX_W-1:0] push_port;
  stk_line_rsp_t                  push_rsp;
  logic          [ NUM_PORTS-1:0] avail;
  logic                           take;
  logic          [PORT_IDX_W-1:0] take_port;
  logic                           rsp_valid;
  stk_line_rsp_t                  rsp;
  logic                           credit_return;
  logic                           empty;

  stk_chan_rsp #(
      .CFG  (CFG),
      .rsp_t(stk_line_rsp_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .push_valid_i   (push_valid),
      .push_port_i    (push_port),
      .push_rsp_i     (push_rsp),
      .avail_o        (avail),
      .take_i         (take),
      .take_port_i    (take_port),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .credit_return_o(credit_return),
      .empty_o        (empty)
  );

  // A port shows a line for the next cycle, so takes follow last cycle's view
  logic [NUM_PORTS-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= avail;
    end
  end

  // ---- Reference model -------------------------------------------------------

  // Buffer lines are modelled too, because the datasheet takes the lowest
  // free line at each push. The line written is seen on the RAM's write port.
  class rsp_model;
    stk_line_rsp_t queue       [NUM_PORTS] [$];
    stk_line_rsp_t taken       [        $];
    int unsigned   line_of     [NUM_PORTS] [$];
    bit            line_free   [    DEPTH];
    int unsigned   lowest_free;
    int unsigned   credits;
    int unsigned   errors;
    int unsigned   lines_in;
    int unsigned   lines_out;

    function new();
      errors = 0;
      lines_in = 0;
      lines_out = 0;
      clear();
    endfunction

    function void clear();
      for (int p = 0; p < NUM_PORTS; p++) begin
        queue[p].delete();
        line_of[p].delete();
      end
      foreach (line_free[i]) line_free[i] = 1'b1;
      lowest_free = 0;
      taken.delete();
      credits = DEPTH;
    endfunction

    function int unsigned held();
      int unsigned total = 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        total += queue[p].size();
      end
      return total;
    endfunction

    function void error(string what);
      errors++;
      if (errors <= 10) $display("ERROR %0t: %s", $time, what);
    endfunction

    // Lowest free line before this cycle's push and take
    function void find_free();
      lowest_free = DEPTH;
      for (int i = DEPTH - 1; i >= 0; i--) begin
        if (line_free[i]) lowest_free = i;
      end
    endfunction

    function void push(int unsigned port, stk_line_rsp_t line);
      queue[port].push_back(line);
      line_of[port].push_back(lowest_free);
      line_free[lowest_free] = 1'b0;
      credits--;
      lines_in++;
    endfunction

    // A line freed by a take can be taken again from the next cycle
    function void take(int unsigned port);
      taken.push_back(queue[port].pop_front());
      line_free[line_of[port].pop_front()] = 1'b1;
    endfunction

    function void check_write(logic push_seen, logic write_seen, int unsigned line_seen);
      if (write_seen != push_seen) begin
        error($sformatf("buffer write %0b for push %0b", write_seen, push_seen));
      end else if (push_seen && line_seen != lowest_free) begin
        error($sformatf("push wrote line %0d, lowest free line is %0d", line_seen, lowest_free));
      end
    endfunction

    // Outputs seen after the clock edge that followed the inputs
    function void check(logic [NUM_PORTS-1:0] avail_seen, logic valid_seen,
                        stk_line_rsp_t line_seen, logic credit_seen, logic empty_seen);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (avail_seen[p] != (queue[p].size() != 0)) begin
          error($sformatf("port %0d avail %0b, model holds %0d", p, avail_seen[p], queue[p].size()
                ));
        end
      end
      if (empty_seen != (held() == 0)) begin
        error($sformatf("empty %0b, model holds %0d", empty_seen, held()));
      end
      if (taken.size() != 0) begin
        stk_line_rsp_t expected = taken.pop_front();
        lines_out++;
        if (!valid_seen) begin
          error("taken line not returned");
        end else if (line_seen !== expected) begin
          error($sformatf(
                "line mismatch slot %0d resp %0d, expected slot %0d resp %0d",
                line_seen.slot,
                line_seen.resp,
                expected.slot,
                expected.resp
                ));
        end
        if (!credit_seen) error("no credit for a taken line");
      end else begin
        if (valid_seen) error("line returned without a take");
        if (credit_seen) error("credit without a take");
      end
      if (taken.size() != 0) error("model holds more than one taken line");
    endfunction
  endclass

  // ---- Stimulus --------------------------------------------------------------

  class rsp_driver;
    int unsigned push_percent;
    int unsigned take_percent;
    int unsigned port_weight  [NUM_PORTS];

    function void new_phase();
      push_percent = $urandom_range(100, 10);
      take_percent = $urandom_range(100, 5);
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_weight[p] = $urandom_range(8, 0);
      end
      if (port_weight.sum() == 0) port_weight[0] = 1;
    endfunction

    function int unsigned pick_port();
      int unsigned draw = $urandom_range(port_weight.sum() - 1, 0);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (draw < port_weight[p]) return p;
        draw -= port_weight[p];
      end
      return 0;
    endfunction

    function stk_line_rsp_t random_line();
      stk_line_rsp_t line;
      line.slot = RSP_SLOT_W'($urandom());
      line.resp = stk_resp_e'($urandom_range(3, 0));
      for (int w = 0; w < DATA_W / 32; w++) begin
        line.data[w*32+:32] = $urandom();
      end
      return line;
    endfunction
  endclass

  rsp_model  model;
  rsp_driver driver;

  task automatic idle_inputs();
    push_valid = 1'b0;
    push_port  = '0;
    push_rsp   = '0;
    take       = 1'b0;
    take_port  = '0;
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    model.clear();
  endtask

  task automatic run();
    int unsigned   seed;
    int unsigned   resets;
    int unsigned   reset_at;
    int unsigned   port;
    int unsigned   port_pushed;
    int unsigned   first;
    stk_line_rsp_t line;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    model = new();
    driver = new();
    resets = 0;
    reset_at = $urandom_range(CYCLES - 1000, 1000);

    apply_reset(3);
    driver.new_phase();

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle == reset_at) begin
        // Reset under traffic, then traffic in the first cycle after it
        apply_reset($urandom_range(3, 1));
        resets++;
        if (avail != '0 || !empty || rsp_valid) model.error("state left after reset");
      end
      if (cycle % 500 == 0) driver.new_phase();

      idle_inputs();
      model.find_free();
      if (model.credits != 0 && $urandom_range(99, 0) < driver.push_percent) begin
        port_pushed = driver.pick_port();
        line = driver.random_line();
        push_valid = 1'b1;
        push_port = PORT_IDX_W'(port_pushed);
        push_rsp = line;
      end
      if (held_q != '0 && $urandom_range(99, 0) < driver.take_percent) begin
        first = $urandom_range(NUM_PORTS - 1, 0);
        for (int k = 0; k < NUM_PORTS; k++) begin
          port = (first + k) % NUM_PORTS;
          if (held_q[port] && !take) begin
            take      = 1'b1;
            take_port = PORT_IDX_W'(port);
            model.take(port);
          end
        end
      end

      #1;
      model.check_write(push_valid, dut.u_ram.wr_en_i, int'(dut.u_ram.wr_addr_i));
      if (push_valid) model.push(port_pushed, push_rsp);
      @(negedge clk);
      if (credit_return) model.credits++;
      if (model.credits > DEPTH) model.error("credits above depth");
      model.check(held_q, rsp_valid, rsp, credit_return, empty);
    end

    if (resets == 0) model.error("no reset was applied");
    if (model.lines_out < CYCLES / 4) model.error("too few lines moved");
    $display("tb_chan_rsp: seed %0d, %0d lines in, %0d lines out, %0d errors", seed,
             model.lines_in, model.lines_out, model.errors);
    if (model.errors != 0) begin
      $display("FAIL tb_chan_rsp");
      $fatal(1);
    end
    $display("PASS tb_chan_rsp");
    $finish;
  endtask

  initial begin
    selected = $value$plusargs("test=%s", test_name) && (test_name == "rsp");
    if (selected) run();
  end

endmodule
