// ============================================================================
// stk_port_tq.sv
// Per-channel, per-tenant request queues toward admission
// ============================================================================

module stk_port_tq #(
    parameter  stk_pkg::stk_cfg_t CFG     = stk_pkg::STK_CFG_AXI,
    parameter  type               req_t   = stk_pkg::stk_chan_req_t,
    localparam int unsigned       CH_N    = CFG.num_channels,
    localparam int unsigned       CH_IW   = (CH_N <= 1) ? 1 : $clog2(CH_N),
    localparam int unsigned       TENANTS = stk_pkg::NUM_TENANTS
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Line ready for admission
    input  logic                           push_i,
    input  logic [              CH_IW-1:0] push_channel_i,
    input  req_t                           push_req_i,
    output logic                           push_ready_o,
    // Admission, one head per channel and tenant
    output logic [            TENANTS-1:0] adm_valid_o   [CH_N],
    output req_t                           adm_req_o     [CH_N][TENANTS],
    input  logic [            TENANTS-1:0] adm_grant_i   [CH_N],
    // Write presented this cycle
    output logic                           wr_present_o,
    output logic [stk_pkg::RSP_SLOT_W-1:0] wr_index_o,
    output logic                           wr_granted_o,
    output logic                           empty_o
);

  import stk_pkg::*;

  localparam int unsigned RD_ENTRIES = CFG.rd_outstanding;
  localparam int unsigned WR_ENTRIES = CFG.wr_outstanding;
  localparam int unsigned ENTRIES = RD_ENTRIES + WR_ENTRIES;
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned RD_IW = $clog2(RD_ENTRIES);
  localparam int unsigned WR_IW = $clog2(WR_ENTRIES);
  localparam int unsigned TEN_IW = $clog2(TENANTS);
  localparam int unsigned LISTS = CH_N * TENANTS;
  localparam int unsigned LIST_IW = $clog2(LISTS);
  localparam int unsigned WIDTH = $bits(req_t);

  // Three staged heads per list keep one pop per cycle going across the
  // one-cycle RAM read: one being popped, one arriving, one read in flight.
  localparam int unsigned STAGE_DEPTH = 3;
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);

  // ==========================================================================
  // Entry of a request
  // ==========================================================================
  // Every queued line holds a response slot (read) or a write buffer line
  // (write), so the entry is named by it and needs no allocator. Reads take
  // entries 0 to RD_ENTRIES-1 and writes the entries above.

  logic [ IDX_W-1:0] push_index;
  logic [TEN_IW-1:0] push_tenant;

  assign push_index   = push_req_i.write ?
      IDX_W'(RD_ENTRIES) + IDX_W'(push_req_i.slot[WR_IW-1:0]) :
      IDX_W'(push_req_i.slot[RD_IW-1:0]);
  assign push_tenant = TEN_IW'(push_req_i.tenant);
  assign push_ready_o = 1'b1;

  // ==========================================================================
  // Links
  // ==========================================================================
  // next_q[e] is the entry behind e in its list. It is written only while e
  // sits in the RAM part of its list, where e cannot be reused.

  logic [IDX_W-1:0] next_q    [ENTRIES];
  logic             link_en;
  logic [IDX_W-1:0] link_from;

  always_ff @(posedge clk_i) begin
    if (link_en) begin
      next_q[link_from] <= push_index;
    end
  end

  // ==========================================================================
  // Lists
  // ==========================================================================

  logic [TENANTS-1:0] list_push  [CH_N];
  logic [TENANTS-1:0] list_bypass[CH_N];
  logic [TENANTS-1:0] list_to_ram[CH_N];
  logic [TENANTS-1:0] list_need  [CH_N];
  logic [TENANTS-1:0] list_fetch [CH_N];
  logic [TENANTS-1:0] list_pop   [CH_N];
  logic [TENANTS-1:0] list_empty [CH_N];
  logic [TENANTS-1:0] head_valid [CH_N];
  logic [TENANTS-1:0] head_write [CH_N];
  req_t               head_req   [CH_N] [TENANTS];
  logic [  IDX_W-1:0] list_tail  [CH_N] [TENANTS];
  logic [TENANTS-1:0] list_linked[CH_N];

  for (genvar c = 0; c < CH_N; c++) begin : g_channel

    // ---- Refill choice, one RAM read per cycle -------------------------------

    logic [TENANTS-1:0] fetch_onehot;
    logic [ TEN_IW-1:0] fetch_tenant;
    logic               fetch_valid;
    logic [  IDX_W-1:0] ram_head     [TENANTS];
    logic [  IDX_W-1:0] fetch_head;
    logic [  IDX_W-1:0] fetch_next;
    logic [  WIDTH-1:0] ram_rd_data;
    logic               ram_wr_en;

    stk_rr_arb #(
        .N(TENANTS)
    ) u_fetch_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (list_need[c]),
        .advance_i    (1'b1),
        .grant_o      (fetch_onehot),
        .grant_idx_o  (fetch_tenant),
        .grant_valid_o(fetch_valid)
    );

    assign list_fetch[c] = fetch_valid ? fetch_onehot : '0;
    assign ram_wr_en     = push_i && 32'(push_channel_i) == c && (list_to_ram[c] != '0);

    // Only the fetched list follows its link, so one read of next_q per
    // channel serves all its lists
    assign fetch_head    = ram_head[fetch_tenant];
    assign fetch_next    = next_q[fetch_head];

    stk_ram_1r1w #(
        .DEPTH(ENTRIES),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (ram_wr_en),
        .wr_addr_i(push_index),
        .wr_data_i(WIDTH'(push_req_i)),
        .rd_en_i  (fetch_valid),
        .rd_addr_i(fetch_head),
        .rd_data_o(ram_rd_data)
    );

    for (genvar t = 0; t < TENANTS; t++) begin : g_tenant
      logic [      COUNT_W-1:0] ram_count_q;
      logic [        IDX_W-1:0] ram_head_q;
      logic [        IDX_W-1:0] tail_q;
      logic                     in_flight_q;
      logic                     stage_full;
      logic                     stage_empty;
      logic [STAGE_COUNT_W-1:0] stage_count;
      logic                     stage_push;
      req_t                     stage_data;

      assign list_push[c][t] = push_i && 32'(push_channel_i) == c && 32'(push_tenant) == t;
      assign list_bypass[c][t] = list_push[c][t] && (ram_count_q == '0) && !in_flight_q &&
          !stage_full;
      assign list_to_ram[c][t] = list_push[c][t] && !list_bypass[c][t];
      assign list_need[c][t]   = (ram_count_q != '0) &&
          ((32'(stage_count) + 32'(in_flight_q)) < STAGE_DEPTH);
      assign list_linked[c][t] = list_to_ram[c][t] && (ram_count_q != '0);
      assign list_tail[c][t] = tail_q;
      assign ram_head[t] = ram_head_q;

      // ---- RAM part ----------------------------------------------------------

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ram_count_q <= '0;
          ram_head_q  <= '0;
          tail_q      <= '0;
          in_flight_q <= 1'b0;
        end else begin
          ram_count_q <= ram_count_q + COUNT_W'(list_to_ram[c][t]) - COUNT_W'(list_fetch[c][t]);
          in_flight_q <= list_fetch[c][t];
          if (list_push[c][t]) begin
            tail_q <= push_index;
          end

          // The head of the RAM part follows the link of the entry read out,
          // or is the pushed entry when the RAM part runs empty.
          if (list_to_ram[c][t] && (ram_count_q == '0 ||
                                    (list_fetch[c][t] && ram_count_q == COUNT_W'(1)))) begin
            ram_head_q <= push_index;
          end else if (list_fetch[c][t]) begin
            ram_head_q <= fetch_next;
          end
        end
      end

      // ---- Staged heads ------------------------------------------------------

      assign stage_push = list_bypass[c][t] || in_flight_q;
      assign stage_data = in_flight_q ? req_t'(ram_rd_data) : push_req_i;

      stk_fifo #(
          .data_t(req_t),
          .DEPTH (STAGE_DEPTH)
      ) u_stage (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .push_i     (stage_push),
          .push_data_i(stage_data),
          .full_o     (stage_full),
          .pop_i      (list_pop[c][t]),
          .pop_data_o (head_req[c][t]),
          .empty_o    (stage_empty),
          .count_o    (stage_count)
      );

      assign head_valid[c][t] = !stage_empty;
      assign head_write[c][t] = !stage_empty && head_req[c][t].write;
      assign list_empty[c][t] = stage_empty && (ram_count_q == '0) && !in_flight_q;

`ifndef SYNTHESIS
      a_stage_room :
      assert property (@(posedge clk_i) disable iff (!rst_ni) stage_push |-> !stage_full);
      a_ram_room :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       list_to_ram[c][t] |-> 32'(ram_count_q) < ENTRIES);
      a_fetch_has_entry :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       list_fetch[c][t] |-> ram_count_q != '0);
      a_fetch_own_head :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       list_fetch[c][t] |-> fetch_head == ram_head_q);
`endif
    end
  end

  // ---- Link write, at most one push per cycle --------------------------------

  always_comb begin
    link_en   = 1'b0;
    link_from = '0;
    for (int unsigned c = 0; c < CH_N; c++) begin
      for (int unsigned t = 0; t < TENANTS; t++) begin
        if (list_linked[c][t]) begin
          link_en   = 1'b1;
          link_from = list_tail[c][t];
        end
      end
    end
  end

  // ==========================================================================
  // One write per cycle
  // ==========================================================================
  // The write buffer has one read port, so one write head is shown at a time.
  // The choice rotates every cycle, granted or not, so a write that waits at a
  // busy channel or a throttled tenant does not hold back the other writes.
  // Every write head is shown at least once in LISTS cycles.

  logic [  LISTS-1:0] write_heads;
  logic [  LISTS-1:0] write_choice;
  logic [LIST_IW-1:0] write_choice_index;
  logic               write_choice_valid;

  always_comb begin
    for (int unsigned c = 0; c < CH_N; c++) begin
      for (int unsigned t = 0; t < TENANTS; t++) begin
        write_heads[c*TENANTS+t] = head_write[c][t];
      end
    end
  end

  stk_rr_arb #(
      .N(LISTS)
  ) u_write_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (write_heads),
      .advance_i    (1'b1),
      .grant_o      (write_choice),
      .grant_idx_o  (write_choice_index),
      .grant_valid_o(write_choice_valid)
  );

  // Valid never depends on grant, so the two are kept in separate blocks
  always_comb begin
    for (int unsigned c = 0; c < CH_N; c++) begin
      for (int unsigned t = 0; t < TENANTS; t++) begin
        adm_valid_o[c][t] = head_valid[c][t] && (!head_write[c][t] || write_choice[c*TENANTS+t]);
        adm_req_o[c][t]   = head_req[c][t];
      end
    end
  end

  always_comb begin
    wr_granted_o = 1'b0;
    for (int unsigned c = 0; c < CH_N; c++) begin
      list_pop[c] = adm_valid_o[c] & adm_grant_i[c];
      if ((list_pop[c] & head_write[c]) != '0) begin
        wr_granted_o = 1'b1;
      end
    end
  end

  logic [ CH_IW-1:0] write_channel;
  logic [TEN_IW-1:0] write_tenant;

  assign write_channel = write_choice_index[LIST_IW-1:TEN_IW];
  assign write_tenant  = write_choice_index[TEN_IW-1:0];
  assign wr_present_o  = write_choice_valid;
  assign wr_index_o    = head_req[write_channel][write_tenant].slot;

  always_comb begin
    empty_o = 1'b1;
    for (int unsigned c = 0; c < CH_N; c++) begin
      if (list_empty[c] != '1) begin
        empty_o = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [CH_N-1:0] write_valid_vec;
  logic [CH_N-1:0] grant_bad;
  logic [CH_N-1:0] grant_many;

  always_comb begin
    for (int unsigned c = 0; c < CH_N; c++) begin
      write_valid_vec[c] = (adm_valid_o[c] & head_write[c]) != '0;
      grant_bad[c]       = (adm_grant_i[c] & ~adm_valid_o[c]) != '0;
      grant_many[c]      = !$onehot0(adm_grant_i[c]);
    end
  end

  a_push_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> 32'(push_channel_i) < CH_N);
  a_push_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   push_i |-> 32'(push_req_i.slot) < (push_req_i.write ? WR_ENTRIES : RD_ENTRIES));
  a_grant_needs_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_bad == '0);
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_many == '0);
  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write_valid_vec));

  // ---- Rotation bound --------------------------------------------------------

  localparam int unsigned WAIT_W = $clog2(LISTS + 1);

  logic [WAIT_W-1:0] write_wait_q[LISTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned l = 0; l < LISTS; l++) begin
        write_wait_q[l] <= '0;
      end
    end else begin
      for (int unsigned l = 0; l < LISTS; l++) begin
        if (!write_heads[l] || write_choice[l]) begin
          write_wait_q[l] <= '0;
        end else if (write_wait_q[l] != '1) begin
          write_wait_q[l] <= write_wait_q[l] + 1'b1;
        end
      end
    end
  end

  for (genvar l = 0; l < LISTS; l++) begin : g_write_wait
    a_write_shown :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(write_wait_q[l]) < LISTS);
  end
`endif

endmodule
