// ============================================================================
// stk_rmw.sv
// Channel write buffer, RMW old-data buffer and merge
// ============================================================================

module stk_rmw #(
    parameter  stk_pkg::stk_cfg_t CFG         = stk_pkg::STK_CFG_AXI,
    parameter  type               wdata_t     = stk_pkg::stk_wdata_t,
    localparam int unsigned       WL_MAX      = 31,
    localparam int unsigned       WL_W        = 5,
    localparam int unsigned       ENC_LATENCY = stk_ecc_pkg::ENC_LATENCY,
    // Issue stage, buffer read, merge register and the encoder
    localparam int unsigned       WL_MIN      = 3 + ENC_LATENCY
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                     [            WL_W-1:0] wl_i,
    input  stk_pkg::stk_wbuf_alloc_t                        alloc_i,
    input  wdata_t                                          wdata_i,
    input  stk_pkg::stk_rmw_fill_t                          fill_i,
    input  logic                     [stk_pkg::ENTRY_W-1:0] fill_entry_i,
    output stk_pkg::stk_rmw_done_t                          rmw_done_o,
    input  stk_pkg::stk_wr_issue_t                          wr_issue_i,
    output logic                                            wr_poison_o,
    output stk_pkg::stk_entry_evt_t                         wbuf_free_o,
    output stk_pkg::stk_rmw_evt_t                           rmw_free_o,
    output stk_pkg::stk_phy_wdata_t                         phy_wdata_o,
    output logic                                            idle_o
);

  import stk_pkg::*;

  localparam int unsigned WBUF_DEPTH = CFG.queue_depth;
  localparam int unsigned OLD_DEPTH = CFG.rmw_depth;
  localparam int unsigned WBUF_ADDR_W = stk_clog2(WBUF_DEPTH);
  localparam int unsigned OLD_ADDR_W = stk_clog2(OLD_DEPTH);
  localparam int unsigned DELAY_STAGES = WL_MAX - WL_MIN + 1;
  localparam int unsigned DELAY_W = stk_clog2(DELAY_STAGES);
  localparam int unsigned WBUF_W = $bits(wdata_t);
  localparam int unsigned OLD_W = DATA_W + 1;

  typedef struct packed {
    logic      poison;
    stk_data_t data;
  } old_line_t;

  // ---- Write buffer fill -----------------------------------------------------
  // The port presents the line one cycle after the enqueue, so the entry is
  // held for a cycle. A scrub has no write data and is stored with every
  // strobe clear, so its merge keeps the old line.

  stk_wbuf_alloc_t                  alloc_q;
  logic            [WBUF_DEPTH-1:0] scrub_q;
  wdata_t                           wbuf_wr_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= '0;
      scrub_q <= '0;
    end else begin
      alloc_q <= alloc_i;
      if (alloc_i.valid) begin
        scrub_q[WBUF_ADDR_W'(alloc_i.entry)] <= alloc_i.scrub;
      end
    end
  end

  always_comb begin
    wbuf_wr_line = wdata_i;
    if (alloc_q.scrub) begin
      wbuf_wr_line.strb = '0;
    end
  end

  // ---- Old-data buffer fill --------------------------------------------------

  old_line_t                     fill_line;
  logic                          fill_scrub;
  logic                          write_back;
  stk_rmw_done_t                 rmw_done_q;
  logic          [OLD_DEPTH-1:0] old_poison_q;

  assign fill_line.poison = fill_i.missing
                          || (fill_i.status.ecc_class == ECC_UNCORRECTABLE)
                          || (fill_i.status.ecc_class == ECC_POISON);
  assign fill_line.data = fill_i.data;

  // A scrub writes back only a line that the decoder corrected outside the
  // erased lanes. It never writes back poison or a guess.
  assign fill_scrub = scrub_q[WBUF_ADDR_W'(fill_entry_i)];
  assign write_back = !fill_line.poison && (fill_i.status.ecc_class == ECC_CORRECTED)
                    && fill_i.status.outside;

  // The scheduler may issue the write in the cycle after rmw_done, which the
  // registered event keeps behind the buffer write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_done_q   <= '0;
      old_poison_q <= '0;
    end else begin
      rmw_done_q.valid <= fill_i.valid;
      rmw_done_q.entry <= fill_entry_i;
      rmw_done_q.skip  <= fill_i.valid && fill_scrub && !write_back;
      if (fill_i.valid) begin
        old_poison_q[OLD_ADDR_W'(fill_i.slot)] <= fill_line.poison;
      end
    end
  end

  assign rmw_done_o = rmw_done_q;

  // ---- Poison at issue -------------------------------------------------------
  // The poison record is updated at the WR itself, so the poison of the
  // merged line is known from the flag kept beside the old-data slot.

  assign wr_poison_o = wr_issue_i.valid && wr_issue_i.rmw
                     && old_poison_q[OLD_ADDR_W'(wr_issue_i.rmw_slot)];

  // ---- Issue delay -----------------------------------------------------------
  // Only the issue record is delayed. A record enters the stage given by WL
  // and moves down one stage per cycle, so it reaches stage 0 exactly
  // WL - WL_MIN + 1 cycles after its WR. Stages above the entry point stay
  // empty because WL is static.

  stk_wr_issue_t delay_q[DELAY_STAGES];
  logic [DELAY_W-1:0] entry_stage;

  always_comb begin
    if (32'(wl_i) <= WL_MIN) begin
      entry_stage = '0;
    end else begin
      entry_stage = DELAY_W'(32'(wl_i) - WL_MIN);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < DELAY_STAGES; i++) begin
        delay_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < DELAY_STAGES; i++) begin
        if (DELAY_W'(i) == entry_stage) begin
          delay_q[i] <= wr_issue_i;
        end else if (i + 1 < DELAY_STAGES) begin
          delay_q[i] <= delay_q[i+1];
        end else begin
          delay_q[i] <= '0;
        end
      end
    end
  end

  // ---- Buffer read -----------------------------------------------------------

  stk_wr_issue_t read_issue;
  stk_wr_issue_t read_q;

  assign read_issue = delay_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q <= read_issue;
    end
  end

  logic [WBUF_W-1:0] wbuf_rd_data;
  logic [ OLD_W-1:0] old_rd_data;

  stk_ram_1r1w #(
      .DEPTH(WBUF_DEPTH),
      .WIDTH(WBUF_W)
  ) u_wbuf (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (alloc_q.valid),
      .wr_addr_i(WBUF_ADDR_W'(alloc_q.entry)),
      .wr_data_i(wbuf_wr_line),
      .rd_en_i  (read_issue.valid),
      .rd_addr_i(WBUF_ADDR_W'(read_issue.entry)),
      .rd_data_o(wbuf_rd_data)
  );

  stk_ram_1r1w #(
      .DEPTH(OLD_DEPTH),
      .WIDTH(OLD_W)
  ) u_old (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (fill_i.valid),
      .wr_addr_i(OLD_ADDR_W'(fill_i.slot)),
      .wr_data_i(fill_line),
      .rd_en_i  (read_issue.valid && read_issue.rmw),
      .rd_addr_i(OLD_ADDR_W'(read_issue.rmw_slot)),
      .rd_data_o(old_rd_data)
  );

  // ---- Release ---------------------------------------------------------------
  // Both lines are in the read registers once read_q is set, so the entry
  // and the slot are released then. A skipped scrub gets no WR, so its slot
  // waits here and is released in a cycle with no other slot release. The
  // scheduler frees a skipped entry itself.

  logic [OLD_DEPTH-1:0] skip_free_q;
  logic [OLD_DEPTH-1:0] skip_free_first;
  logic [OLD_DEPTH-1:0] skip_free_taken;
  logic                 issue_free;

  assign issue_free      = read_q.valid && read_q.rmw;
  assign skip_free_first = skip_free_q & (~skip_free_q + 1'b1);
  assign skip_free_taken = issue_free ? '0 : skip_free_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_free_q <= '0;
    end else begin
      skip_free_q <= skip_free_q & ~skip_free_taken;
      if (fill_i.valid && fill_scrub && !write_back) begin
        skip_free_q[OLD_ADDR_W'(fill_i.slot)] <= 1'b1;
      end
    end
  end

  always_comb begin
    wbuf_free_o.valid = read_q.valid;
    wbuf_free_o.entry = read_q.entry;
    rmw_free_o.valid  = issue_free || (skip_free_q != '0);
    rmw_free_o.slot   = read_q.rmw_slot;
    if (!issue_free) begin
      rmw_free_o.slot = '0;
      for (int unsigned i = 0; i < OLD_DEPTH; i++) begin
        if (skip_free_first[i]) begin
          rmw_free_o.slot = RMW_SLOT_W'(i);
        end
      end
    end
  end

  // ---- Merge -----------------------------------------------------------------

  wdata_t    wbuf_line;
  old_line_t old_line;
  stk_data_t merged_data;
  logic      merged_poison;

  assign wbuf_line = wdata_t'(wbuf_rd_data);
  assign old_line  = old_line_t'(old_rd_data);

  always_comb begin
    merged_data = wbuf_line.data;
    if (read_q.rmw) begin
      for (int unsigned b = 0; b < STRB_W; b++) begin
        if (!wbuf_line.strb[b]) begin
          merged_data[b*8+:8] = old_line.data[b*8+:8];
        end
      end
    end
  end

  // Poisoned old data is never encoded as good
  assign merged_poison = read_q.rmw && old_line.poison;

  logic      merge_valid_q;
  stk_data_t merge_data_q;
  logic      merge_poison_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q  <= 1'b0;
      merge_poison_q <= 1'b0;
    end else begin
      merge_valid_q  <= read_q.valid;
      merge_poison_q <= merged_poison;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q.valid) begin
      merge_data_q <= merged_data;
    end
  end

  // ---- Encode ----------------------------------------------------------------

  logic enc_valid;
  stk_word_t enc_word;

  /* verilator lint_off PINCONNECTEMPTY */
  // The write path needs no tag beside the codeword
  stk_ecc_enc #(
      .tag_t(logic)
  ) u_enc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(merge_valid_q),
      .data_i(merge_data_q),
      .poison_i(merge_poison_q),
      .tag_i(1'b0),
      .valid_o(enc_valid),
      .word_o(enc_word),
      .tag_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign phy_wdata_o.valid = enc_valid;
  assign phy_wdata_o.data  = enc_word;

  // ---- Idle ------------------------------------------------------------------

  localparam int unsigned FLIGHT_W = $clog2(WL_MAX + 2);

  logic [FLIGHT_W-1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + FLIGHT_W'(wr_issue_i.valid) - FLIGHT_W'(enc_valid);
    end
  end

  // A write issued in this cycle is not counted, because its entry keeps the
  // channel busy until the write has issued. Leaving it out keeps the issue
  // pick off the power-state path.
  assign idle_o = (in_flight_q == '0) && !alloc_q.valid && !fill_i.valid && (skip_free_q == '0);

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  logic [WBUF_DEPTH-1:0] wbuf_held_q;
  logic [ OLD_DEPTH-1:0] old_held_q;
  logic [      WL_MAX:0] issue_history_q;
  logic                  read_scrub_q;

  // A skipped scrub is retired by the scheduler, which frees its write-buffer
  // line without a WR.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbuf_held_q     <= '0;
      old_held_q      <= '0;
      issue_history_q <= '0;
      read_scrub_q    <= 1'b0;
    end else begin
      read_scrub_q <= read_issue.valid && scrub_q[WBUF_ADDR_W'(read_issue.entry)];
      if (wbuf_free_o.valid) begin
        wbuf_held_q[wbuf_free_o.entry] <= 1'b0;
      end
      if (rmw_done_q.valid && rmw_done_q.skip) begin
        wbuf_held_q[rmw_done_q.entry] <= 1'b0;
      end
      if (alloc_q.valid) begin
        wbuf_held_q[alloc_q.entry] <= 1'b1;
      end
      if (rmw_free_o.valid) begin
        old_held_q[rmw_free_o.slot] <= 1'b0;
      end
      if (fill_i.valid) begin
        old_held_q[fill_i.slot] <= 1'b1;
      end
      issue_history_q <= {issue_history_q[WL_MAX-1:0], wr_issue_i.valid};
    end
  end

  a_wl_supported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_issue_i.valid |-> (32'(wl_i) >= WL_MIN));
  a_wdata_at_wl :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (32'(wl_i) >= WL_MIN) |-> (phy_wdata_o.valid == issue_history_q[wl_i-1]));
  a_alloc_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_q.valid |-> !wbuf_held_q[alloc_q.entry]
                   || (wbuf_free_o.valid && wbuf_free_o.entry == alloc_q.entry)
                   || (rmw_done_q.valid && rmw_done_q.skip && rmw_done_q.entry == alloc_q.entry));
  a_issue_has_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_issue.valid |-> wbuf_held_q[read_issue.entry]);
  a_fill_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_i.valid |-> !old_held_q[fill_i.slot]
                   || (rmw_free_o.valid && rmw_free_o.slot == fill_i.slot));
  a_skip_free_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (skip_free_q & ~old_held_q) == '0);
  a_issue_has_old_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (read_issue.valid && read_issue.rmw) |-> old_held_q[read_issue.rmw_slot]);
  a_skip_is_scrub :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (fill_i.valid && !fill_scrub) |=> !rmw_done_o.skip);
  a_scrub_keeps_old_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_scrub_q |-> (wbuf_line.strb == '0));
  a_scrub_is_rmw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (read_issue.valid && scrub_q[WBUF_ADDR_W'(read_issue.entry)]) |-> read_issue.rmw);
  a_plain_write_full_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (read_q.valid && !read_q.rmw) |-> (&wbuf_line.strb));
  logic above_entry_valid;

  always_comb begin
    above_entry_valid = 1'b0;
    for (int unsigned i = 0; i < DELAY_STAGES; i++) begin
      if (DELAY_W'(i) > entry_stage && delay_q[i].valid) begin
        above_entry_valid = 1'b1;
      end
    end
  end

  a_delay_above_entry_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !above_entry_valid);
  a_in_flight_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(in_flight_q) <= WL_MAX);
`endif

endmodule
