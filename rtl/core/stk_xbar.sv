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

  // Round-robin choice of one request, starting at the pointer, as a one-hot
  // grant so that the next turn can mask it without a decoder
  function automatic port_mask_t pick_port(port_mask_t request, port_idx_t pointer);
    port_mask_t upper;
    port_mask_t source;
    upper  = request & (port_mask_t'('1) << pointer);
    source = (upper != '0) ? upper : request;
    return source & ~(source - 1'b1);
  endfunction

  function automatic port_idx_t port_index(port_mask_t grant);
    port_idx_t index;
    index = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (grant[p]) begin
        index = index | port_idx_t'(p);
      end
    end
    return index;
  endfunction

  // ---- Matching --------------------------------------------------------------
  // Channels choose in turn from a rotating first channel, each taking its
  // round-robin choice among the ports still free. The result is a maximal
  // matching, so a port that one channel cannot serve never stalls another.
  // A channel moves its pointer only on a take as first channel. A later
  // turn could otherwise step the pointer past a port that an earlier
  // channel holds, again and again, and starve that port.
  //
  // The matching is made one cycle ahead from each channel's next-cycle
  // availability and registered, so the take and the buffer read address
  // leave from flops.

  ch_idx_t   first_q;
  port_idx_t pointer_q [NUM_CHANNELS];

  port_mask_t                    port_used  [NUM_CHANNELS+1];
  ch_idx_t                       turn_chan  [NUM_CHANNELS];
  logic       [NUM_CHANNELS-1:0] match_take;
  port_idx_t                     match_port [NUM_CHANNELS];

  always_comb begin
    match_take   = '0;
    port_used[0] = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      match_port[c] = '0;
    end
    for (int unsigned k = 0; k < NUM_CHANNELS; k++) begin
      port_mask_t request;
      port_mask_t grant;
      if (32'(first_q) + k >= NUM_CHANNELS) begin
        turn_chan[k] = ch_idx_t'(32'(first_q) + k - NUM_CHANNELS);
      end else begin
        turn_chan[k] = ch_idx_t'(32'(first_q) + k);
      end
      request        = avail_i[turn_chan[k]] & ~port_used[k];
      grant          = pick_port(request, pointer_q[turn_chan[k]]);
      port_used[k+1] = port_used[k] | grant;
      if (request != '0) begin
        match_take[turn_chan[k]] = 1'b1;
        match_port[turn_chan[k]] = port_index(grant);
      end
    end
  end

  logic      [NUM_CHANNELS-1:0] take_q;
  port_idx_t                    take_port_q [NUM_CHANNELS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
      take_q  <= '0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        pointer_q[c]   <= '0;
        take_port_q[c] <= '0;
      end
    end else begin
      take_q <= match_take;
      if (match_take != '0) begin
        first_q <= (32'(first_q) == NUM_CHANNELS - 1) ? '0 : first_q + 1'b1;
      end
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        take_port_q[c] <= match_port[c];
        if (match_take[c] && first_q == ch_idx_t'(c)) begin
          pointer_q[c] <= (32'(match_port[c]) == NUM_PORTS - 1) ? '0 : match_port[c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    take_o = take_q;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      take_port_o[c] = take_port_q[c];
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
        takers[c] = match_take[c] && (match_port[c] == port_idx_t'(p));
      end
      take_count_ok[p] = $onehot0(takers);
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan_assert
    a_match_available :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     match_take[c] |-> avail_i[c][match_port[c]]);
    a_line_follows_take :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     chan_rsp_valid_i[c] == route_valid_q[c]);
    a_channel_served :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !match_take[c] |-> ((avail_i[c] & ~port_used[NUM_CHANNELS]) == '0));
  end

  // Every line waiting at a channel is matched within one turn as first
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
          if (!avail_i[c][p] || (match_take[c] && match_port[c] == port_idx_t'(p))) begin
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
