// ============================================================================
// stk_rfm_track.sv
// Aggressor table, window clears and bank summaries
// ============================================================================

module stk_rfm_track #(
    parameter  int unsigned NUM_BANKS     = stk_pkg::NUM_BANKS,
    parameter  int unsigned ENTRIES       = 8,
    localparam int unsigned BANK_W        = stk_pkg::stk_clog2(NUM_BANKS),
    localparam int unsigned ROW_W         = stk_pkg::ROW_W,
    localparam int unsigned PROG_W        = stk_rfm_pkg::PROG_W,
    localparam int unsigned THRESHOLD_W   = stk_rfm_pkg::THRESHOLD_W,
    localparam int unsigned WINDOW_LOG2_W = stk_rfm_pkg::WINDOW_LOG2_W
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic                             [  THRESHOLD_W-1:0]            threshold_i,
    input  logic                             [       PROG_W-1:0]            threshold_slack_i,
    input  logic                             [WINDOW_LOG2_W-1:0]            window_log2_i,
    input  logic                                                            act_i,
    input  logic                                                            drfm_i,
    input  logic                                                            refab_i,
    input  logic                                                            refpb_i,
    input  logic                             [       BANK_W-1:0]            bank_i,
    input  logic                             [        ROW_W-1:0]            row_i,
    input  stk_pkg::stk_tenant_t                                            tenant_i,
    output logic                             [    NUM_BANKS-1:0]            want_o,
    output logic                             [    NUM_BANKS-1:0]            held_o,
    output logic                             [    NUM_BANKS-1:0][ROW_W-1:0] row_o,
    output stk_rfm_pkg::stk_rfm_tenant_evt_t                                drfm_trigger_o,
    output logic                                                            est_saturated_o
);

  import stk_pkg::*;
  import stk_rfm_pkg::EST_W;
  import stk_rfm_pkg::REF_COUNT_W;
  import stk_rfm_pkg::EST_MAX;
  import stk_rfm_pkg::PROG_MAX;

  localparam int unsigned IDX_W = stk_clog2(ENTRIES);

  typedef logic [PROG_W-1:0] prog_t;
  typedef logic [EST_W-1:0] est_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [IDX_W-1:0] index_t;
  typedef logic [ENTRIES-1:0] entry_vec_t;
  typedef logic [REF_COUNT_W-1:0] ref_count_t;

  typedef struct packed {
    logic  valid;
    row_t  row;
    est_t  est;
    prog_t prog;
  } entry_t;

  typedef entry_t [ENTRIES-1:0] word_t;

  typedef struct packed {
    prog_t  prog;
    index_t index;
    row_t   row;
  } summary_t;

  // A summary with its threshold flags
  typedef struct packed {
    summary_t summary;
    logic     want;
    logic     held;
  } pick_t;

  localparam int unsigned TABLE_W = $bits(word_t);

  prog_t threshold;
  prog_t threshold_slack;

  assign threshold       = prog_t'(threshold_i);
  assign threshold_slack = threshold_slack_i;

  // ==========================================================================
  // Read stage
  // ==========================================================================

  logic                        table_cmd;
  logic                        upd_valid_q;
  logic                        upd_drfm_q;
  logic        [   BANK_W-1:0] upd_bank_q;
  row_t                        upd_row_q;
  stk_tenant_t                 upd_tenant_q;
  logic                        fwd_d;
  logic                        fwd_q;
  word_t                       fwd_word_q;
  word_t                       ram_word;
  word_t                       wr_word;
  logic        [NUM_BANKS-1:0] table_valid_q;

  assign table_cmd = act_i || drfm_i;
  assign fwd_d     = table_cmd && upd_valid_q && (upd_bank_q == bank_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q  <= 1'b0;
      upd_drfm_q   <= 1'b0;
      upd_bank_q   <= '0;
      upd_row_q    <= '0;
      upd_tenant_q <= '0;
      fwd_q        <= 1'b0;
    end else begin
      upd_valid_q <= table_cmd;
      fwd_q       <= fwd_d;
      if (table_cmd) begin
        upd_drfm_q   <= drfm_i;
        upd_bank_q   <= bank_i;
        upd_row_q    <= row_i;
        upd_tenant_q <= tenant_i;
      end
    end
  end

  // The RAM returns the old word for a read in the cycle of its write, so a
  // command that follows one to the same bank takes the written word from
  // this register instead.
  always_ff @(posedge clk_i) begin
    if (fwd_d) begin
      fwd_word_q <= wr_word;
    end
  end

  stk_ram_1r1w #(
      .DEPTH(NUM_BANKS),
      .WIDTH(TABLE_W)
  ) u_table (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (upd_valid_q),
      .wr_addr_i(upd_bank_q),
      .wr_data_i(wr_word),
      .rd_en_i  (table_cmd),
      .rd_addr_i(bank_i),
      .rd_data_o(ram_word)
  );

  // ==========================================================================
  // Update stage
  // ==========================================================================

  // ---- Old word --------------------------------------------------------------
  // A bank whose table was cleared reads as empty until its next write, so
  // the RAM is never read before it is written.

  word_t                    word;
  summary_t                 top;
  logic                     top_want;
  logic                     top_held;
  summary_t                 summary_q   [NUM_BANKS];
  logic     [NUM_BANKS-1:0] stored_want;
  logic     [NUM_BANKS-1:0] stored_held;

  always_comb begin
    word = '0;
    if (table_valid_q[upd_bank_q]) begin
      word = fwd_q ? fwd_word_q : ram_word;
    end
  end

  assign top      = summary_q[upd_bank_q];
  assign top_want = stored_want[upd_bank_q];
  assign top_held = stored_held[upd_bank_q];

  // ---- Entry terms -----------------------------------------------------------
  // Everything a result may need is formed per entry straight from the old
  // word, so that the late selection only picks among ready values.

  prog_t      [ENTRIES-1:0] prog;
  prog_t      [ENTRIES-1:0] prog_up;
  est_t       [ENTRIES-1:0] est_up;
  entry_vec_t               hit;
  entry_vec_t               free;
  entry_vec_t               ge_t;
  entry_vec_t               ge_ts;
  entry_vec_t               up_ge_t;
  entry_vec_t               up_ge_ts;
  entry_vec_t               up_gt_top;
  entry_vec_t               up_eq_top;
  entry_vec_t               est_full;
  entry_vec_t               before_top;

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    assign prog[i]      = word[i].valid ? word[i].prog : '0;
    assign prog_up[i]   = (prog[i] == PROG_MAX) ? PROG_MAX : prog[i] + 1'b1;
    assign est_up[i]    = (word[i].est == EST_MAX) ? EST_MAX : word[i].est + 1'b1;
    assign hit[i]       = word[i].valid && (word[i].row == upd_row_q);
    assign free[i]      = !word[i].valid;
    assign ge_t[i]      = (prog[i] >= threshold);
    assign ge_ts[i]     = (prog[i] >= threshold_slack);
    assign up_ge_t[i]   = (prog_up[i] >= threshold);
    assign up_ge_ts[i]  = (prog_up[i] >= threshold_slack);
    assign up_gt_top[i] = (prog_up[i] > top.prog);
    assign up_eq_top[i] = (prog_up[i] == top.prog);
    assign est_full[i]  = (est_up[i] == EST_MAX);
  end

  assign before_top = (entry_vec_t'(1) << top.index) - 1'b1;

  // ---- Entry order -----------------------------------------------------------
  // Pairwise compares instead of trees: est_first[i][j] when entry i comes
  // before entry j for eviction (smaller estimate, lower index on a tie), and
  // prog_first[i][j] when it comes before j for the summary (larger progress,
  // lower index on a tie). The pair below the diagonal reuses the compare
  // above it.

  logic [ENTRIES-1:0][ENTRIES-1:0] est_first;
  logic [ENTRIES-1:0][ENTRIES-1:0] prog_first;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (i < j) begin
          est_first[i][j]  = (word[i].est <= word[j].est);
          prog_first[i][j] = (prog[i] >= prog[j]);
        end else if (i > j) begin
          est_first[i][j]  = !(word[j].est <= word[i].est);
          prog_first[i][j] = !(prog[j] >= prog[i]);
        end else begin
          est_first[i][j]  = 1'b1;
          prog_first[i][j] = 1'b1;
        end
      end
    end
  end

  // ---- Choices ---------------------------------------------------------------

  entry_vec_t evict;
  entry_vec_t first_free;
  entry_vec_t second;
  entry_vec_t before_second;

  always_comb begin
    entry_vec_t lower_free;
    for (int i = 0; i < ENTRIES; i++) begin
      evict[i]  = &est_first[i];
      second[i] = (IDX_W'(i) != top.index);
      for (int j = 0; j < ENTRIES; j++) begin
        if (IDX_W'(j) != top.index) begin
          second[i] = second[i] && prog_first[i][j];
        end
      end
    end

    lower_free = '0;
    for (int i = 1; i < ENTRIES; i++) begin
      lower_free[i] = lower_free[i-1] || free[i-1];
    end
    first_free = free & ~lower_free;

    before_second = '0;
    for (int i = ENTRIES - 2; i >= 0; i--) begin
      before_second[i] = before_second[i+1] || second[i+1];
    end
  end

  // ---- Entry taken -----------------------------------------------------------

  logic       act_upd;
  logic       drfm_upd;
  logic       any_hit;
  logic       fill;
  entry_vec_t take;

  assign act_upd  = upd_valid_q && !upd_drfm_q;
  assign drfm_upd = upd_valid_q && upd_drfm_q;
  assign any_hit  = |hit;
  assign fill     = !any_hit && (free != '0);

  always_comb begin
    take = '0;
    if (act_upd) begin
      take = any_hit ? hit : (fill ? first_free : evict);
    end else if (drfm_upd) begin
      take = hit;
    end
  end

  // ---- Written word ----------------------------------------------------------

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      wr_word[i] = word[i];
      if (take[i]) begin
        wr_word[i].valid = 1'b1;
        wr_word[i].row   = upd_row_q;
        if (drfm_upd) begin
          wr_word[i].prog = '0;
        end else begin
          wr_word[i].est  = fill ? est_t'(1) : est_up[i];
          wr_word[i].prog = any_hit ? prog_up[i] : prog_t'(1);
        end
      end
    end
  end

  // ---- New summary -----------------------------------------------------------
  // The old summary is the bank's register. Only the taken entry changes, so
  // the new summary is the old one, the taken entry, or, when the taken entry
  // was the old summary and lost progress, the best of the other entries.

  index_t taken_index;
  index_t second_index;
  logic   take_is_top;
  logic   take_before_top;
  logic   take_before_second;
  pick_t  top_pick;
  pick_t  raised_pick;
  pick_t  one_pick;
  pick_t  zero_pick;
  pick_t  second_pick;
  pick_t  new_pick;

  always_comb begin
    taken_index  = '0;
    second_index = '0;
    raised_pick  = '0;
    second_pick  = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (take[i]) begin
        taken_index = taken_index | IDX_W'(i);
        raised_pick.summary.prog = raised_pick.summary.prog | prog_up[i];
      end
      if (second[i]) begin
        second_index = second_index | IDX_W'(i);
        second_pick.summary.prog = second_pick.summary.prog | prog[i];
        second_pick.summary.row = second_pick.summary.row | word[i].row;
      end
    end
    raised_pick.summary.index = taken_index;
    raised_pick.summary.row   = upd_row_q;
    raised_pick.want          = |(take & up_ge_t);
    raised_pick.held          = |(take & up_ge_ts);
    second_pick.summary.index = second_index;
    second_pick.want          = |(second & ge_t);
    second_pick.held          = |(second & ge_ts);
  end

  assign top_pick = '{summary: top, want: top_want, held: top_held};
  assign one_pick = '{
          summary: '{prog: prog_t'(1), index: taken_index, row: upd_row_q},
          want: (threshold <= prog_t'(1)),
          held: (threshold_slack <= prog_t'(1))
      };
  assign zero_pick = '{
          summary: '{prog: '0, index: taken_index, row: upd_row_q},
          want: (threshold == '0),
          held: (threshold_slack == '0)
      };

  assign take_is_top = take[top.index];
  assign take_before_top = |(take & before_top);
  assign take_before_second = |(take & before_second);

  always_comb begin
    logic raised_wins;
    logic one_beats_top;
    logic one_beats_second;
    logic zero_beats_second;
    raised_wins = take_is_top || |(take & up_gt_top) || (|(take & up_eq_top) && take_before_top);
    one_beats_top = (top.prog == '0) || ((top.prog == prog_t'(1)) && take_before_top);
    one_beats_second = (second_pick.summary.prog == '0) ||
        ((second_pick.summary.prog == prog_t'(1)) && take_before_second);
    zero_beats_second = (second_pick.summary.prog == '0) && take_before_second;

    new_pick = top_pick;
    if (take != '0) begin
      if (drfm_upd) begin
        if (take_is_top) begin
          new_pick = zero_beats_second ? zero_pick : second_pick;
        end
      end else if (any_hit) begin
        if (raised_wins) begin
          new_pick = raised_pick;
        end
      end else if (take_is_top) begin
        new_pick = one_beats_second ? one_pick : second_pick;
      end else if (one_beats_top) begin
        new_pick = one_pick;
      end
    end
  end

  // ---- Events ----------------------------------------------------------------
  // A new entry starts its row at one from nothing, so it crosses only a
  // threshold of one.

  logic crossed;

  assign crossed               = any_hit ? |(take & ~ge_t & up_ge_t) : (threshold == prog_t'(1));

  assign drfm_trigger_o.valid  = act_upd && crossed;
  assign drfm_trigger_o.tenant = upd_tenant_q;
  assign est_saturated_o       = act_upd && !fill && |(take & est_full);

  // ==========================================================================
  // Windows and bank state
  // ==========================================================================

  ref_count_t                 window_last;
  logic       [NUM_BANKS-1:0] clear;

  assign window_last = ref_count_t'((32'(1) << window_log2_i) - 1);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    ref_count_t ref_count_q;
    logic       refresh;
    logic       window_end;
    logic       upd_mine;

    // A count left past a shortened window ends it at the next refresh
    assign refresh    = refab_i || (refpb_i && (bank_i == BANK_W'(b)));
    assign window_end = (ref_count_q >= window_last);
    assign clear[b]   = refresh && window_end;
    assign upd_mine   = upd_valid_q && (upd_bank_q == BANK_W'(b));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ref_count_q <= '0;
      end else if (refresh) begin
        ref_count_q <= window_end ? '0 : ref_count_q + 1'b1;
      end
    end

    // The clear wins over the update of an earlier command in this cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        table_valid_q[b] <= 1'b0;
        summary_q[b]     <= '0;
      end else if (clear[b]) begin
        table_valid_q[b] <= 1'b0;
        summary_q[b]     <= '0;
      end else if (upd_mine) begin
        table_valid_q[b] <= 1'b1;
        summary_q[b]     <= new_pick.summary;
      end
    end

    // ---- Summary of the commands up to the last cycle ----------------------
    assign stored_want[b] = (summary_q[b].prog >= threshold);
    assign stored_held[b] = (summary_q[b].prog >= threshold_slack);
    assign want_o[b]      = upd_mine ? new_pick.want : stored_want[b];
    assign held_o[b]      = upd_mine ? new_pick.held : stored_held[b];
    assign row_o[b]       = upd_mine ? new_pick.summary.row : summary_q[b].row;
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  // Summary of a whole word, as the datasheet defines it
  function automatic summary_t reference(input word_t table_word);
    summary_t result;
    result = '0;
    result.row = table_word[0].row;
    for (int i = 0; i < ENTRIES; i++) begin
      if (table_word[i].valid && (table_word[i].prog > result.prog)) begin
        result.prog  = table_word[i].prog;
        result.index = IDX_W'(i);
        result.row   = table_word[i].row;
      end
    end
    return result;
  endfunction

  function automatic logic rows_unique(input word_t table_word);
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (table_word[i].valid && table_word[j].valid &&
            (table_word[i].row == table_word[j].row)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic free_zero(input word_t table_word);
    for (int i = 0; i < ENTRIES; i++) begin
      if (!table_word[i].valid && (table_word[i] != '0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic est_kept(input word_t old_word, input word_t new_word);
    for (int i = 0; i < ENTRIES; i++) begin
      if (new_word[i].est < old_word[i].est) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  summary_t reference_old;
  summary_t reference_new;

  always_comb begin
    reference_old = reference(word);
    reference_new = reference(wr_word);
  end

  a_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ENTRIES >= 2);
  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {act_i, drfm_i, refab_i, refpb_i}
  ));
  a_read_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (table_cmd || refpb_i) |-> (32'(bank_i) < NUM_BANKS));
  a_one_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_q |-> $onehot0(hit));
  a_act_takes_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) act_upd |-> $onehot(take));
  a_summary_old :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_q |-> (top == reference_old));
  a_summary_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      upd_valid_q |-> (new_pick.summary == reference_new));
  a_flags_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      upd_valid_q |-> ((new_pick.want == (reference_new.prog >= threshold)) &&
                       (new_pick.held == (reference_new.prog >= threshold_slack))));
  a_rows_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_q |-> rows_unique(wr_word));
  a_free_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_q |-> free_zero(wr_word));
  a_est_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_q |-> est_kept(word, wr_word));
  a_no_x :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {want_o, held_o, row_o, drfm_trigger_o, est_saturated_o}
  ));

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry_check
    a_prog_no_wrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (act_upd && hit[i]) |->
        ((wr_word[i].prog > word[i].prog) || (wr_word[i].prog == PROG_MAX)));
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    a_clear_empties :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        clear[b] |=> (!table_valid_q[b] && (summary_q[b] == '0)));
  end
`endif

endmodule
