// ============================================================================
// stk_poison_rec.sv
// Per-channel directory of lines stored poisoned
// ============================================================================

module stk_poison_rec #(
    parameter  int unsigned DEPTH     = 16,
    parameter  int unsigned MAX_READS = 64,
    localparam int unsigned COUNT_W   = $clog2(DEPTH + 1)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 rd_issue_i,
    input  logic                                 wr_issue_i,
    input  logic                                 wr_poison_i,
    input  stk_pkg::stk_line_loc_t               cmd_loc_i,
    input  logic                                 rd_return_i,
    input  stk_pkg::stk_line_loc_t               rd_return_loc_i,
    output logic                                 rd_hit_o,
    input  stk_pkg::stk_ecc_evt_t                ecc_evt_i,
    output logic                                 overflow_o,
    output logic                   [COUNT_W-1:0] count_o
);

  import stk_pkg::*;

  typedef logic [DEPTH-1:0] slot_vec_t;

  slot_vec_t     valid_q;
  stk_line_loc_t loc_q       [DEPTH];
  logic          overflow_q;

  // ---- Command register ------------------------------------------------------
  // The column command is taken one cycle late, which keeps the comparators
  // off the column picker's path. Every command is delayed alike, so the
  // record still follows command order.

  logic          rd_issue_q;
  logic          wr_issue_q;
  logic          wr_poison_q;
  stk_line_loc_t cmd_loc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_issue_q  <= 1'b0;
      wr_issue_q  <= 1'b0;
      wr_poison_q <= 1'b0;
      cmd_loc_q   <= '0;
    end else begin
      rd_issue_q  <= rd_issue_i;
      wr_issue_q  <= wr_issue_i;
      wr_poison_q <= wr_poison_i;
      cmd_loc_q   <= cmd_loc_i;
    end
  end

  // ---- Matches ---------------------------------------------------------------

  slot_vec_t cmd_match;
  slot_vec_t scrub_match;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      cmd_match[i]   = valid_q[i] && (loc_q[i] == cmd_loc_q);
      scrub_match[i] = valid_q[i] && (loc_q[i] == ecc_evt_i.loc);
    end
  end

  // ---- Requested changes -----------------------------------------------------
  // A scrub result inserts the lines that its read saw poisoned or
  // uncorrectable. A scrub blocks every host write to its line until this
  // result, so no column write to that line can meet the insert.

  logic scrub_bad;
  logic wr_insert;
  logic wr_remove;
  logic scrub_insert;
  logic same_line;

  assign scrub_bad = (ecc_evt_i.status.ecc_class == ECC_POISON)
                   || (ecc_evt_i.status.ecc_class == ECC_UNCORRECTABLE);

  assign same_line = (cmd_loc_q == ecc_evt_i.loc);
  assign wr_insert = wr_issue_q && wr_poison_q && !(|cmd_match);
  assign wr_remove = wr_issue_q && !wr_poison_q;
  assign scrub_insert = ecc_evt_i.valid && ecc_evt_i.scrub && !ecc_evt_i.missing
                      && !ecc_evt_i.record && scrub_bad && !(|scrub_match)
                      && !(wr_insert && same_line);

  // ---- Free slots ------------------------------------------------------------
  // The column write takes the lowest free slot and the scrub insert the
  // highest, so both fit in one cycle while two slots are free.

  slot_vec_t free;
  slot_vec_t low_free;
  slot_vec_t high_free;
  slot_vec_t wr_slot;
  slot_vec_t scrub_slot;
  logic      wr_lost;
  logic      scrub_lost;

  assign free     = ~valid_q;
  assign low_free = free & (~free + 1'b1);

  always_comb begin
    high_free = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (free[i]) begin
        high_free = '0;
        high_free[i] = 1'b1;
      end
    end
  end

  assign wr_slot    = wr_insert ? low_free : '0;
  assign wr_lost    = wr_insert && (free == '0);
  assign scrub_slot = (scrub_insert && ((high_free & wr_slot) == '0)) ? high_free : '0;
  assign scrub_lost = scrub_insert && (scrub_slot == '0);

  // ---- Directory -------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      overflow_q <= 1'b0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        loc_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (wr_slot[i]) begin
          valid_q[i] <= 1'b1;
          loc_q[i]   <= cmd_loc_q;
        end else if (scrub_slot[i]) begin
          valid_q[i] <= 1'b1;
          loc_q[i]   <= ecc_evt_i.loc;
        end else if (wr_remove && cmd_match[i]) begin
          valid_q[i] <= 1'b0;
        end
      end
      if (wr_lost || scrub_lost) begin
        overflow_q <= 1'b1;
      end
    end
  end

  assign overflow_o = overflow_q;

  always_comb begin
    count_o = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      count_o = count_o + COUNT_W'(valid_q[i]);
    end
  end

  // ---- Read lookup -----------------------------------------------------------
  // Reads look the record up at their RD, which keeps the record in DRAM
  // command order. The hit waits here until the read's tag is popped, RL
  // cycles later, and reads return in issue order.

  logic hit_full;
  logic hit_empty;

  /* verilator lint_off PINCONNECTEMPTY */
  stk_fifo #(
      .data_t(logic),
      .DEPTH (MAX_READS)
  ) u_hits (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rd_issue_q),
      .push_data_i(|cmd_match),
      .full_o     (hit_full),
      .pop_i      (rd_return_i),
      .pop_data_o (rd_hit_o),
      .empty_o    (hit_empty),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  logic [DEPTH-1:0] loc_dup;

  always_comb begin
    loc_dup = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      for (int unsigned j = i + 1; j < DEPTH; j++) begin
        if (valid_q[i] && valid_q[j] && (loc_q[i] == loc_q[j])) begin
          loc_dup[i] = 1'b1;
        end
      end
    end
  end

  // The line taken from the command and bank state must be the one the
  // scheduler records in the read's tag
  stk_line_loc_t issued_loc;

  /* verilator lint_off PINCONNECTEMPTY */
  stk_fifo #(
      .data_t(stk_line_loc_t),
      .DEPTH (MAX_READS)
  ) u_issued_loc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rd_issue_q),
      .push_data_i(cmd_loc_q),
      .full_o     (),
      .pop_i      (rd_return_i),
      .pop_data_o (issued_loc),
      .empty_o    (),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  a_lookup_line_is_tag_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_return_i |-> (issued_loc == rd_return_loc_i));
  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rd_issue_q && wr_issue_q));
  a_no_duplicate_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) loc_dup == '0);
  a_hit_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_issue_q |-> !hit_full);
  a_hit_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_return_i |-> !hit_empty);
  a_slots_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_slot & scrub_slot) == '0);
  a_overflow_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow_q |=> overflow_q);
`endif

endmodule
