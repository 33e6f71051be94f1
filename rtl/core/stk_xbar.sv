// ============================================================================
// stk_xbar.sv
// Response crossbar with round-robin channel-port matching
// ============================================================================

module stk_xbar #(
    parameter  stk_pkg::stk_cfg_t CFG          = stk_pkg::STK_CFG_AXI,
    parameter  type               rsp_t        = stk_pkg::stk_line_rsp_t,
    localparam int unsigned       NUM_PORTS    = CFG.num_ports,
    localparam int unsigned       NUM_CHANNELS = CFG.num_channels,
    localparam int unsigned       PORT_IDX_W   = stk_pkg::stk_clog2(NUM_PORTS)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic [NUM_CHANNELS-1:0][ NUM_PORTS-1:0] avail_i,
    output logic [NUM_CHANNELS-1:0]                 take_o,
    output logic [NUM_CHANNELS-1:0][PORT_IDX_W-1:0] take_port_o,
    input  logic [NUM_CHANNELS-1:0]                 chan_rsp_valid_i,
    input  rsp_t [NUM_CHANNELS-1:0]                 chan_rsp_i,
    output logic [   NUM_PORTS-1:0]                 port_rsp_valid_o,
    output rsp_t [   NUM_PORTS-1:0]                 port_rsp_o
);

  localparam int unsigned CH_IDX_W = stk_pkg::stk_clog2(NUM_CHANNELS);

  typedef logic [NUM_PORTS-1:0] port_mask_t;
  typedef logic [PORT_IDX_W-1:0] port_idx_t;
  typedef logic [CH_IDX_W-1:0] ch_idx_t;

  // Round-robin choice of one request, starting at the pointer
  function automatic port_idx_t pick_port(port_mask_t request, port_idx_t pointer);
    port_idx_t choice;
    logic      found;
    choice = '0;
    found  = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (request[p] && !found) begin
        choice = port_idx_t'(p);
        found  = 1'b1;
      end
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (request[p] && (port_idx_t'(p) >= pointer) && (choice < pointer || !found)) begin
        choice = port_idx_t'(p);
        found  = 1'b1;
      end
    end
    return choice;
  endfunction

  // ---- Matching --------------------------------------------------------------
  // Channels choose in turn from a rotating first channel, each taking its
  // round-robin choice among the ports still free. The result is a maximal
  // matching, so a port that one channel cannot serve never stalls another.
  // A channel moves its pointer only on a take as first channel. A later
  // turn could otherwise step the pointer past a port that an earlier
  // channel holds, again and again, and starve that port.

  ch_idx_t   first_q;
  port_idx_t pointer_q [NUM_CHANNELS];

  port_mask_t port_used  [NUM_CHANNELS+1];
  ch_idx_t    turn_chan  [NUM_CHANNELS];

  always_comb begin
    take_o       = '0;
    take_port_o  = '0;
    port_used[0] = '0;
    for (int unsigned k = 0; k < NUM_CHANNELS; k++) begin
      port_mask_t request;
      port_idx_t  choice;
      if (32'(first_q) + k >= NUM_CHANNELS) begin
        turn_chan[k] = ch_idx_t'(32'(first_q) + k - NUM_CHANNELS);
      end else begin
        turn_chan[k] = ch_idx_t'(32'(first_q) + k);
      end
      request = avail_i[turn_chan[k]] & ~port_used[k];
      choice = pick_port(request, pointer_q[turn_chan[k]]);
      port_used[k+1] = port_used[k];
      if (request != '0) begin
        take_o[turn_chan[k]]      = 1'b1;
        take_port_o[turn_chan[k]] = choice;
        port_used[k+1][choice]    = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        pointer_q[c] <= '0;
      end
    end else begin
      if (take_o != '0) begin
        first_q <= (32'(first_q) == NUM_CHANNELS - 1) ? '0 : first_q + 1'b1;
      end
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (take_o[c] && first_q == ch_idx_t'(c)) begin
          pointer_q[c] <= (32'(take_port_o[c]) == NUM_PORTS - 1) ? '0 : take_port_o[c] + 1'b1;
        end
      end
    end
  end

  // ---- Line routing ----------------------------------------------------------
  // A taken line leaves its channel one cycle after the take.

  logic      [NUM_CHANNELS-1:0] route_valid_q;
  port_idx_t                    route_port_q  [NUM_CHANNELS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_valid_q <= '0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        route_port_q[c] <= '0;
      end
    end else begin
      route_valid_q <= take_o;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        route_port_q[c] <= take_port_o[c];
      end
    end
  end

  always_comb begin
    port_rsp_valid_o = '0;
    port_rsp_o       = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (route_valid_q[c] && route_port_q[c] == port_idx_t'(p)) begin
          port_rsp_valid_o[p] = 1'b1;
          port_rsp_o[p]       = port_rsp_o[p] | chan_rsp_i[c];
        end
      end
    end
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NUM_PORTS-1:0] take_count_ok;

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      logic [NUM_CHANNELS-1:0] takers;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        takers[c] = take_o[c] && (take_port_o[c] == port_idx_t'(p));
      end
      take_count_ok[p] = $onehot0(takers);
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan_assert
    a_take_available :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     take_o[c] |-> avail_i[c][take_port_o[c]]);
    a_line_follows_take :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     chan_rsp_valid_i[c] == route_valid_q[c]);
    a_channel_served :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !take_o[c] |-> ((avail_i[c] & ~port_used[NUM_CHANNELS]) == '0));
  end

  // Every line waiting at a channel is taken within one turn as first
  // channel per port
  localparam int unsigned WAIT_LIMIT = NUM_CHANNELS * NUM_PORTS;
  localparam int unsigned WAIT_W = $clog2(WAIT_LIMIT + 2);

  logic [WAIT_W-1:0] wait_q[NUM_CHANNELS][NUM_PORTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          wait_q[c][p] <= '0;
        end
      end
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          if (!avail_i[c][p] || (take_o[c] && take_port_o[c] == port_idx_t'(p))) begin
            wait_q[c][p] <= '0;
          end else if (32'(wait_q[c][p]) <= WAIT_LIMIT) begin
            wait_q[c][p] <= wait_q[c][p] + 1'b1;
          end
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_wait_assert
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      a_no_starvation :
      assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_q[c][p]) <= WAIT_LIMIT);
    end
  end

  a_one_line_per_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &take_count_ok);
`endif

endmodule
