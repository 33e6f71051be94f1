// ============================================================================
// stk_chan_rsp_fv.sv
// Formal harness: channel response buffer credits and delivery
// ============================================================================

module stk_chan_rsp_fv
  import stk_pkg::*;
#(
    parameter  int unsigned NUM_PORTS    = 4,
    parameter  int unsigned DEPTH        = 4,
    // Channel number carried in the line, and the takes come from the
    // crossbar rather than from the environment
    parameter  int unsigned NUM_CHANNELS = 1,
    parameter  int unsigned CHANNEL      = 0,
    parameter  bit          XBAR_TAKES   = 1'b0,
    localparam int unsigned PORT_IDX_W   = stk_clog2(NUM_PORTS),
    localparam int unsigned LINE_W       = stk_clog2(NUM_CHANNELS) + PORT_IDX_W + $clog2(DEPTH) + 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  issue_i,
    input  logic                  push_valid_i,
    input  logic [PORT_IDX_W-1:0] push_port_i,
    input  logic                  take_i,
    input  logic [PORT_IDX_W-1:0] take_port_i,
    output logic [ NUM_PORTS-1:0] avail_o,
    output logic                  rsp_valid_o,
    output logic [    LINE_W-1:0] rsp_o
);

  localparam stk_cfg_t CFG = stk_fv_pkg::fv_cfg(.num_ports(NUM_PORTS),
                                                .num_channels(NUM_CHANNELS),
                                                .queue_depth(4),
                                                .chan_rsp_depth(DEPTH),
                                                .rmw_depth(2));

  localparam int unsigned CHAN_IDX_W = stk_clog2(NUM_CHANNELS);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  // A port never holds more than DEPTH lines, so a sequence number modulo
  // 2 * DEPTH names every line of a port uniquely
  localparam int unsigned SEQ_W = $clog2(DEPTH) + 1;

  typedef logic [CHAN_IDX_W-1:0] chan_idx_t;
  typedef logic [PORT_IDX_W-1:0] port_idx_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SEQ_W-1:0] seq_t;

  // The line carries its channel, its destination port and its place in the
  // port's sequence instead of data. The buffer never looks at the line.
  typedef struct packed {
    chan_idx_t chan;
    port_idx_t port;
    seq_t      seq;
  } line_t;

  // ==========================================================================
  // Buffer
  // ==========================================================================

  line_t                 push_line;
  logic  [NUM_PORTS-1:0] avail;
  logic                  rsp_valid;
  line_t                 rsp;
  logic                  credit_return;
  logic                  empty;

  stk_chan_rsp #(
      .CFG  (CFG),
      .rsp_t(line_t)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_valid_i   (push_valid_i),
      .push_port_i    (push_port_i),
      .push_rsp_i     (push_line),
      .avail_o        (avail),
      .take_i         (take_i),
      .take_port_i    (take_port_i),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .credit_return_o(credit_return),
      .empty_o        (empty)
  );

  assign avail_o     = avail;
  assign rsp_valid_o = rsp_valid;
  assign rsp_o       = rsp;

  // ==========================================================================
  // Scheduler credits and the lines of each port
  // ==========================================================================

  count_t    credit_q;
  count_t    owed_q;
  count_t    held_q;
  count_t    port_held_q  [NUM_PORTS];
  seq_t      push_seq_q   [NUM_PORTS];
  seq_t      expect_seq_q [NUM_PORTS];
  logic      taken_q;
  port_idx_t taken_port_q;

  // Lines held for each port in the next cycle
  count_t port_held_next[NUM_PORTS];

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_held_next[p] = port_held_q[p]
                        + count_t'(push_valid_i && (push_port_i == port_idx_t'(p)))
                        - count_t'(take_i && (take_port_i == port_idx_t'(p)));
    end
  end

  assign push_line.chan = chan_idx_t'(CHANNEL);
  assign push_line.port = push_port_i;
  assign push_line.seq  = push_seq_q[push_port_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q     <= count_t'(DEPTH);
      owed_q       <= '0;
      held_q       <= '0;
      taken_q      <= 1'b0;
      taken_port_q <= '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        port_held_q[p]  <= '0;
        push_seq_q[p]   <= '0;
        expect_seq_q[p] <= '0;
      end
    end else begin
      credit_q     <= credit_q - count_t'(issue_i) + count_t'(credit_return);
      owed_q       <= owed_q + count_t'(issue_i) - count_t'(push_valid_i);
      held_q       <= held_q + count_t'(push_valid_i) - count_t'(take_i);
      taken_q      <= take_i;
      taken_port_q <= take_port_i;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        port_held_q[p] <= port_held_next[p];
      end
      if (push_valid_i) begin
        push_seq_q[push_port_i] <= push_seq_q[push_port_i] + 1'b1;
      end
      if (rsp_valid) begin
        expect_seq_q[taken_port_q] <= expect_seq_q[taken_port_q] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The scheduler issues a read only against a credit, and the read path
  // pushes each issued line once after any delay. Without the crossbar the
  // environment takes only a port that shows a line, with any
  // back-pressure. With the crossbar the same rule is a property.

  logic [1:0] env_legal;
  logic       take_legal;

  always_comb begin
    env_legal[0] = !issue_i || (credit_q != '0);
    env_legal[1] = !push_valid_i || (owed_q != '0);
    take_legal   = !take_i || (port_held_q[take_port_i] != '0);
  end

  // The take rule belongs to the environment only without the crossbar
  stk_fv_env #(
      .WIDTH($bits(env_legal) + 1)
  ) u_env (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .legal_i({XBAR_TAKES || take_legal, env_legal})
  );

  if (XBAR_TAKES) begin : g_xbar_take
    a_take_legal :
    assert property (@(posedge clk_i) !rst_ni || take_legal);
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // ---- Credits ----------------------------------------------------------------
  // Every line the scheduler may have in flight has a line of the buffer, so
  // a push always finds one free, and a credit comes back only for a line
  // that left.

  a_credit_range :
  assert property (@(posedge clk_i) !rst_ni || (32'(credit_q) <= DEPTH));
  a_credit_conserved :
  assert property (@(posedge clk_i) !rst_ni ||
                   (32'(credit_q) + 32'(owed_q) + 32'(held_q) + 32'(taken_q) == DEPTH));
  a_push_has_line :
  assert property (@(posedge clk_i) !rst_ni || !push_valid_i || (dut.free_q != '0));
  a_credit_per_line :
  assert property (@(posedge clk_i) !rst_ni || (credit_return == taken_q));

  // ---- Delivery -----------------------------------------------------------------
  // A taken line leaves in the next cycle. It belongs to the port taken and
  // is the oldest line of that port not yet delivered, so no line is lost,
  // repeated or sent to another port, and every port keeps push order.

  a_line_follows_take :
  assert property (@(posedge clk_i) !rst_ni || (rsp_valid == taken_q));
  a_own_port :
  assert property (@(posedge clk_i) !rst_ni || !rsp_valid ||
                   (rsp.port == taken_port_q && rsp.chan == chan_idx_t'(CHANNEL)));
  a_push_order :
  assert property (@(posedge clk_i) !rst_ni || !rsp_valid ||
                   (rsp.seq == expect_seq_q[taken_port_q]));
  a_empty :
  assert property (@(posedge clk_i) !rst_ni || (empty == (held_q == '0)));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    // a port shows a line exactly when one is held for it in the next cycle
    a_avail :
    assert property (@(posedge clk_i) !rst_ni || (avail[p] == (port_held_next[p] != '0)));
    a_port_count :
    assert property (@(posedge clk_i) !rst_ni || (dut.port_count_q[p] == port_held_q[p]));
    a_port_seq :
    assert property (@(posedge clk_i) !rst_ni ||
                     (push_seq_q[p] - expect_seq_q[p] == seq_t'(port_held_q[p])
                      + seq_t'(taken_q && taken_port_q == port_idx_t'(p))));
  end

  // ---- Strengthening invariants ---------------------------------------------------
  // Walk each port's list from its head. The k-th line of a list is in use,
  // holds the port's next sequence number plus k, and no two lists share a
  // line, so an induction step starts only from a well-formed buffer.

  localparam int unsigned IDX_W = stk_clog2(DEPTH);

  typedef logic [IDX_W-1:0] idx_t;

  idx_t   chain       [NUM_PORTS] [DEPTH];
  seq_t   head_seq    [NUM_PORTS];
  logic   chain_ok    [NUM_PORTS] [DEPTH];
  logic   distinct_ok;
  count_t held_sum;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      head_seq[p] = expect_seq_q[p] + seq_t'(taken_q && (taken_port_q == port_idx_t'(p)));
      chain[p][0] = dut.head_q[p];
      for (int unsigned k = 1; k < DEPTH; k++) begin
        chain[p][k] = dut.next_q[chain[p][k-1]];
      end
      for (int unsigned k = 0; k < DEPTH; k++) begin
        chain_ok[p][k] = (32'(port_held_q[p]) <= k) || ((32'(chain[p][k]) < DEPTH) && !dut.free_q[chain[p][k]]
            && (line_t'(dut.u_ram.g_flop.mem[chain[p][k]]) ==
             {chan_idx_t'(CHANNEL), port_idx_t'(p), head_seq[p] + seq_t'(k)}));
      end
    end
    held_sum = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      held_sum = held_sum + port_held_q[p];
    end
    distinct_ok = 1'b1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned k = 0; k < DEPTH; k++) begin
        for (int unsigned q = 0; q < NUM_PORTS; q++) begin
          for (int unsigned j = 0; j < DEPTH; j++) begin
            if ((p != q || k != j) && (32'(port_held_q[p]) > k) && (32'(port_held_q[q]) > j)
                && (chain[p][k] == chain[q][j])) begin
              distinct_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  h_used :
  assert property (@(posedge clk_i) !rst_ni || (dut.used_q == held_q));
  h_free_count :
  assert property (@(posedge clk_i) !rst_ni || (32'($countones(~dut.free_q)) == 32'(held_q)));
  h_held_sum :
  assert property (@(posedge clk_i) !rst_ni || (held_sum == held_q));
  h_distinct :
  assert property (@(posedge clk_i) !rst_ni || distinct_ok);
  h_rsp_valid :
  assert property (@(posedge clk_i) !rst_ni || (dut.rsp_valid_q == taken_q));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_list
    h_tail :
    assert property (@(posedge clk_i) !rst_ni || (port_held_q[p] == '0) ||
                     (dut.tail_q[p] == chain[p][IDX_W'(port_held_q[p]-1'b1)]));
    for (genvar k = 0; k < DEPTH; k++) begin : g_line
      h_line :
      assert property (@(posedge clk_i) !rst_ni || chain_ok[p][k]);
    end
  end

  // ---- Reachability -------------------------------------------------------------
  // The crossbar harness has its own cover points

  if (!XBAR_TAKES) begin : g_cover
    c_full :
    cover property (@(posedge clk_i) rst_ni && (held_q == count_t'(DEPTH)));
    c_full_one_port :
    cover property (@(posedge clk_i) rst_ni && (port_held_q[0] == count_t'(DEPTH)));
    c_push_and_take_one_port :
    cover property (@(posedge clk_i) rst_ni && push_valid_i && take_i && (push_port_i == take_port_i)
                    && (port_held_q[take_port_i] == count_t'(1)));
    c_wrap :
    cover property (@(posedge clk_i) rst_ni && rsp_valid && (rsp.seq == '1) && (taken_port_q == '1));
    c_no_credit :
    cover property (@(posedge clk_i) rst_ni && (credit_q == '0) && (held_q != count_t'(DEPTH)));
  end

endmodule
