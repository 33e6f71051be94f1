// ============================================================================
// stk_sched_policy.sv
// Entry ages, batch direction and activate window
// ============================================================================

module stk_sched_policy
  import stk_pkg::*;
#(
    parameter  int unsigned DEPTH   = 64,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  stk_sched_cfg_t             cfg_i,
    input  logic           [      7:0] t_faw_i,
    // entry views
    input  logic           [DEPTH-1:0] enq_onehot_i,
    input  logic           [DEPTH-1:0] pend_i,
    input  logic           [DEPTH-1:0] lc_i,
    input  logic           [DEPTH-1:0] read_i,
    input  logic           [DEPTH-1:0] lc_miss_i,
    // issued commands
    input  logic                       wr_fire_i,
    input  logic                       act_fire_i,
    input  logic                       act_chosen_i,
    // policy state
    output logic           [DEPTH-1:0] aged_o,
    output logic                       write_mode_o,
    output logic                       act_hold_o
);

  localparam int unsigned AGE_MAX = (1 << AGE_CAP_W) - 1;
  localparam int unsigned BATCH_W = ENTRY_COUNT_W;
  localparam int unsigned WINDOW = 64;
  localparam int unsigned WINDOW_W = $clog2(WINDOW + 1);
  localparam int unsigned ACT_LIMIT = 3;

  // LC_PASS_MAX belongs to the bank reservation
  logic unused_pass_max;

  assign unused_pass_max = ^cfg_i.lc_pass_max;

  typedef logic [DEPTH-1:0] entry_vec_t;

  // ==========================================================================
  // Entry ages
  // ==========================================================================

  logic       [AGE_CAP_W-1:0] age_q      [DEPTH];
  entry_vec_t                 aged_q;
  entry_vec_t                 aged_next;
  entry_vec_t                 lc_late;
  logic                       lc_force_q;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      logic [AGE_CAP_W-1:0] cap;
      cap = lc_i[i] ? cfg_i.age_cap_lc : (read_i[i] ? cfg_i.age_cap_rd : cfg_i.age_cap_wr);
      aged_next[i] = pend_i[i] && !enq_onehot_i[i] && (age_q[i] >= cap);
      lc_late[i] = pend_i[i] && lc_i[i] && read_i[i] && (age_q[i] >= cfg_i.lc_wait);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aged_q     <= '0;
      lc_force_q <= 1'b0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        age_q[i] <= '0;
      end
    end else begin
      aged_q     <= aged_next;
      lc_force_q <= |lc_late;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (enq_onehot_i[i]) begin
          age_q[i] <= '0;
        end else if (pend_i[i] && (32'(age_q[i]) != AGE_MAX)) begin
          age_q[i] <= age_q[i] + 1'b1;
        end
      end
    end
  end

  assign aged_o = aged_q;

  // ==========================================================================
  // Queue counts
  // ==========================================================================
  // Counted from registered state, so they trail the queue by one cycle.

  logic [COUNT_W-1:0] rd_count_q;
  logic [COUNT_W-1:0] wr_count_q;

  logic [COUNT_W-1:0] rd_count;
  logic [COUNT_W-1:0] wr_count;

  always_comb begin
    rd_count = '0;
    wr_count = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      rd_count = rd_count + COUNT_W'(pend_i[i] && read_i[i]);
      wr_count = wr_count + COUNT_W'(pend_i[i] && !read_i[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_count_q <= '0;
      wr_count_q <= '0;
    end else begin
      rd_count_q <= rd_count;
      wr_count_q <= wr_count;
    end
  end


  // ==========================================================================
  // Batch direction
  // ==========================================================================

  logic               write_mode_q;
  logic [BATCH_W-1:0] batch_q;
  logic               write_aged;
  logic               enter_write;
  logic               leave_write;

  assign write_aged = |(aged_q & ~read_i & pend_i);

  assign enter_write = (32'(wr_count_q) >= 32'(cfg_i.wr_high)) ||
      ((rd_count_q == '0) && (wr_count_q != '0)) || write_aged;

  assign leave_write = (wr_count_q == '0) ||
      ((32'(wr_count_q) <= 32'(cfg_i.wr_low)) && (batch_q >= cfg_i.wr_min_batch));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_mode_q <= 1'b0;
      batch_q      <= '0;
    end else begin
      if (lc_force_q) begin
        write_mode_q <= 1'b0;
      end else if (!write_mode_q && enter_write) begin
        write_mode_q <= 1'b1;
      end else if (write_mode_q && leave_write) begin
        write_mode_q <= 1'b0;
      end
      if (!write_mode_q) begin
        batch_q <= '0;
      end else if (wr_fire_i && (batch_q != '1)) begin
        batch_q <= batch_q + 1'b1;
      end
    end
  end

  assign write_mode_o = write_mode_q;

  // ==========================================================================
  // Activate window
  // ==========================================================================
  // act_hist_q[j] is set when an ACT issued j + 1 cycles ago. A row command
  // chosen now issues next cycle at the earliest, so an ACT of k cycles before
  // that issue cycle lies in its four-activate window while 4k - 3 < T_FAW,
  // that is for k up to (T_FAW + 2) / 4. The registered ACT is k = 1 and is
  // counted whether or not it issues, which keeps readiness off this path.

  logic [  WINDOW-1:0] act_hist_q;
  logic [  WINDOW-1:0] act_hist_next;
  logic [  WINDOW-1:0] window_mask_q;
  logic [  WINDOW-1:0] window_mask;
  logic [WINDOW_W-1:0] window;
  logic [         1:0] acts_recent;
  logic [         1:0] acts_recent_q;
  logic                lc_waiting;

  assign window        = WINDOW_W'((10'(t_faw_i) + 10'd2) >> 2);
  assign act_hist_next = {act_hist_q[WINDOW-2:0], act_fire_i};

  // The oldest place never lies in a window of 64 cycles or less
  logic unused_hist_top;

  assign unused_hist_top = act_hist_q[WINDOW-1];

  always_comb begin
    for (int unsigned j = 0; j < WINDOW; j++) begin
      window_mask[j] = (32'(window) >= j + 2);
    end
  end

  // ACTs of the history that fall in the window of the next cycle's choice,
  // saturating at three. They are counted in groups of eight and then across
  // the groups, and registered, so the row choice sees a two-bit count.
  always_comb begin
    logic [1:0] group_count[WINDOW/8];
    acts_recent = '0;
    for (int unsigned g = 0; g < WINDOW / 8; g++) begin
      group_count[g] = '0;
      for (int unsigned k = 0; k < 8; k++) begin
        if (act_hist_next[g*8+k] && window_mask_q[g*8+k] && (group_count[g] != 2'd3)) begin
          group_count[g] = group_count[g] + 2'd1;
        end
      end
    end
    for (int unsigned g = 0; g < WINDOW / 8; g++) begin
      if ((3'(acts_recent) + 3'(group_count[g])) > 3'd3) begin
        acts_recent = 2'd3;
      end else begin
        acts_recent = acts_recent + group_count[g];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_hist_q    <= '0;
      window_mask_q <= '0;
      acts_recent_q <= '0;
    end else begin
      act_hist_q    <= act_hist_next;
      window_mask_q <= window_mask;
      acts_recent_q <= acts_recent;
    end
  end

  // Non-latency-class ACTs stop while a latency-class miss waits and three
  // ACTs are already in the window, so the fourth stays free for it.
  assign lc_waiting = |(lc_miss_i & pend_i);
  assign act_hold_o = lc_waiting && ((32'(acts_recent_q) + 32'(act_chosen_i)) >= ACT_LIMIT);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_aged_was_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (aged_q & ~$past(pend_i)) == '0);
  a_batch_only_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_mode_q |=> batch_q == '0);
  a_lc_force_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lc_force_q |=> !write_mode_q);
  a_counts_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(rd_count_q) + 32'(wr_count_q) <= DEPTH);
`endif

endmodule
