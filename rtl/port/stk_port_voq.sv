// ============================================================================
// stk_port_voq.sv
// Per-channel virtual output queues toward admission
// ============================================================================

module stk_port_voq #(
    parameter  stk_pkg::stk_cfg_t CFG   = stk_pkg::STK_CFG_AXI,
    parameter  type               req_t = stk_pkg::stk_chan_req_t,
    parameter  int unsigned       DEPTH = CFG.rd_outstanding + CFG.wr_outstanding,
    localparam int unsigned       CH_N  = CFG.num_channels,
    localparam int unsigned       CH_IW = (CH_N <= 1) ? 1 : $clog2(CH_N)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Line ready for admission
    input  logic                           push_i,
    input  logic [              CH_IW-1:0] push_channel_i,
    input  req_t                           push_req_i,
    // Admission
    output logic                           adm_valid_o   [CH_N],
    output req_t                           adm_req_o     [CH_N],
    input  logic                           adm_grant_i   [CH_N],
    // Write presented this cycle
    output logic                           wr_present_o,
    output logic [stk_pkg::RSP_SLOT_W-1:0] wr_index_o,
    output logic                           wr_granted_o,
    output logic                           empty_o
);

  // The queues are deep enough for every read slot and write buffer line of
  // the port, so a push never waits and a congested channel holds only its
  // own lines.

  logic [CH_N-1:0] head_valid;
  logic [CH_N-1:0] head_write;
  logic [CH_N-1:0] pop;
  logic [CH_N-1:0] full;
  req_t            head_req   [CH_N];

  for (genvar c = 0; c < CH_N; c++) begin : g_queue
    logic queue_empty;
    logic [$clog2(DEPTH+1)-1:0] unused_count;

    stk_port_ram_fifo #(
        .data_t(req_t),
        .DEPTH (DEPTH)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .push_i     (push_i && 32'(push_channel_i) == c),
        .push_data_i(push_req_i),
        .full_o     (full[c]),
        .pop_i      (pop[c]),
        .pop_data_o (head_req[c]),
        .empty_o    (queue_empty),
        .count_o    (unused_count)
    );

    assign head_valid[c] = !queue_empty;
    assign head_write[c] = head_valid[c] && head_req[c].write;
  end

  // ---- One write per cycle ---------------------------------------------------
  // The write buffer has one read port, so only one write head is shown at a
  // time. The choice rotates every cycle, granted or not, so a write stuck at
  // a busy channel does not hold back writes to the other channels.

  logic [ CH_N-1:0] write_choice;
  logic [CH_IW-1:0] write_choice_index;
  logic             write_choice_valid;

  stk_port_pick #(
      .N(CH_N)
  ) u_write_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (head_write),
      .advance_i(1'b1),
      .grant_o  (write_choice),
      .index_o  (write_choice_index),
      .valid_o  (write_choice_valid)
  );

  // Valid never depends on grant, so the two are kept in separate blocks
  always_comb begin
    for (int unsigned c = 0; c < CH_N; c++) begin
      adm_valid_o[c] = head_valid[c] && (!head_write[c] || write_choice[c]);
      adm_req_o[c]   = head_req[c];
    end
  end

  always_comb begin
    wr_granted_o = 1'b0;
    for (int unsigned c = 0; c < CH_N; c++) begin
      pop[c] = adm_valid_o[c] && adm_grant_i[c];
      if (pop[c] && head_write[c]) begin
        wr_granted_o = 1'b1;
      end
    end
  end

  assign wr_present_o = write_choice_valid;
  assign wr_index_o   = head_req[write_choice_index].slot;
  assign empty_o      = (head_valid == '0);

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  logic [CH_N-1:0] valid_vec;
  logic [CH_N-1:0] grant_vec;
  logic [CH_N-1:0] write_valid_vec;

  always_comb begin
    for (int unsigned c = 0; c < CH_N; c++) begin
      valid_vec[c]       = adm_valid_o[c];
      grant_vec[c]       = adm_grant_i[c];
      write_valid_vec[c] = adm_valid_o[c] && adm_req_o[c].write;
    end
  end

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full[push_channel_i]);
  a_push_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> 32'(push_channel_i) < CH_N);
  a_grant_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_vec & ~valid_vec) == '0);
  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write_valid_vec));
`endif

endmodule
