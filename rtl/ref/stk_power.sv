// ============================================================================
// stk_power.sv
// Power-down and self-refresh entry and exit
// ============================================================================

module stk_power
  import stk_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            enable_i,
    input  logic                            commit_i,
    input  stk_pkg::stk_power_cfg_t         cfg_i,
    input  logic                      [5:0] quiet_cycles_i,
    input  logic                            enq_valid_i,
    input  logic                            idle_i,
    input  logic                            col_valid_i,
    input  stk_pkg::stk_ref_req_t           ref_req_i,
    input  logic                      [4:0] owed_i,
    input  stk_pkg::stk_bank_state_t        bank_state_i  [stk_pkg::NUM_BANKS],
    input  stk_pkg::stk_bank_ready_t        ready_now_i   [stk_pkg::NUM_BANKS],
    input  stk_pkg::stk_chan_ready_t        chan_now_i,
    output logic                            hold_o,
    output logic                            flush_o,
    output logic                            self_refresh_o,
    output stk_pkg::stk_row_cmd_t           cmd_o,
    output stk_pkg::stk_power_state_e       state_o
);

  typedef enum logic [1:0] {
    ST_ACTIVE = 2'd0,
    ST_ENTER  = 2'd1,
    ST_DOWN   = 2'd2,
    ST_SELF   = 2'd3
  } state_e;

  localparam int unsigned PD_COUNT_W = $bits(cfg_i.pd_idle);
  localparam int unsigned SR_COUNT_W = $bits(cfg_i.sr_idle);
  localparam int unsigned QUIET_W = 6;

  state_e                  state_q;
  state_e                  state_d;
  logic                    to_self_q;
  logic                    by_request_q;
  logic                    admit_q;
  logic                    wake_q;
  logic   [PD_COUNT_W-1:0] pd_count_q;
  logic   [SR_COUNT_W-1:0] sr_count_q;
  logic   [   QUIET_W-1:0] quiet_q;

  // ---- Admission -------------------------------------------------------------
  // The admission strobe comes combinationally from the port heads through
  // the arbiter, and the commands below update every bank timer in the same
  // cycle. So a request is seen here only from the cycle after its admission,
  // which is also the first cycle its entry is queued.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_q <= 1'b0;
    end else begin
      admit_q <= enq_valid_i;
    end
  end

  // ---- Idle counts -----------------------------------------------------------
  // A cycle counts as idle when the channel holds no work and no request was
  // admitted in the cycle before. Both counts saturate and keep counting in
  // power-down, so that self-refresh can follow power-down. They restart at
  // self-refresh.

  logic                  idle_cycle;
  logic [PD_COUNT_W-1:0] pd_count_d;
  logic [SR_COUNT_W-1:0] sr_count_d;
  logic                  pd_go;
  logic                  sr_auto_go;
  logic                  sr_request;

  assign idle_cycle = enable_i && idle_i && !admit_q && (state_q != ST_SELF);

  always_comb begin
    pd_count_d = '0;
    sr_count_d = '0;
    if (idle_cycle) begin
      pd_count_d = (pd_count_q == '1) ? pd_count_q : pd_count_q + 1'b1;
      sr_count_d = (sr_count_q == '1) ? sr_count_q : sr_count_q + 1'b1;
    end
  end

  assign pd_go      = cfg_i.pd_enable && idle_cycle && (pd_count_d >= cfg_i.pd_idle);
  assign sr_auto_go = cfg_i.sr_enable && idle_cycle && (sr_count_d >= cfg_i.sr_idle);
  assign sr_request = enable_i && cfg_i.sr_request;

  // ---- Data bus quiet ----------------------------------------------------------
  // Cycles since the last column command, so that no data transfer of an
  // earlier command is still on the PHY interface at PDE or SRE

  logic quiet;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (col_valid_i) begin
      quiet_q <= '0;
    end else if (quiet_q != '1) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  assign quiet = (quiet_q >= quiet_cycles_i);

  // ---- Entry and exit ----------------------------------------------------------

  logic                         any_open;
  logic                         owed_refresh;
  logic         [BANK_ID_W-1:0] ref_bank;
  stk_row_cmd_t                 drain_cmd;
  logic                         drain;
  logic                         wake;
  logic                         abort;
  logic                         leave_down;
  logic                         leave_self;

  always_comb begin
    any_open = 1'b0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      any_open = any_open || bank_state_i[b].open;
    end
  end

  assign owed_refresh = ($signed(owed_i) > 5'sd0);
  assign ref_bank = ref_req_i.bank;

  // Close every bank, then issue the refreshes owed. Entry runs this first,
  // and so does the drain of a timing commit while a refresh is owed.
  always_comb begin
    drain_cmd = '0;
    if (any_open) begin
      drain_cmd.op    = ROW_PREA;
      drain_cmd.valid = chan_now_i.prea.ok;
      drain_cmd.slot  = chan_now_i.prea.slot;
    end else if (owed_refresh && ref_req_i.per_bank) begin
      drain_cmd.op         = ROW_REFPB;
      drain_cmd.bank_group = ref_bank[BANK_ID_W-1:BA_W];
      drain_cmd.bank       = ref_bank[BA_W-1:0];
      drain_cmd.valid      = ready_now_i[ref_bank].refpb.ok && ref_req_i.valid;
      drain_cmd.slot       = ready_now_i[ref_bank].refpb.slot;
    end else if (owed_refresh) begin
      drain_cmd.op    = ROW_REFAB;
      drain_cmd.valid = chan_now_i.refab.ok && ref_req_i.valid;
      drain_cmd.slot  = chan_now_i.refab.slot;
    end
  end

  assign drain = enable_i && commit_i && owed_refresh;

  // A request wakes every state except a self-refresh held by software
  assign wake = admit_q || wake_q;
  assign abort = to_self_q ? (by_request_q ? !sr_request : wake) : (wake || !cfg_i.pd_enable);
  assign leave_down = wake || ref_req_i.urgent || sr_request || sr_auto_go || !cfg_i.pd_enable ||
      commit_i;
  assign leave_self = !sr_request && (by_request_q || wake);

  always_comb begin
    state_d = state_q;
    cmd_o   = '0;
    unique case (state_q)
      ST_ACTIVE: begin
        if (drain) begin
          cmd_o = drain_cmd;
        end
        if (sr_request || sr_auto_go || pd_go) begin
          state_d = ST_ENTER;
        end
      end

      // Close every bank, issue the refreshes owed, then enter
      ST_ENTER: begin
        if (abort) begin
          state_d = ST_ACTIVE;
        end else if (any_open || owed_refresh) begin
          cmd_o = drain_cmd;
        end else if (quiet && to_self_q) begin
          cmd_o.op    = ROW_SRE;
          cmd_o.valid = chan_now_i.sre.ok;
          cmd_o.slot  = chan_now_i.sre.slot;
          state_d     = cmd_o.valid ? ST_SELF : ST_ENTER;
        end else if (quiet) begin
          cmd_o.op    = ROW_PDE;
          cmd_o.valid = chan_now_i.pde.ok;
          cmd_o.slot  = chan_now_i.pde.slot;
          state_d     = cmd_o.valid ? ST_DOWN : ST_ENTER;
        end
      end

      ST_DOWN: begin
        if (leave_down) begin
          cmd_o.op    = ROW_PDX;
          cmd_o.valid = chan_now_i.pdx.ok;
          cmd_o.slot  = chan_now_i.pdx.slot;
          state_d     = cmd_o.valid ? ST_ACTIVE : ST_DOWN;
        end
      end

      default: begin
        if (leave_self) begin
          cmd_o.op    = ROW_SRX;
          cmd_o.valid = chan_now_i.srx.ok;
          cmd_o.slot  = chan_now_i.srx.slot;
          state_d     = cmd_o.valid ? ST_ACTIVE : ST_SELF;
        end
      end
    endcase
    if (!cmd_o.valid) begin
      cmd_o = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= ST_ACTIVE;
      to_self_q    <= 1'b0;
      by_request_q <= 1'b0;
      wake_q       <= 1'b0;
      pd_count_q   <= '0;
      sr_count_q   <= '0;
    end else begin
      state_q    <= state_d;
      pd_count_q <= pd_count_d;
      sr_count_q <= sr_count_d;
      if (state_q == ST_ACTIVE) begin
        to_self_q    <= sr_request || sr_auto_go;
        by_request_q <= sr_request;
        wake_q       <= 1'b0;
      end else if (state_d == ST_ACTIVE) begin
        wake_q <= 1'b0;
      end else if (admit_q) begin
        wake_q <= 1'b1;
      end
    end
  end

  // ---- Outputs -----------------------------------------------------------------

  assign hold_o         = (state_q != ST_ACTIVE);
  assign flush_o        = (state_q == ST_ENTER) || (commit_i && (state_q == ST_ACTIVE));
  assign self_refresh_o = (state_q == ST_SELF);

  always_comb begin
    unique case (state_q)
      ST_DOWN: state_o = POWER_DOWN;
      ST_SELF: state_o = POWER_SELF;
      default: state_o = POWER_ACTIVE;
    endcase
  end

  // MRS belongs to init
  logic unused_ready;
  assign unused_ready = ^chan_now_i.mrs;

  // ---- Assertions --------------------------------------------------------------
`ifndef SYNTHESIS
  a_cmd_only_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_o.valid |-> hold_o || commit_i);
  a_drain_refresh_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cmd_o.valid && !hold_o) |-> (cmd_o.op inside {ROW_PREA, ROW_REFAB, ROW_REFPB}) && drain);
  a_enter_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cmd_o.valid && (cmd_o.op inside {ROW_PDE, ROW_SRE})) |-> !any_open && !owed_refresh && quiet);
  a_no_refresh_owed_in_self :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_q == ST_SELF) |=> (state_q != ST_SELF) || !owed_refresh);
  a_disabled_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i |-> (state_q == ST_ACTIVE));

  // Admission, one cycle after the strobe
  a_admit_not_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_valid_i |=> !pd_go && !sr_auto_go);
  a_admit_ends_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((state_q == ST_ENTER) && admit_q && !by_request_q) |-> !cmd_o.valid && (state_d == ST_ACTIVE));
  a_admit_leaves_down :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((state_q == ST_DOWN) && admit_q && chan_now_i.pdx.ok) |->
      cmd_o.valid && (cmd_o.op == ROW_PDX) && (state_d == ST_ACTIVE));
  a_admit_leaves_self :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((state_q == ST_SELF) && admit_q && !sr_request && chan_now_i.srx.ok) |->
      cmd_o.valid && (cmd_o.op == ROW_SRX) && (state_d == ST_ACTIVE));
  a_wake_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wake && (state_q != ST_ACTIVE) && (state_d != ST_ACTIVE)) |=> wake);
  a_admit_wakes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (enq_valid_i && (state_d != ST_ACTIVE)) |=> wake);
`endif

endmodule
