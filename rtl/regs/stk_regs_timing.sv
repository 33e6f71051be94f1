// ============================================================================
// stk_regs_timing.sv
// Timing shadow, timing commit and channel control
// ============================================================================

module stk_regs_timing (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   timing_write_i,
    input  logic                                                   ctrl_write_i,
    input  logic                    [stk_regs_pkg::REG_WORD_W-1:0] word_i,
    input  logic                    [     stk_pkg::APB_DATA_W-1:0] wdata_i,
    input  logic                                                   commit_i,
    input  stk_pkg::stk_ref_mode_e                                 refresh_mode_i,
    output logic                                                   value_ok_o,
    output logic                                                   commit_ok_o,
    output logic                                                   refresh_ok_o,
    output logic                    [     stk_pkg::APB_DATA_W-1:0] rdata_o,
    output stk_pkg::stk_timing_t                                   timing_o,
    output stk_pkg::stk_chan_ctrl_t                                chan_ctrl_o
);

  import stk_pkg::*;
  import stk_regs_pkg::*;

  localparam int unsigned NUM_MODES = 2;

  typedef logic [NUM_MODES-1:0] mode_vec_t;

  stk_timing_t    shadow_q;
  stk_timing_t    committed_q;
  stk_chan_ctrl_t chan_ctrl_q;

  // ---- Refresh rule ----------------------------------------------------------
  // Judged one cycle after the sets change, to keep the adders off the
  // PSLVERR path. Every APB access has a setup phase, so the flops have
  // caught up with the previous write by the next access phase.

  function automatic mode_vec_t rule_by_mode(input stk_timing_t timing);
    return {refresh_rule_met(timing, REF_PER_BANK), refresh_rule_met(timing, REF_ALL_BANK)};
  endfunction

  localparam mode_vec_t RULE_RESET = rule_by_mode(STK_TIMING_REF);

  mode_vec_t shadow_rule_q;
  mode_vec_t committed_rule_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_rule_q    <= RULE_RESET;
      committed_rule_q <= RULE_RESET;
    end else begin
      shadow_rule_q    <= rule_by_mode(shadow_q);
      committed_rule_q <= rule_by_mode(committed_q);
    end
  end

  assign commit_ok_o  = shadow_rule_q[chan_ctrl_q.ref_mode];
  assign refresh_ok_o = committed_rule_q[refresh_mode_i];

  // ---- Legality --------------------------------------------------------------
  // The field checks depend on the written value alone. The rule check of a
  // REFRESH write is a separate output, because the rule flags lag a commit.

  always_comb begin
    value_ok_o = 1'b1;
    for (int unsigned i = 0; i < NUM_TIMING; i++) begin
      if (32'(word_i) == i) begin
        value_ok_o = (wdata_i[15:0] & TIMING_MASK[i]) != '0;
      end
    end
    if (word_i == WORD_LATENCY) begin
      value_ok_o = (32'(wdata_i[4:0]) >= RL_MIN) && (32'(wdata_i[12:8]) >= WL_MIN);
    end
    if (word_i == WORD_REFRESH) begin
      value_ok_o = (32'(wdata_i[7:4]) >= POSTPONE_MIN) && (32'(wdata_i[7:4]) <= POSTPONE_MAX) &&
          (32'(wdata_i[11:8]) <= PULLIN_MAX);
    end
  end

  // ---- Timing shadow ---------------------------------------------------------
  // Channels copy timing_o at their safe point, so it carries the value of the
  // last commit and later writes wait for the next one.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= STK_TIMING_REF;
    end else if (timing_write_i) begin
      case (word_i)
        WORD_T_RCD_RD:  shadow_q.t_rcd_rd <= wdata_i[7:0];
        WORD_T_RCD_WR:  shadow_q.t_rcd_wr <= wdata_i[7:0];
        WORD_T_RP:      shadow_q.t_rp <= wdata_i[7:0];
        WORD_T_RAS:     shadow_q.t_ras <= wdata_i[7:0];
        WORD_T_RC:      shadow_q.t_rc <= wdata_i[7:0];
        WORD_T_RRD_S:   shadow_q.t_rrd_s <= wdata_i[7:0];
        WORD_T_RRD_L:   shadow_q.t_rrd_l <= wdata_i[7:0];
        WORD_T_FAW:     shadow_q.t_faw <= wdata_i[7:0];
        WORD_T_CCD_S:   shadow_q.t_ccd_s <= wdata_i[7:0];
        WORD_T_CCD_L:   shadow_q.t_ccd_l <= wdata_i[7:0];
        WORD_T_RD2WR:   shadow_q.t_rd2wr <= wdata_i[7:0];
        WORD_T_WR2RD_S: shadow_q.t_wr2rd_s <= wdata_i[7:0];
        WORD_T_WR2RD_L: shadow_q.t_wr2rd_l <= wdata_i[7:0];
        WORD_T_RD2PRE:  shadow_q.t_rd2pre <= wdata_i[7:0];
        WORD_T_WR2PRE:  shadow_q.t_wr2pre <= wdata_i[7:0];
        WORD_T_RREFD:   shadow_q.t_rrefd <= wdata_i[7:0];
        WORD_T_RFC_AB:  shadow_q.t_rfc_ab <= wdata_i[11:0];
        WORD_T_RFC_PB:  shadow_q.t_rfc_pb <= wdata_i[11:0];
        WORD_T_REFI:    shadow_q.t_refi <= wdata_i[15:0];
        WORD_T_XP:      shadow_q.t_xp <= wdata_i[7:0];
        WORD_T_CKE:     shadow_q.t_cke <= wdata_i[7:0];
        WORD_T_XS:      shadow_q.t_xs <= wdata_i[11:0];
        WORD_T_CKESR:   shadow_q.t_ckesr <= wdata_i[7:0];
        WORD_T_MOD:     shadow_q.t_mod <= wdata_i[7:0];
        default:        ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= STK_TIMING_REF;
    end else if (commit_i) begin
      committed_q <= shadow_q;
    end
  end

  assign timing_o = committed_q;

  // ---- Channel control -------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_ctrl_q <= CHAN_CTRL_RESET;
    end else if (ctrl_write_i) begin
      case (word_i)
        WORD_LATENCY: begin
          chan_ctrl_q.rl <= wdata_i[4:0];
          chan_ctrl_q.wl <= wdata_i[12:8];
        end
        WORD_REFRESH: begin
          chan_ctrl_q.ref_mode         <= stk_ref_mode_e'(wdata_i[0]);
          chan_ctrl_q.ref_postpone_max <= wdata_i[7:4];
          chan_ctrl_q.ref_pullin_max   <= wdata_i[11:8];
        end
        WORD_IDLE_CLOSE: chan_ctrl_q.idle_close <= wdata_i[7:0];
        default:         ;
      endcase
    end
  end

  assign chan_ctrl_o = chan_ctrl_q;

  // ---- Read data -------------------------------------------------------------

  always_comb begin
    case (word_i)
      WORD_T_RCD_RD:   rdata_o = APB_DATA_W'(shadow_q.t_rcd_rd);
      WORD_T_RCD_WR:   rdata_o = APB_DATA_W'(shadow_q.t_rcd_wr);
      WORD_T_RP:       rdata_o = APB_DATA_W'(shadow_q.t_rp);
      WORD_T_RAS:      rdata_o = APB_DATA_W'(shadow_q.t_ras);
      WORD_T_RC:       rdata_o = APB_DATA_W'(shadow_q.t_rc);
      WORD_T_RRD_S:    rdata_o = APB_DATA_W'(shadow_q.t_rrd_s);
      WORD_T_RRD_L:    rdata_o = APB_DATA_W'(shadow_q.t_rrd_l);
      WORD_T_FAW:      rdata_o = APB_DATA_W'(shadow_q.t_faw);
      WORD_T_CCD_S:    rdata_o = APB_DATA_W'(shadow_q.t_ccd_s);
      WORD_T_CCD_L:    rdata_o = APB_DATA_W'(shadow_q.t_ccd_l);
      WORD_T_RD2WR:    rdata_o = APB_DATA_W'(shadow_q.t_rd2wr);
      WORD_T_WR2RD_S:  rdata_o = APB_DATA_W'(shadow_q.t_wr2rd_s);
      WORD_T_WR2RD_L:  rdata_o = APB_DATA_W'(shadow_q.t_wr2rd_l);
      WORD_T_RD2PRE:   rdata_o = APB_DATA_W'(shadow_q.t_rd2pre);
      WORD_T_WR2PRE:   rdata_o = APB_DATA_W'(shadow_q.t_wr2pre);
      WORD_T_RREFD:    rdata_o = APB_DATA_W'(shadow_q.t_rrefd);
      WORD_T_RFC_AB:   rdata_o = APB_DATA_W'(shadow_q.t_rfc_ab);
      WORD_T_RFC_PB:   rdata_o = APB_DATA_W'(shadow_q.t_rfc_pb);
      WORD_T_REFI:     rdata_o = APB_DATA_W'(shadow_q.t_refi);
      WORD_T_XP:       rdata_o = APB_DATA_W'(shadow_q.t_xp);
      WORD_T_CKE:      rdata_o = APB_DATA_W'(shadow_q.t_cke);
      WORD_T_XS:       rdata_o = APB_DATA_W'(shadow_q.t_xs);
      WORD_T_CKESR:    rdata_o = APB_DATA_W'(shadow_q.t_ckesr);
      WORD_T_MOD:      rdata_o = APB_DATA_W'(shadow_q.t_mod);
      WORD_LATENCY:    rdata_o = APB_DATA_W'({3'd0, chan_ctrl_q.wl, 3'd0, chan_ctrl_q.rl});
      WORD_REFRESH: begin
        rdata_o = APB_DATA_W'({
          chan_ctrl_q.ref_pullin_max, chan_ctrl_q.ref_postpone_max, 3'd0, chan_ctrl_q.ref_mode
        });
      end
      WORD_IDLE_CLOSE: rdata_o = APB_DATA_W'(chan_ctrl_q.idle_close);
      default:         rdata_o = '0;
    endcase
  end

  logic unused_wdata;
  assign unused_wdata = ^wdata_i[APB_DATA_W-1:16];

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_write_and_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_i && timing_write_i));
  a_committed_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   committed_q.t_rc != '0 && committed_q.t_refi != '0);
  a_committed_meets_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refresh_rule_met(
      committed_q, chan_ctrl_q.ref_mode
  ));
  a_commit_meets_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |-> refresh_rule_met(
      shadow_q, chan_ctrl_q.ref_mode
  ));
  a_rule_flops_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (commit_i || ctrl_write_i) |-> (shadow_rule_q == rule_by_mode(
      shadow_q
  )) && (committed_rule_q == rule_by_mode(
      committed_q
  )));
  a_reference_meets_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) RULE_RESET == '1);
`endif

endmodule
