// ============================================================================
// stk_chan_rsp.sv
// Channel response buffer with one queue per port
// ============================================================================

module stk_chan_rsp #(
    parameter  stk_pkg::stk_cfg_t CFG        = stk_pkg::STK_CFG_AXI,
    parameter  type               rsp_t      = stk_pkg::stk_line_rsp_t,
    localparam int unsigned       NUM_PORTS  = CFG.num_ports,
    localparam int unsigned       DEPTH      = CFG.chan_rsp_depth,
    localparam int unsigned       PORT_IDX_W = stk_pkg::stk_clog2(NUM_PORTS)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_valid_i,
    input  logic [PORT_IDX_W-1:0] push_port_i,
    input  rsp_t                  push_rsp_i,
    output logic [ NUM_PORTS-1:0] avail_o,
    input  logic                  take_i,
    input  logic [PORT_IDX_W-1:0] take_port_i,
    output logic                  rsp_valid_o,
    output rsp_t                  rsp_o,
    output logic                  credit_return_o,
    output logic                  empty_o
);

  localparam int unsigned IDX_W = stk_pkg::stk_clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned RSP_W = $bits(rsp_t);

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [COUNT_W-1:0] count_t;

  // ---- State -----------------------------------------------------------------

  logic   [    DEPTH-1:0] free_q;
  idx_t                   next_q         [    DEPTH];
  idx_t                   head_q         [NUM_PORTS];
  idx_t                   tail_q         [NUM_PORTS];
  count_t                 port_count_q   [NUM_PORTS];
  count_t                 used_q;
  logic                   rsp_valid_q;

  // ---- Allocation ------------------------------------------------------------

  idx_t                   alloc_idx;
  logic                   alloc_found;
  idx_t                   take_idx;
  logic   [NUM_PORTS-1:0] push_here;
  logic   [NUM_PORTS-1:0] take_here;
  logic   [NUM_PORTS-1:0] head_from_push;

  always_comb begin
    alloc_idx   = '0;
    alloc_found = 1'b0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (free_q[i] && !alloc_found) begin
        alloc_idx   = idx_t'(i);
        alloc_found = 1'b1;
      end
    end
  end

  assign take_idx = head_q[take_port_i];

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      push_here[p] = push_valid_i && (push_port_i == PORT_IDX_W'(p));
      take_here[p] = take_i && (take_port_i == PORT_IDX_W'(p));
      head_from_push[p] = (port_count_q[p] == '0)
                        || (port_count_q[p] == count_t'(1) && take_here[p]);
    end
  end

  // ---- Free mask and links ---------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        next_q[i] <= '0;
      end
    end else begin
      if (push_valid_i) begin
        free_q[alloc_idx] <= 1'b0;
        if (port_count_q[push_port_i] != '0) begin
          next_q[tail_q[push_port_i]] <= alloc_idx;
        end
      end
      if (take_i) begin
        free_q[take_idx] <= 1'b1;
      end
    end
  end

  // ---- Per-port queues -------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        head_q[p]       <= '0;
        tail_q[p]       <= '0;
        port_count_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        port_count_q[p] <= port_count_q[p] + count_t'(push_here[p]) - count_t'(take_here[p]);
        if (push_here[p]) begin
          tail_q[p] <= alloc_idx;
        end

        // A push into a queue that is empty, or that the take empties, becomes
        // the head directly, because its link is not yet written.
        if (push_here[p] && head_from_push[p]) begin
          head_q[p] <= alloc_idx;
        end else if (take_here[p]) begin
          head_q[p] <= next_q[head_q[p]];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q      <= '0;
      rsp_valid_q <= 1'b0;
    end else begin
      used_q      <= used_q + count_t'(push_valid_i) - count_t'(take_i);
      rsp_valid_q <= take_i;
    end
  end

  // ---- Line storage ----------------------------------------------------------

  logic [RSP_W-1:0] ram_rd_data;

  stk_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(RSP_W)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (push_valid_i),
      .wr_addr_i(alloc_idx),
      .wr_data_i(push_rsp_i),
      .rd_en_i  (take_i),
      .rd_addr_i(take_idx),
      .rd_data_o(ram_rd_data)
  );

  // ---- Outputs ---------------------------------------------------------------

  // The crossbar registers its take, so a port shows a line when one is held
  // for it in the next cycle, after this cycle's take and push
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      avail_o[p] = push_here[p]
                 || (port_count_q[p] > count_t'(1))
                 || (port_count_q[p] == count_t'(1) && !take_here[p]);
    end
  end

  assign rsp_valid_o     = rsp_valid_q;
  assign rsp_o           = rsp_t'(ram_rd_data);
  assign credit_return_o = rsp_valid_q;
  assign empty_o         = (used_q == '0);

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> alloc_found);
  a_push_port_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push_valid_i |-> (32'(push_port_i) < NUM_PORTS));
  a_take_port_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take_i |-> (32'(take_port_i) < NUM_PORTS));
  a_take_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take_i |-> (port_count_q[take_port_i] != '0));
  a_take_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> !free_q[take_idx]);
  a_used_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(used_q) <= DEPTH);
  a_free_matches_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'($countones(
      free_q
  )) + 32'(used_q) == DEPTH);
  a_credit_follows_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |=> credit_return_o);
`endif

endmodule
