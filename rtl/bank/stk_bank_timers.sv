// ============================================================================
// stk_bank_timers.sv
// Timers of one bank
// ============================================================================

module stk_bank_timers
  import stk_pkg::*;
  import stk_bank_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         copy_i,
    input  stk_bank_pkg::stk_spacing_t   restart_i,
    input  stk_bank_pkg::stk_timer_t     rc_bypass_i,
    input  stk_bank_pkg::stk_timer_t     precharge_bypass_i,
    input  stk_bank_pkg::stk_timer_t     wait_bypass_i,
    input  stk_bank_pkg::stk_timer_t     auto_bypass_i,
    input  stk_bank_pkg::stk_timer_t     ras_bypass_i,
    input  stk_bank_pkg::stk_timer_t     col_pre_bypass_i,
    input  stk_bank_pkg::stk_timer_t     rcd_rd_bypass_i,
    input  stk_bank_pkg::stk_timer_t     rcd_wr_bypass_i,
    output stk_bank_pkg::stk_timer_t     pre_o,
    output logic                         drained_o,
    output stk_bank_pkg::stk_bank_view_t view_o
);

  localparam stk_timer_t DRAIN_LIMIT = TIMER_W'(2 * SLOTS);

  stk_timer_t rc_q;
  stk_timer_t rp_q;
  stk_timer_t pre_q;
  stk_timer_t rd_q;
  stk_timer_t wr_q;

  stk_timer_t rc;
  stk_timer_t rp;
  stk_timer_t pre;
  stk_timer_t rd;
  stk_timer_t wr;

  stk_timer_t rc_restart;
  stk_timer_t rp_restart;
  stk_timer_t pre_restart;

  // ---- Fold of the previous cycle's commands ---------------------------------
  // The hidden PRE of an auto-precharge sits at the later of the bank's PRE
  // timer and the column-to-PRE spacing, and both are carried forward by tRP.

  always_comb begin
    rc  = stk_timer_max(rc_q, rc_bypass_i);
    rp  = stk_timer_max4(rp_q, precharge_bypass_i, wait_bypass_i, auto_bypass_i);
    pre = stk_timer_max3(pre_q, ras_bypass_i, col_pre_bypass_i);
    rd  = stk_timer_max(rd_q, rcd_rd_bypass_i);
    wr  = stk_timer_max(wr_q, rcd_wr_bypass_i);
  end

  assign pre_o = pre;

  // Every timer runs out by the end of the next cycle
  assign drained_o = (rc <= DRAIN_LIMIT) && (rp <= DRAIN_LIMIT) && (pre <= DRAIN_LIMIT) &&
      (rd <= DRAIN_LIMIT) && (wr <= DRAIN_LIMIT);

  // ---- Timer registers -------------------------------------------------------

  always_comb begin
    rc_restart  = restart_i.rc;
    rp_restart  = stk_timer_max(restart_i.rp, stk_timer_max(restart_i.rfc_pb, restart_i.rrefd));
    pre_restart = stk_timer_max(restart_i.ras, stk_timer_max(restart_i.rd2pre, restart_i.wr2pre));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rc_q  <= '0;
      rp_q  <= '0;
      pre_q <= '0;
      rd_q  <= '0;
      wr_q  <= '0;
    end else if (copy_i) begin
      rc_q  <= rc_restart;
      rp_q  <= rp_restart;
      pre_q <= pre_restart;
      rd_q  <= restart_i.rcd_rd;
      wr_q  <= restart_i.rcd_wr;
    end else begin
      rc_q  <= stk_count_down(rc);
      rp_q  <= stk_count_down(rp);
      pre_q <= stk_count_down(pre);
      rd_q  <= stk_count_down(rd);
      wr_q  <= stk_count_down(wr);
    end
  end

  // ---- Views of the next cycle -----------------------------------------------

  stk_view_t rc_view;
  stk_view_t rp_view;

  always_comb begin
    rc_view      = stk_view_update(rc, rc_restart, copy_i);
    rp_view      = stk_view_update(rp, rp_restart, copy_i);
    view_o.act   = stk_view_merge2(rc_view, rp_view);
    view_o.pre   = stk_view_update(pre, pre_restart, copy_i);
    view_o.rd    = stk_view_update(rd, restart_i.rcd_rd, copy_i);
    view_o.wr    = stk_view_update(wr, restart_i.rcd_wr, copy_i);
    view_o.refpb = rp_view;
  end

  // Each unit uses only the spacings of its own timers
  logic unused_restart;
  assign unused_restart = ^restart_i;

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  // A command legal in the next cycle stays legal in the one after
  a_view_monotonic :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!view_o.act.now.ok || view_o.act.next.ok) && (!view_o.pre.now.ok || view_o.pre.next.ok) &&
      (!view_o.rd.now.ok || view_o.rd.next.ok) && (!view_o.wr.now.ok || view_o.wr.next.ok) &&
      (!view_o.refpb.now.ok || view_o.refpb.next.ok));
`endif

endmodule
