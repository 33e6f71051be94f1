// ============================================================================
// stk_sched_cand.sv
// Column and row candidates with priority levels
// ============================================================================

module stk_sched_cand #(
    parameter int unsigned DEPTH = 64
) (
    input  logic             issue_enable_i,
    // entry state
    input  logic [DEPTH-1:0] pend_i,
    input  logic [DEPTH-1:0] settled_i,
    input  logic [DEPTH-1:0] dep_clear_i,
    input  logic [DEPTH-1:0] hit_i,
    input  logic [DEPTH-1:0] read_i,
    input  logic [DEPTH-1:0] rmw_i,
    input  logic [DEPTH-1:0] lc_i,
    input  logic [DEPTH-1:0] phase_read_i,
    input  logic [DEPTH-1:0] phase_wait_i,
    input  logic [DEPTH-1:0] phase_write_i,
    // policy
    input  logic [DEPTH-1:0] aged_i,
    input  logic             write_mode_i,
    input  logic             act_hold_i,
    input  logic [DEPTH-1:0] resv_col_block_i,
    input  logic [DEPTH-1:0] resv_row_block_i,
    // credits and per-entry bank views
    input  logic             credit_avail_i,
    input  logic             rmw_slot_avail_i,
    input  logic [DEPTH-1:0] rd_ok_i,
    input  logic [DEPTH-1:0] wr_ok_i,
    input  logic [DEPTH-1:0] col_masked_i,
    input  logic [DEPTH-1:0] row_masked_i,
    input  logic [DEPTH-1:0] bank_open_i,
    input  logic [DEPTH-1:0] bank_keep_i,
    input  logic [DEPTH-1:0] act_next_i,
    input  logic [DEPTH-1:0] pre_next_i,
    input  logic [DEPTH-1:0] group_busy_i,
    // requests to the selects
    output logic [DEPTH-1:0] col_request_o,
    output logic [      1:0] col_level_o     [DEPTH],
    output logic [DEPTH-1:0] row_request_o,
    output logic [      3:0] row_level_o     [DEPTH]
);

  typedef logic [DEPTH-1:0] entry_vec_t;

  // ==========================================================================
  // Column candidates
  // ==========================================================================

  localparam logic [1:0] LEVEL_AGED = 2'd3;
  localparam logic [1:0] LEVEL_LC = 2'd2;
  localparam logic [1:0] LEVEL_DIR = 2'd1;
  localparam logic [1:0] LEVEL_REST = 2'd0;

  entry_vec_t col_base;
  entry_vec_t col_want_rd;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      col_base[i] = issue_enable_i && pend_i[i] && settled_i[i] && dep_clear_i[i] && hit_i[i] &&
          !col_masked_i[i] && !resv_col_block_i[i];
      col_want_rd[i] = phase_read_i[i] && (rmw_i[i] ? rmw_slot_avail_i : credit_avail_i);
      col_request_o[i] = col_base[i] &&
          ((col_want_rd[i] && rd_ok_i[i]) || (phase_write_i[i] && wr_ok_i[i]));
    end
  end

  // ---- Column priority -------------------------------------------------------
  // Age-capped entries, latency-class reads, the batch direction, then the
  // rest. The level is formed from registered state only, and the column
  // select ranks by level and then by age.

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (aged_i[i]) begin
        col_level_o[i] = LEVEL_AGED;
      end else if (lc_i[i] && read_i[i]) begin
        col_level_o[i] = LEVEL_LC;
      end else if (write_mode_i ? phase_write_i[i] : phase_read_i[i]) begin
        col_level_o[i] = LEVEL_DIR;
      end else begin
        col_level_o[i] = LEVEL_REST;
      end
    end
  end

  // ==========================================================================
  // Row candidates
  // ==========================================================================
  // An entry asks for an ACT when its bank is closed, or for a PRE when its
  // bank is open on a row that no queued entry able to issue hits. An RMW read
  // asks for neither while no old-data slot is free, because it would take
  // the bank from the RMW write that holds the slot, and the two would trade
  // the row for ever.

  entry_vec_t row_cand;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      row_cand[i] = pend_i[i] && settled_i[i] && dep_clear_i[i] && !hit_i[i] &&
          !phase_wait_i[i] && !(rmw_i[i] && phase_read_i[i] && !rmw_slot_avail_i) &&
          !row_masked_i[i] && !resv_row_block_i[i] &&
          (bank_open_i[i] ? (!bank_keep_i[i] && pre_next_i[i]) :
                            (act_next_i[i] && !(act_hold_i && !lc_i[i])));
    end
  end

  assign row_request_o = row_cand;

  // ---- Row priority ----------------------------------------------------------
  // Latency class, age-capped, then for other entries a bank group other than
  // that of the registered ACT and then the batch direction. The row select
  // ranks by level and then by age, and urgent refresh is ahead of all of
  // these in the row picker. An ACT in the group of the registered ACT would
  // fall within T_RRD_L of it and be dropped, so another group goes first.
  // Latency-class and age-capped entries keep plain age order, so the wait
  // bound of the bank reservation is unchanged.

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      logic plain;
      logic in_direction;
      plain = !lc_i[i] && !aged_i[i];
      in_direction = write_mode_i ? phase_write_i[i] : phase_read_i[i];
      row_level_o[i] = {lc_i[i], aged_i[i], plain && !group_busy_i[i], plain && in_direction};
    end
  end

endmodule
