// ============================================================================
// stk_bank_chan_timers.sv
// Bank-group and channel timers
// ============================================================================

module stk_bank_chan_timers
  import stk_pkg::*;
  import stk_bank_pkg::*;
#(
    parameter int unsigned NUM_GROUPS = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          copy_i,
    input  stk_bank_pkg::stk_spacing_t    restart_i,
    input  stk_bank_pkg::stk_timer_t      group_act_bypass_i[NUM_GROUPS],
    input  stk_bank_pkg::stk_timer_t      group_rd_bypass_i [NUM_GROUPS],
    input  stk_bank_pkg::stk_timer_t      group_wr_bypass_i [NUM_GROUPS],
    input  stk_bank_pkg::stk_timer_t      base_bypass_i,
    input  stk_bank_pkg::stk_timer_t      mod_bypass_i,
    input  stk_bank_pkg::stk_timer_t      pdx_bypass_i,
    input  stk_bank_pkg::stk_timer_t      srx_bypass_i,
    input  logic                          act_i,
    input  stk_bank_pkg::stk_timer_t      act_faw_i,
    output logic                          drained_o,
    output stk_bank_pkg::stk_group_view_t group_view_o      [NUM_GROUPS],
    output stk_bank_pkg::stk_chan_view_t  chan_view_o
);

  localparam int unsigned FAW_ACTS = 4;
  localparam stk_timer_t DRAIN_LIMIT = TIMER_W'(2 * SLOTS);

  stk_timer_t group_act_q  [NUM_GROUPS];
  stk_timer_t group_rd_q   [NUM_GROUPS];
  stk_timer_t group_wr_q   [NUM_GROUPS];
  stk_timer_t faw_q        [  FAW_ACTS];
  stk_timer_t base_q;
  stk_timer_t mod_q;
  stk_timer_t pdx_q;
  stk_timer_t srx_q;

  stk_timer_t group_act    [NUM_GROUPS];
  stk_timer_t group_rd     [NUM_GROUPS];
  stk_timer_t group_wr     [NUM_GROUPS];
  stk_timer_t faw_d        [  FAW_ACTS];
  stk_timer_t base;
  stk_timer_t mod;
  stk_timer_t pdx;
  stk_timer_t srx;

  stk_timer_t act_restart;
  stk_timer_t rd_restart;
  stk_timer_t wr_restart;
  stk_timer_t base_restart;

  // ---- Fold of the previous cycle's commands ---------------------------------

  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_act[g] = stk_timer_max(group_act_q[g], group_act_bypass_i[g]);
      group_rd[g]  = stk_timer_max(group_rd_q[g], group_rd_bypass_i[g]);
      group_wr[g]  = stk_timer_max(group_wr_q[g], group_wr_bypass_i[g]);
    end
    base = stk_timer_max(base_q, base_bypass_i);
    mod  = stk_timer_max(mod_q, mod_bypass_i);
    pdx  = stk_timer_max(pdx_q, pdx_bypass_i);
    srx  = stk_timer_max(srx_q, srx_bypass_i);
  end

  // Four-activate window, newest first. The window takes the ACT of this
  // cycle directly, because the shift is only a select.
  always_comb begin
    faw_d[0] = act_i ? act_faw_i : stk_count_down(faw_q[0]);
    for (int unsigned i = 1; i < FAW_ACTS; i++) begin
      faw_d[i] = stk_count_down(act_i ? faw_q[i-1] : faw_q[i]);
    end
  end

  // Every timer runs out by the end of the next cycle
  always_comb begin
    drained_o = (base <= DRAIN_LIMIT) && (mod <= DRAIN_LIMIT) && (pdx <= DRAIN_LIMIT) &&
        (srx <= DRAIN_LIMIT);
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      drained_o = drained_o && (group_act[g] <= DRAIN_LIMIT) && (group_rd[g] <= DRAIN_LIMIT) &&
          (group_wr[g] <= DRAIN_LIMIT);
    end
    for (int unsigned i = 0; i < FAW_ACTS; i++) begin
      drained_o = drained_o && (faw_q[i] <= DRAIN_LIMIT);
    end
  end

  // ---- Timer registers -------------------------------------------------------

  always_comb begin
    act_restart  = stk_timer_max(restart_i.rrd_s, restart_i.rrd_l);
    rd_restart   = stk_timer_max(restart_i.rd_after_wr_s, restart_i.rd_after_wr_l);
    wr_restart   = stk_timer_max(restart_i.wr_after_rd_s, restart_i.wr_after_rd_l);
    base_restart = stk_timer_max(restart_i.rfc_ab, stk_timer_max(restart_i.xp, restart_i.xs));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        group_act_q[g] <= '0;
        group_rd_q[g]  <= '0;
        group_wr_q[g]  <= '0;
      end
      for (int unsigned i = 0; i < FAW_ACTS; i++) begin
        faw_q[i] <= '0;
      end
      base_q <= '0;
      mod_q  <= '0;
      pdx_q  <= '0;
      srx_q  <= '0;
    end else if (copy_i) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        group_act_q[g] <= act_restart;
        group_rd_q[g]  <= rd_restart;
        group_wr_q[g]  <= wr_restart;
      end
      for (int unsigned i = 0; i < FAW_ACTS; i++) begin
        faw_q[i] <= restart_i.faw;
      end
      base_q <= base_restart;
      mod_q  <= restart_i.mod;
      pdx_q  <= restart_i.cke;
      srx_q  <= restart_i.srx;
    end else begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        group_act_q[g] <= stk_count_down(group_act[g]);
        group_rd_q[g]  <= stk_count_down(group_rd[g]);
        group_wr_q[g]  <= stk_count_down(group_wr[g]);
      end
      faw_q  <= faw_d;
      base_q <= stk_count_down(base);
      mod_q  <= stk_count_down(mod);
      pdx_q  <= stk_count_down(pdx);
      srx_q  <= stk_count_down(srx);
    end
  end

  // ---- Views of the next cycle -----------------------------------------------
  // The oldest ACT of the window in the next cycle is picked by this cycle's
  // ACT, so both candidates are viewed and the ACT only selects.

  stk_view_t faw_shift_view;
  stk_view_t faw_hold_view;

  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      group_view_o[g].act = stk_view_update(group_act[g], act_restart, copy_i);
      group_view_o[g].rd  = stk_view_update(group_rd[g], rd_restart, copy_i);
      group_view_o[g].wr  = stk_view_update(group_wr[g], wr_restart, copy_i);
    end
    chan_view_o.base = stk_view_update(base, base_restart, copy_i);
    chan_view_o.mod  = stk_view_update(mod, restart_i.mod, copy_i);
    chan_view_o.pdx  = stk_view_update(pdx, restart_i.cke, copy_i);
    chan_view_o.srx  = stk_view_update(srx, restart_i.srx, copy_i);

    faw_shift_view   = stk_view_ahead(faw_q[FAW_ACTS-2]);
    faw_hold_view    = stk_view_ahead(faw_q[FAW_ACTS-1]);
    if (copy_i) begin
      chan_view_o.faw = stk_view(restart_i.faw);
    end else begin
      chan_view_o.faw = act_i ? faw_shift_view : faw_hold_view;
    end
  end

  // Each unit uses only the spacings of its own timers
  logic unused_restart;
  assign unused_restart = ^restart_i;

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  // The window is ordered newest first
  a_window_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (faw_q[0] >= faw_q[1]) && (faw_q[1] >= faw_q[2]) && (faw_q[2] >= faw_q[3]));
  a_no_act_in_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_i |-> !act_i);
`endif

endmodule
