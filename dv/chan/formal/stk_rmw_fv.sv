// ============================================================================
// stk_rmw_fv.sv
// Formal harness: old-data slot ownership and poison of merged lines
// ============================================================================

module stk_rmw_fv
  import stk_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 4,
    parameter  int unsigned RMW_SLOTS   = 2,
    // Write latencies the proof may choose, within the LATENCY register range
    parameter  int unsigned WL_LOW      = 4,
    parameter  int unsigned WL_HIGH     = 31,
    // Check the poison pattern in the codeword itself. The proof checks the
    // poison flag at the encoder input instead, because the 512-bit check
    // computation dominates its run time.
    parameter  bit          WORD_CHECK  = 1'b1,
    localparam int unsigned IDX_W       = stk_clog2(QUEUE_DEPTH),
    localparam int unsigned SLOT_IDX_W  = stk_clog2(RMW_SLOTS)
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic           [           4:0] wl_i,
    input logic                            alloc_valid_i,
    input logic           [     IDX_W-1:0] alloc_entry_i,
    input logic                            alloc_partial_i,
    input logic                            alloc_scrub_i,
    input stk_data_t                       wdata_i,
    input stk_strb_t                       strb_i,
    input logic                            read_valid_i,
    input logic           [     IDX_W-1:0] read_entry_i,
    input logic           [SLOT_IDX_W-1:0] read_slot_i,
    input logic                            fill_valid_i,
    input logic           [     IDX_W-1:0] fill_entry_i,
    input stk_ecc_class_e                  fill_class_i,
    input logic                            fill_outside_i,
    input logic                            fill_missing_i,
    input stk_data_t                       fill_data_i,
    input logic                            write_valid_i,
    input logic           [     IDX_W-1:0] write_entry_i
);

  localparam stk_cfg_t CFG = stk_fv_pkg::fv_cfg(.queue_depth(QUEUE_DEPTH),
                                                .chan_rsp_depth(2),
                                                .rmw_depth(RMW_SLOTS));

  localparam int unsigned WL_MAX = 31;
  localparam int unsigned AGE_W = 6;
  // A slot retired by a skip waits only for cycles in which a write
  // releases another slot
  localparam int unsigned SKIP_WAIT_LIMIT = RMW_SLOTS;

  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [SLOT_IDX_W-1:0] slot_idx_t;
  typedef logic [AGE_W-1:0] age_t;

  // ---- Entry and slot states ------------------------------------------------------

  typedef enum logic [2:0] {
    EN_FREE    = 3'd0,
    EN_WRITE   = 3'd1,
    EN_RMW     = 3'd2,
    EN_READ    = 3'd3,
    EN_FILLED  = 3'd4,
    EN_MERGED  = 3'd5,
    EN_WRITTEN = 3'd6
  } entry_state_e;

  typedef enum logic [1:0] {
    SL_FREE     = 2'd0,
    SL_OWNED    = 2'd1,
    SL_RELEASED = 2'd2
  } slot_state_e;

  // ==========================================================================
  // Write path
  // ==========================================================================

  stk_wbuf_alloc_t alloc;
  stk_wdata_t      wdata;
  stk_rmw_fill_t   fill;
  stk_wr_issue_t   wr_issue;
  stk_rmw_done_t   rmw_done;
  logic            wr_poison;
  stk_entry_evt_t  wbuf_free;
  stk_rmw_evt_t    rmw_free;
  stk_phy_wdata_t  phy_wdata;
  logic            idle;

  entry_state_e    entry_state_q [QUEUE_DEPTH];
  logic            entry_rmw_q   [QUEUE_DEPTH];
  logic            entry_scrub_q [QUEUE_DEPTH];
  slot_idx_t       entry_slot_q  [QUEUE_DEPTH];
  logic            old_bad_q     [QUEUE_DEPTH];
  logic            skip_q        [QUEUE_DEPTH];
  age_t            written_age_q [QUEUE_DEPTH];
  slot_state_e     slot_state_q  [  RMW_SLOTS];
  idx_t            slot_owner_q  [  RMW_SLOTS];
  logic            alloc_plain_q;

  logic            fill_bad;
  logic            fill_skip;

  // The line of an enqueue follows one cycle later
  always_comb begin
    alloc       = '0;
    alloc.valid = alloc_valid_i;
    alloc.entry = ENTRY_W'(alloc_entry_i);
    alloc.scrub = alloc_scrub_i;
    wdata.data  = wdata_i;
    wdata.strb  = alloc_plain_q ? '1 : strb_i;
  end

  assign fill_bad  = fill_missing_i || (fill_class_i == ECC_UNCORRECTABLE) ||
                     (fill_class_i == ECC_POISON);
  assign fill_skip = entry_scrub_q[fill_entry_i] &&
                     (fill_bad || (fill_class_i != ECC_CORRECTED) || !fill_outside_i);

  always_comb begin
    fill                  = '0;
    fill.valid            = fill_valid_i;
    fill.slot             = RMW_SLOT_W'(entry_slot_q[fill_entry_i]);
    fill.status.ecc_class = fill_class_i;
    fill.status.outside   = fill_outside_i;
    fill.missing          = fill_missing_i;
    fill.data             = fill_data_i;
  end

  always_comb begin
    wr_issue          = '0;
    wr_issue.valid    = write_valid_i;
    wr_issue.entry    = ENTRY_W'(write_entry_i);
    wr_issue.rmw      = entry_rmw_q[write_entry_i];
    wr_issue.rmw_slot = RMW_SLOT_W'(entry_slot_q[write_entry_i]);
  end

  stk_rmw #(
      .CFG    (CFG),
      .wdata_t(stk_wdata_t)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wl_i        (wl_i),
      .alloc_i     (alloc),
      .wdata_i     (wdata),
      .fill_i      (fill),
      .fill_entry_i(ENTRY_W'(fill_entry_i)),
      .rmw_done_o  (rmw_done),
      .wr_issue_i  (wr_issue),
      .wr_poison_o (wr_poison),
      .wbuf_free_o (wbuf_free),
      .rmw_free_o  (rmw_free),
      .phy_wdata_o (phy_wdata),
      .idle_o      (idle)
  );

  // ==========================================================================
  // Scheduler record
  // ==========================================================================
  // The harness plays the scheduler. It keeps the state of every entry and
  // every old-data slot, moves an entry on the events it sends, and follows
  // stk_rmw only where the datasheet lets the scheduler do so: an entry
  // whose write has issued is freed at wbuf_free, a skipped scrub at its
  // rmw_done, and a slot at rmw_free.

  logic wbuf_free_ok;
  logic rmw_free_ok;

  assign wbuf_free_ok = wbuf_free.valid && (32'(wbuf_free.entry) < QUEUE_DEPTH);
  assign rmw_free_ok  = rmw_free.valid && (32'(rmw_free.slot) < RMW_SLOTS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_plain_q <= 1'b0;
      for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
        entry_state_q[e] <= EN_FREE;
        entry_rmw_q[e]   <= 1'b0;
        entry_scrub_q[e] <= 1'b0;
        entry_slot_q[e]  <= '0;
        old_bad_q[e]     <= 1'b0;
        skip_q[e]        <= 1'b0;
        written_age_q[e] <= '0;
      end
      for (int unsigned s = 0; s < RMW_SLOTS; s++) begin
        slot_state_q[s] <= SL_FREE;
        slot_owner_q[s] <= '0;
      end
    end else begin
      alloc_plain_q <= alloc_valid_i && !alloc_partial_i && !alloc_scrub_i;

      for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
        if (entry_state_q[e] == EN_WRITTEN && written_age_q[e] != '1) begin
          written_age_q[e] <= written_age_q[e] + 1'b1;
        end
        // rmw_done follows the fill by one cycle
        if (entry_state_q[e] == EN_FILLED) begin
          entry_state_q[e] <= skip_q[e] ? EN_FREE : EN_MERGED;
        end
      end

      if (wbuf_free_ok) begin
        entry_state_q[wbuf_free.entry[IDX_W-1:0]] <= EN_FREE;
      end

      if (alloc_valid_i) begin
        entry_state_q[alloc_entry_i] <= (alloc_partial_i || alloc_scrub_i) ? EN_RMW : EN_WRITE;
        entry_rmw_q[alloc_entry_i]   <= alloc_partial_i || alloc_scrub_i;
        entry_scrub_q[alloc_entry_i] <= alloc_scrub_i;
        old_bad_q[alloc_entry_i]     <= 1'b0;
        skip_q[alloc_entry_i]        <= 1'b0;
      end

      if (read_valid_i) begin
        entry_state_q[read_entry_i] <= EN_READ;
        entry_slot_q[read_entry_i]  <= read_slot_i;
        slot_state_q[read_slot_i]   <= SL_OWNED;
        slot_owner_q[read_slot_i]   <= read_entry_i;
      end

      if (fill_valid_i) begin
        entry_state_q[fill_entry_i] <= EN_FILLED;
        old_bad_q[fill_entry_i]     <= fill_bad;
        skip_q[fill_entry_i]        <= fill_skip;
        // stk_rmw gives the slot of a skipped scrub back by itself, from the
        // rmw_done cycle on
        if (fill_skip) begin
          slot_state_q[entry_slot_q[fill_entry_i]] <= SL_RELEASED;
        end
      end

      if (write_valid_i) begin
        entry_state_q[write_entry_i] <= EN_WRITTEN;
        written_age_q[write_entry_i] <= '0;
      end

      if (rmw_free_ok) begin
        slot_state_q[rmw_free.slot[SLOT_IDX_W-1:0]] <= SL_FREE;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // An entry is enqueued only when free. A partial write or scrub reads once
  // into a free slot, its old line returns once after the read, and its write
  // issues only after rmw_done. A plain write issues from the cycle after its
  // enqueue. WL is static and within the LATENCY range.

  logic [6:0] env_legal;
  logic [4:0] wl_q;
  logic       first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
    wl_q          <= wl_i;
  end

  always_comb begin
    env_legal[0] = !alloc_valid_i || (entry_state_q[alloc_entry_i] == EN_FREE &&
                   32'(alloc_entry_i) < QUEUE_DEPTH && (!alloc_scrub_i || alloc_partial_i));
    env_legal[1] = !read_valid_i || (entry_state_q[read_entry_i] == EN_RMW &&
                   32'(read_slot_i) < RMW_SLOTS && slot_state_q[read_slot_i] == SL_FREE);
    env_legal[2] = !fill_valid_i || (entry_state_q[fill_entry_i] == EN_READ);
    env_legal[3] = !write_valid_i || (entry_state_q[write_entry_i] == EN_WRITE) ||
                   (entry_state_q[write_entry_i] == EN_MERGED);
    env_legal[4] = (32'(wl_i) >= WL_LOW) && (32'(wl_i) <= WL_HIGH) &&
                   (first_cycle_q || (wl_i == wl_q));
    // one event per entry in a cycle
    env_legal[5] = !(alloc_valid_i && ((read_valid_i && read_entry_i == alloc_entry_i) ||
                     (fill_valid_i && fill_entry_i == alloc_entry_i) ||
                     (write_valid_i && write_entry_i == alloc_entry_i)));
    env_legal[6] = !(read_valid_i && fill_valid_i && read_entry_i == fill_entry_i);
  end

`ifdef FORMAL
  always_comb begin
    assume (env_legal == '1);
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
  end
`else
  a_env_legal :
  assert property (@(posedge clk_i) !rst_ni || (env_legal == '1));
`endif

  // ==========================================================================
  // Old-data slots
  // ==========================================================================
  // A slot is owned from its read until stk_rmw releases it. The release
  // must come after the buffer read of the owner's write, which falls in
  // cycle W + WL - 3, and exactly in cycle W + WL - 2 together with the
  // write-buffer line. A slot whose scrub was skipped must come back within
  // SKIP_WAIT_LIMIT cycles.

  // The age of a written entry is 0 in cycle W + 1
  logic [  RMW_SLOTS-1:0] write_release_due;
  logic [QUEUE_DEPTH-1:0] line_release_due;
  age_t                   skip_wait_q       [RMW_SLOTS];

  always_comb begin
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      line_release_due[e] = (entry_state_q[e] == EN_WRITTEN) &&
                            (32'(written_age_q[e]) + 3 == 32'(wl_i));
    end
    for (int unsigned s = 0; s < RMW_SLOTS; s++) begin
      write_release_due[s] = (slot_state_q[s] == SL_OWNED) &&
                             line_release_due[slot_owner_q[s]] && entry_rmw_q[slot_owner_q[s]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < RMW_SLOTS; s++) begin
        skip_wait_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < RMW_SLOTS; s++) begin
        if (slot_state_q[s] != SL_RELEASED || (rmw_free_ok && 32'(rmw_free.slot) == s)) begin
          skip_wait_q[s] <= '0;
        end else if (skip_wait_q[s] != '1) begin
          skip_wait_q[s] <= skip_wait_q[s] + 1'b1;
        end
      end
    end
  end

  a_release_range :
  assert property (@(posedge clk_i) !rst_ni || !rmw_free.valid || rmw_free_ok);
  a_release_owned :
  assert property (@(posedge clk_i) !rst_ni || !rmw_free_ok ||
                   write_release_due[rmw_free.slot[SLOT_IDX_W-1:0]] ||
                   (slot_state_q[rmw_free.slot[SLOT_IDX_W-1:0]] == SL_RELEASED));
  a_line_free_range :
  assert property (@(posedge clk_i) !rst_ni || !wbuf_free.valid || wbuf_free_ok);

  for (genvar s = 0; s < RMW_SLOTS; s++) begin : g_slot
    a_release_at_write :
    assert property (@(posedge clk_i) !rst_ni || !write_release_due[s] ||
                     (rmw_free_ok && 32'(rmw_free.slot) == s));
    a_skip_release :
    assert property (@(posedge clk_i) !rst_ni || (32'(skip_wait_q[s]) <= SKIP_WAIT_LIMIT));
  end

  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_entry
    a_line_release :
    assert property (@(posedge clk_i) !rst_ni ||
                     (line_release_due[e] == (wbuf_free_ok && 32'(wbuf_free.entry) == e)));
  end

  // ==========================================================================
  // Merge result and poison
  // ==========================================================================
  // rmw_done follows every fill with the datasheet's skip rule. At the WR,
  // wr_poison reports the old line's state, and WL cycles later the codeword
  // is poisoned exactly when the write is an RMW whose old line was
  // uncorrectable, poison or missing. A codeword is poisoned when its check
  // bytes differ from those of its data by the poison pattern.

  logic [QUEUE_DEPTH-1:0] filled;
  logic [       WL_MAX:0] word_due_q;
  logic [       WL_MAX:0] word_bad_q;
  logic                   write_bad;

  always_comb begin
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      filled[e] = (entry_state_q[e] == EN_FILLED);
    end
  end

  assign write_bad = write_valid_i && entry_rmw_q[write_entry_i] && old_bad_q[write_entry_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_due_q <= '0;
      word_bad_q <= '0;
    end else begin
      word_due_q <= {word_due_q[WL_MAX-1:0], write_valid_i};
      word_bad_q <= {word_bad_q[WL_MAX-1:0], write_bad};
    end
  end

  a_done :
  assert property (@(posedge clk_i) !rst_ni || (rmw_done.valid == (filled != '0)));
  a_wr_poison :
  assert property (@(posedge clk_i) !rst_ni || (wr_poison == write_bad));
  a_word_due :
  assert property (@(posedge clk_i) !rst_ni || (phy_wdata.valid == word_due_q[wl_i-1'b1]));

  // merge register, one cycle ahead of the codeword
  a_merge_due :
  assert property (@(posedge clk_i) !rst_ni || (dut.merge_valid_q == word_due_q[wl_i-5'd2]));
  a_merge_poison :
  assert property (@(posedge clk_i) !rst_ni || !dut.merge_valid_q ||
                   (dut.merge_poison_q == word_bad_q[wl_i-5'd2]));

  if (WORD_CHECK) begin : g_word
    stk_ecc_pkg::gf_syndrome_t word_check;
    stk_ecc_pkg::gf_syndrome_t data_check;

    always_comb begin
      word_check = phy_wdata.data[WORD_W-1:DATA_W];
      for (int unsigned j = 0; j < stk_ecc_pkg::CHECK_LANES; j++) begin
        data_check[j] = '0;
        for (int unsigned i = 0; i < stk_ecc_pkg::DATA_LANES; i++) begin
          data_check[j] ^= stk_ecc_pkg::gf_mul(phy_wdata.data[i*8+:8], stk_ecc_pkg::ENC_COEF[i][j]);
        end
      end
    end

    a_word_poison :
    assert property (@(posedge clk_i) !rst_ni || !phy_wdata.valid ||
                     ((word_check ^ data_check) ==
                      (word_bad_q[wl_i-1'b1] ? stk_ecc_pkg::POISON_CHECK : '0)));
  end

  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_done
    a_done_entry :
    assert property (@(posedge clk_i) !rst_ni || !filled[e] ||
                     (32'(rmw_done.entry) == e && rmw_done.skip == skip_q[e]));
  end

  // ---- Strengthening invariants ---------------------------------------------------
  // They tie the old-data flags, the skip mask, the issue delay line and the
  // buffer read register to the harness's record of each entry and slot,
  // so that an induction step starts only from a state that a run reaches.

  // stages of the issue delay line from WL_MIN = 4 to WL_MAX
  localparam int unsigned DELAY_STAGES = WL_MAX - 4 + 1;

  logic [QUEUE_DEPTH-1:0] entry_holds_slot;
  logic [QUEUE_DEPTH-1:0] entry_filled;

  always_comb begin
    for (int unsigned e = 0; e < QUEUE_DEPTH; e++) begin
      entry_filled[e] = (entry_state_q[e] == EN_FILLED) || (entry_state_q[e] == EN_MERGED) ||
                        (entry_state_q[e] == EN_WRITTEN);
      entry_holds_slot[e] = entry_rmw_q[e] && ((entry_state_q[e] == EN_READ) ||
                            (entry_filled[e] && !skip_q[e]));
    end
  end

  for (genvar e = 0; e < QUEUE_DEPTH; e++) begin : g_inv_entry
    h_entry_slot :
    assert property (@(posedge clk_i) !rst_ni || !entry_holds_slot[e] ||
                     (slot_state_q[entry_slot_q[e]] == SL_OWNED &&
                      32'(slot_owner_q[entry_slot_q[e]]) == e));
    h_skip_slot :
    assert property (@(posedge clk_i) !rst_ni || !(entry_state_q[e] == EN_FILLED && skip_q[e]) ||
                     (slot_state_q[entry_slot_q[e]] == SL_RELEASED));
    h_scrub :
    assert property (@(posedge clk_i) !rst_ni || (entry_state_q[e] == EN_FREE) ||
                     (dut.scrub_q[e] == entry_scrub_q[e] && (!entry_scrub_q[e] || entry_rmw_q[e])));
    h_plain :
    assert property (@(posedge clk_i) !rst_ni || (entry_state_q[e] == EN_FREE) ||
                     (entry_state_q[e] == EN_WRITTEN) ||
                     (entry_rmw_q[e] == (entry_state_q[e] != EN_WRITE)));
    h_entry_state :
    assert property (@(posedge clk_i) !rst_ni || (entry_state_q[e] != 3'd7));
    h_skip_scrub :
    assert property (@(posedge clk_i) !rst_ni || !skip_q[e] || (entry_scrub_q[e] &&
                     entry_state_q[e] != EN_MERGED && entry_state_q[e] != EN_WRITTEN));
    // a written entry is at the stage its age gives, until its release
    h_written :
    assert property (@(posedge clk_i) !rst_ni || (entry_state_q[e] != EN_WRITTEN) ||
                     ((32'(written_age_q[e]) + 3 <= 32'(wl_i)) &&
                      word_due_q[written_age_q[e][4:0]] &&
                      (word_bad_q[written_age_q[e][4:0]] == (entry_rmw_q[e] && old_bad_q[e])) &&
                      ((32'(written_age_q[e]) + 3 == 32'(wl_i)) ?
                       (dut.read_q.valid && 32'(dut.read_q.entry) == e) :
                       (dut.delay_q[wl_i-5'd4-written_age_q[e][4:0]].valid &&
                        32'(dut.delay_q[wl_i-5'd4-written_age_q[e][4:0]].entry) == e))));
  end

  for (genvar s = 0; s < RMW_SLOTS; s++) begin : g_inv_slot
    logic [DATA_W:0] old_word;

    assign old_word = dut.u_old.g_flop.mem[s];

    h_slot_owner :
    assert property (@(posedge clk_i) !rst_ni || (slot_state_q[s] != SL_OWNED) ||
                     (32'(entry_slot_q[slot_owner_q[s]]) == s && entry_rmw_q[slot_owner_q[s]] &&
                      (entry_state_q[slot_owner_q[s]] == EN_READ ||
                       (entry_filled[slot_owner_q[s]] && !skip_q[slot_owner_q[s]]))));
    h_slot_poison :
    assert property (@(posedge clk_i) !rst_ni || (slot_state_q[s] != SL_OWNED) ||
                     !entry_filled[slot_owner_q[s]] ||
                     (dut.old_poison_q[s] == old_bad_q[slot_owner_q[s]] &&
                      old_word[DATA_W] == old_bad_q[slot_owner_q[s]]));
    h_slot_state :
    assert property (@(posedge clk_i) !rst_ni || (slot_state_q[s] != 2'd3));
    h_skip_pending :
    assert property (@(posedge clk_i) !rst_ni ||
                     (dut.skip_free_q[s] == (slot_state_q[s] == SL_RELEASED)));
  end

  for (genvar i = 0; i < DELAY_STAGES; i++) begin : g_inv_stage
    h_stage :
    assert property (@(posedge clk_i) !rst_ni ||
                     ((i + 4 > 32'(wl_i)) ? !dut.delay_q[i].valid :
                      (dut.delay_q[i].valid == word_due_q[wl_i-5'd4-5'(i)])));
    h_stage_entry :
    assert property (@(posedge clk_i) !rst_ni || !dut.delay_q[i].valid ||
                     ((32'(dut.delay_q[i].entry) < QUEUE_DEPTH) &&
                      entry_state_q[dut.delay_q[i].entry[IDX_W-1:0]] == EN_WRITTEN &&
                      32'(written_age_q[dut.delay_q[i].entry[IDX_W-1:0]]) + 4 + i == 32'(wl_i) &&
                      dut.delay_q[i].rmw == entry_rmw_q[dut.delay_q[i].entry[IDX_W-1:0]] &&
                      32'(dut.delay_q[i].rmw_slot) ==
                      32'(entry_slot_q[dut.delay_q[i].entry[IDX_W-1:0]])));
  end

  h_read :
  assert property (@(posedge clk_i) !rst_ni || (dut.read_q.valid == word_due_q[wl_i-5'd3]));
  h_read_entry :
  assert property (@(posedge clk_i) !rst_ni || !dut.read_q.valid ||
                   ((32'(dut.read_q.entry) < QUEUE_DEPTH) &&
                    entry_state_q[dut.read_q.entry[IDX_W-1:0]] == EN_WRITTEN &&
                    32'(written_age_q[dut.read_q.entry[IDX_W-1:0]]) + 3 == 32'(wl_i) &&
                    dut.read_q.rmw == entry_rmw_q[dut.read_q.entry[IDX_W-1:0]] &&
                    32'(dut.read_q.rmw_slot) == 32'(entry_slot_q[dut.read_q.entry[IDX_W-1:0]])));
  h_read_poison :
  assert property (@(posedge clk_i) !rst_ni || !dut.read_q.valid ||
                   ((dut.read_q.rmw && dut.old_rd_data[DATA_W]) == word_bad_q[wl_i-5'd3]));
  h_skip_wait :
  assert property (@(posedge clk_i) !rst_ni || (skip_wait_q[0] <= 1) && (skip_wait_q[RMW_SLOTS-1] <= 1));

  // ---- Reachability -------------------------------------------------------------

  c_poisoned_word :
  cover property (@(posedge clk_i) rst_ni && phy_wdata.valid && word_bad_q[wl_i-1'b1]);
  c_good_rmw_word :
  cover property (@(posedge clk_i) rst_ni && phy_wdata.valid && !word_bad_q[wl_i-1'b1] &&
                  dut.merge_valid_q && (rmw_free_ok || !rmw_free.valid));
  c_skip_release :
  cover property (@(posedge clk_i) rst_ni && rmw_free_ok &&
                  (slot_state_q[rmw_free.slot[SLOT_IDX_W-1:0]] == SL_RELEASED));
  c_skip_waits :
  cover property (@(posedge clk_i) rst_ni && (skip_wait_q[0] != '0));
  c_slots_busy :
  cover property (@(posedge clk_i) rst_ni && (slot_state_q[0] != SL_FREE) &&
                  (slot_state_q[RMW_SLOTS-1] != SL_FREE) && write_valid_i);
  c_slot_reused :
  cover property (@(posedge clk_i) rst_ni && read_valid_i && rmw_free_ok &&
                  (rmw_free.slot[SLOT_IDX_W-1:0] != read_slot_i));

endmodule
