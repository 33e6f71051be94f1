// ============================================================================
// stk_xbar_fv.sv
// Formal harness: response buffers and crossbar to the ports
// ============================================================================

module stk_xbar_fv
  import stk_pkg::*;
#(
    parameter  int unsigned NUM_PORTS    = 4,
    parameter  int unsigned NUM_CHANNELS = 2,
    parameter  int unsigned DEPTH        = 3,
    localparam int unsigned PORT_IDX_W   = stk_clog2(NUM_PORTS)
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic [NUM_CHANNELS-1:0]                 issue_i,
    input logic [NUM_CHANNELS-1:0]                 push_valid_i,
    input logic [NUM_CHANNELS-1:0][PORT_IDX_W-1:0] push_port_i
);

  localparam stk_cfg_t CFG = stk_fv_pkg::fv_cfg(.num_ports(NUM_PORTS),
                                                .num_channels(NUM_CHANNELS),
                                                .queue_depth(4),
                                                .chan_rsp_depth(DEPTH),
                                                .rmw_depth(2));

  localparam int unsigned CHAN_IDX_W = stk_clog2(NUM_CHANNELS);
  localparam int unsigned SEQ_W = $clog2(DEPTH) + 1;
  // Datasheet bound on the cycles a waiting line goes without a take
  localparam int unsigned WAIT_LIMIT = NUM_CHANNELS * NUM_PORTS;
  localparam int unsigned WAIT_W = $clog2(WAIT_LIMIT + 2);

  typedef logic [CHAN_IDX_W-1:0] chan_idx_t;
  typedef logic [PORT_IDX_W-1:0] port_idx_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [WAIT_W-1:0] wait_t;

  // Same layout as the line of stk_chan_rsp_fv
  typedef struct packed {
    chan_idx_t chan;
    port_idx_t port;
    seq_t      seq;
  } line_t;

  // ==========================================================================
  // Channel response buffers and crossbar
  // ==========================================================================

  logic  [NUM_CHANNELS-1:0][ NUM_PORTS-1:0] avail;
  logic  [NUM_CHANNELS-1:0]                 take;
  logic  [NUM_CHANNELS-1:0][PORT_IDX_W-1:0] take_port;
  logic  [NUM_CHANNELS-1:0]                 chan_rsp_valid;
  line_t [NUM_CHANNELS-1:0]                 chan_rsp;
  logic  [   NUM_PORTS-1:0]                 port_rsp_valid;
  line_t [   NUM_PORTS-1:0]                 port_rsp;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    stk_chan_rsp_fv #(
        .NUM_PORTS   (NUM_PORTS),
        .DEPTH       (DEPTH),
        .NUM_CHANNELS(NUM_CHANNELS),
        .CHANNEL     (c),
        .XBAR_TAKES  (1'b1)
    ) u_chan (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .issue_i     (issue_i[c]),
        .push_valid_i(push_valid_i[c]),
        .push_port_i (push_port_i[c]),
        .take_i      (take[c]),
        .take_port_i (take_port[c]),
        .avail_o     (avail[c]),
        .rsp_valid_o (chan_rsp_valid[c]),
        .rsp_o       (chan_rsp[c])
    );
  end

  stk_xbar #(
      .CFG  (CFG),
      .rsp_t(line_t)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .avail_i         (avail),
      .take_o          (take),
      .take_port_o     (take_port),
      .chan_rsp_valid_i(chan_rsp_valid),
      .chan_rsp_i      (chan_rsp),
      .port_rsp_valid_o(port_rsp_valid),
      .port_rsp_o      (port_rsp)
  );

  // ==========================================================================
  // Lines at the ports
  // ==========================================================================

  logic      [NUM_CHANNELS-1:0] taken_q;
  port_idx_t                    taken_port_q[NUM_CHANNELS];
  seq_t                         port_seq_q  [NUM_CHANNELS] [NUM_PORTS];
  wait_t                        wait_q      [NUM_CHANNELS] [NUM_PORTS];
  logic      [NUM_CHANNELS-1:0] source      [   NUM_PORTS];

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        source[p][c] = taken_q[c] && (taken_port_q[c] == port_idx_t'(p));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        taken_port_q[c] <= '0;
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          port_seq_q[c][p] <= '0;
          wait_q[c][p]     <= '0;
        end
      end
    end else begin
      taken_q <= take;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        taken_port_q[c] <= take_port[c];
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          if (port_rsp_valid[p] && (port_rsp[p].chan == chan_idx_t'(c))) begin
            port_seq_q[c][p] <= port_seq_q[c][p] + 1'b1;
          end
          if (!avail[c][p] || (dut.match_take[c] && (dut.match_port[c] == port_idx_t'(p)))) begin
            wait_q[c][p] <= '0;
          end else if (wait_q[c][p] != '1) begin
            wait_q[c][p] <= wait_q[c][p] + 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Each channel harness checks that a channel sends its lines in push order
  // to the port it took and that a take finds a line. Here every line a
  // channel sends must reach that port alone in the next cycle, and the
  // lines of one channel must reach a port in push order. The wait count
  // follows the matching, which sees next-cycle availability and is taken
  // one cycle later.

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_port_valid :
    assert property (@(posedge clk_i) !rst_ni || (port_rsp_valid[p] == (source[p] != '0)));
    a_one_source :
    assert property (@(posedge clk_i) !rst_ni || ((source[p] & (source[p] - 1'b1)) == '0));
    a_own_port :
    assert property (@(posedge clk_i) !rst_ni || !port_rsp_valid[p] ||
                     (port_rsp[p].port == port_idx_t'(p)));
    a_port_order :
    assert property (@(posedge clk_i) !rst_ni || !port_rsp_valid[p] ||
                     (port_rsp[p].seq == port_seq_q[port_rsp[p].chan][p]));
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
      a_routed_line :
      assert property (@(posedge clk_i) !rst_ni || !source[p][c] || (port_rsp[p] == chan_rsp[c]));
      a_bounded_wait :
      assert property (@(posedge clk_i) !rst_ni || (32'(wait_q[c][p]) <= WAIT_LIMIT));
    end
  end

  // ---- Strengthening invariants ---------------------------------------------------
  // The crossbar's route registers follow the takes. The port sequence of
  // each channel equals the channel's own count of lines sent. A waiting
  // line's count plus the turns until its channel is first, plus a full
  // round for every port ahead of it in the channel's pointer order, never
  // exceeds one round of every port.

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_inv_chan
    h_route_valid :
    assert property (@(posedge clk_i) !rst_ni || (dut.route_valid_q[c] == taken_q[c]));
    h_route_port :
    assert property (@(posedge clk_i) !rst_ni || (dut.route_port_q[c] == taken_port_q[c]));
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      logic [31:0] turns_to_first;
      logic [31:0] ports_ahead;

      assign turns_to_first = (32'(c) + NUM_CHANNELS - 32'(dut.first_q)) % NUM_CHANNELS;
      assign ports_ahead    = (32'(p) + NUM_PORTS - 32'(dut.pointer_q[c])) % NUM_PORTS;

      h_port_seq :
      assert property (@(posedge clk_i) !rst_ni ||
                       (port_seq_q[c][p] == g_chan[c].u_chan.expect_seq_q[p]));
      h_wait :
      assert property (@(posedge clk_i) !rst_ni || !avail[c][p] ||
                       (32'(wait_q[c][p]) + turns_to_first + NUM_CHANNELS * ports_ahead
                        <= WAIT_LIMIT - 1));
    end
  end

  h_first_range :
  assert property (@(posedge clk_i) !rst_ni || (32'(dut.first_q) < NUM_CHANNELS));

  // ---- Reachability -------------------------------------------------------------

  c_two_ports_served :
  cover property (@(posedge clk_i) rst_ni && (take == '1) && (take_port[0] != take_port[1]));
  c_port_contended :
  cover property (@(posedge clk_i) rst_ni && avail[0][0] && avail[1][0] && (take == '1));
  c_long_wait :
  cover property (@(posedge clk_i) rst_ni && (32'(wait_q[0][0]) == WAIT_LIMIT - 1));
  c_backlog :
  cover property (@(posedge clk_i) rst_ni && (32'(g_chan[1].u_chan.held_q) == DEPTH - 1) &&
                  (avail[1] != avail[0]));

endmodule
