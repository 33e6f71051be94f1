// ============================================================================
// stk_sched_resv.sv
// Bank reservation for the oldest age-capped entry
// ============================================================================

module stk_sched_resv
  import stk_pkg::*;
#(
    parameter int unsigned DEPTH = 64
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [LC_PASS_W-1:0] lc_pass_max_i,
    // oldest age-capped entry and the age matrix
    input  logic [    DEPTH-1:0] oldest_aged_i,
    input  logic [    DEPTH-1:0] first_i         [DEPTH],
    input  logic [    DEPTH-1:0] enq_onehot_i,
    // entry views
    input  logic [    DEPTH-1:0] pend_i,
    input  logic [BANK_ID_W-1:0] bank_i          [DEPTH],
    input  logic [    DEPTH-1:0] lc_i,
    input  logic [    DEPTH-1:0] hit_i,
    input  logic [    DEPTH-1:0] rmw_i,
    input  logic [    DEPTH-1:0] phase_read_i,
    input  logic [    DEPTH-1:0] phase_wait_i,
    input  logic [    DEPTH-1:0] phase_write_i,
    input  logic [    DEPTH-1:0] bank_open_i,
    input  logic                 rmw_slot_avail_i,
    // passes by latency-class entries
    input  logic [    DEPTH-1:0] col_grant_i,
    input  logic                 row_pass_fire_i,
    // blocks
    output logic [    DEPTH-1:0] col_block_o,
    output logic [    DEPTH-1:0] row_block_o,
    output logic [    DEPTH-1:0] row_pass_o
);

  typedef logic [DEPTH-1:0] entry_vec_t;

  // ==========================================================================
  // Reserved entry
  // ==========================================================================

  logic                       valid_q;
  entry_vec_t                 onehot_q;
  logic       [BANK_ID_W-1:0] bank_q;
  entry_vec_t                 younger_q;
  logic       [LC_PASS_W-1:0] passes_q;
  logic       [LC_PASS_W-1:0] passes_next;
  logic                       pass_ok_q;

  logic                       active;
  logic                       load;
  logic       [BANK_ID_W-1:0] load_bank;
  entry_vec_t                 load_younger;

  assign active = valid_q && ((onehot_q & pend_i) != '0);
  assign load   = !active && (oldest_aged_i != '0);

  // Entry j is younger than r when r came first. The matrix keeps only the
  // bits above the diagonal, so the pair is read from whichever side holds it.
  always_comb begin
    load_bank = '0;
    for (int unsigned r = 0; r < DEPTH; r++) begin
      if (oldest_aged_i[r]) begin
        load_bank = load_bank | bank_i[r];
      end
    end
  end

  for (genvar j = 0; j < DEPTH; j++) begin : g_younger
    logic younger;

    always_comb begin
      younger = 1'b0;
      for (int r = 0; r < DEPTH; r++) begin
        if (oldest_aged_i[r] && (int'(j) > r)) begin
          younger = younger | first_i[r][j];
        end else if (oldest_aged_i[r] && (int'(j) < r)) begin
          younger = younger | !first_i[j][r];
        end
      end
    end

    assign load_younger[j] = younger;
  end

  // ---- Reserved entry needs ---------------------------------------------------

  logic needs_act;
  logic rmw_read;
  logic slot_wait;
  logic pass_ok;

  // pass_ok_q is registered to keep LC_PASS_MAX off the column path
  assign pass_ok   = pass_ok_q;

  assign needs_act = |(onehot_q & ~hit_i & ~phase_wait_i);
  assign rmw_read  = |(onehot_q & rmw_i & phase_read_i);
  assign slot_wait = rmw_read && !rmw_slot_avail_i;

  // ==========================================================================
  // Blocks
  // ==========================================================================
  // Younger entries of the reserved bank issue no column or row command, and
  // while the reserved entry needs an ACT no younger entry activates any
  // bank. An RMW read blocks younger RMW reads everywhere, so the next free
  // old-data slot goes to it. Latency-class entries pass until passes_q
  // reaches LC_PASS_MAX, except an RMW read while the reserved RMW read waits,
  // because a pass that took the last slot would hold it for its whole RMW.
  // RMW writes keep their old-data slots moving while the reserved RMW read
  // waits for one.

  entry_vec_t col_scope;
  entry_vec_t row_scope;
  entry_vec_t exempt;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      logic same_bank;
      same_bank = (bank_i[i] == bank_q);
      col_scope[i] = younger_q[i] && (same_bank || (rmw_read && rmw_i[i] && phase_read_i[i]));
      row_scope[i] = younger_q[i] && (same_bank || (needs_act && !bank_open_i[i]));
      exempt[i]    = (lc_i[i] && pass_ok && !(rmw_read && rmw_i[i] && phase_read_i[i])) ||
          (slot_wait && rmw_i[i] && phase_write_i[i]);
    end
  end

  assign col_block_o = active ? (col_scope & ~exempt) : '0;
  assign row_block_o = active ? (row_scope & ~exempt) : '0;
  assign row_pass_o  = active ? (row_scope & lc_i) : '0;

  // ==========================================================================
  // State
  // ==========================================================================

  logic col_pass;

  assign col_pass = active && ((col_grant_i & col_scope & lc_i) != '0);

  always_comb begin
    if (load) begin
      passes_next = '0;
    end else if ((col_pass || (active && row_pass_fire_i)) && (passes_q != '1)) begin
      passes_next = passes_q + 1'b1;
    end else begin
      passes_next = passes_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= 1'b0;
      onehot_q  <= '0;
      bank_q    <= '0;
      younger_q <= '0;
      passes_q  <= '0;
      pass_ok_q <= 1'b0;
    end else begin
      passes_q  <= passes_next;
      pass_ok_q <= (passes_next < lc_pass_max_i);
      if (load) begin
        valid_q   <= 1'b1;
        onehot_q  <= oldest_aged_i;
        bank_q    <= load_bank;
        younger_q <= load_younger | enq_onehot_i;
      end else begin
        valid_q   <= active;
        younger_q <= younger_q | enq_onehot_i;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q |-> $onehot(onehot_q));
  a_not_younger_self :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active |-> (younger_q & onehot_q) == '0);
  a_reserved_unblocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((col_block_o | row_block_o) & onehot_q) == '0);
  a_load_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(oldest_aged_i));
`endif

endmodule
