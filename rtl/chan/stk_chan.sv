// ============================================================================
// stk_chan.sv
// One pseudo-channel: queue, timing, refresh, write and read paths
// ============================================================================

module stk_chan #(
    parameter  stk_pkg::stk_cfg_t CFG        = stk_pkg::STK_CFG_AXI,
    parameter  type               req_t      = stk_pkg::stk_chan_req_t,
    parameter  type               wdata_t    = stk_pkg::stk_wdata_t,
    parameter  type               rsp_t      = stk_pkg::stk_line_rsp_t,
    parameter  type               tag_t      = stk_pkg::stk_rd_tag_t,
    localparam int unsigned       NUM_PORTS  = CFG.num_ports,
    localparam int unsigned       PORT_IDX_W = stk_pkg::stk_clog2(NUM_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic init_busy_i,
    input stk_pkg::stk_row_cmd_t init_cmd_i,
    output logic mrs_ready_o,
    input stk_pkg::stk_timing_t timing_shadow_i,
    input logic timing_commit_i,
    output logic timing_pending_o,
    input stk_pkg::stk_chan_ctrl_t chan_ctrl_i,
    input stk_pkg::stk_power_cfg_t power_cfg_i,
    input stk_pkg::stk_sched_cfg_t sched_cfg_i,
    output logic [stk_pkg::ENTRY_COUNT_W-1:0] tenant_count_o[stk_pkg::NUM_TENANTS],
    output logic [stk_pkg::ENTRY_COUNT_W-1:0] free_count_o,
    output stk_pkg::stk_power_state_e power_state_o,
    output logic ref_overrun_o,
    input logic enq_valid_i,
    input req_t enq_req_i,
    output logic enq_ready_o,
    input wdata_t wdata_i,
    input stk_pkg::stk_lane_mask_t erasure_mask_i,
    input logic erasure_load_i,
    output logic erasure_busy_o,
    output logic erasure_full_o,
    output stk_pkg::stk_ecc_evt_t ecc_evt_o,
    output logic record_overflow_o,
    output logic phy_missing_o,
    output logic phy_spurious_o,
    output logic [NUM_PORTS-1:0] rsp_avail_o,
    input logic rsp_take_i,
    input logic [PORT_IDX_W-1:0] rsp_take_port_i,
    output logic rsp_valid_o,
    output rsp_t rsp_o,
    output stk_pkg::stk_phy_cmd_t phy_cmd_o,
    output stk_pkg::stk_phy_wdata_t phy_wdata_o,
    input stk_pkg::stk_phy_rdata_t phy_rdata_i,
    output logic idle_o
);

  import stk_pkg::*;

  // ---- Timing checker --------------------------------------------------------

  stk_row_cmd_t    row_cmd;
  stk_row_cmd_t    sched_row_cmd;
  stk_col_cmd_t    col_cmd;
  logic            hold;
  stk_timing_t     timing;
  stk_bank_state_t bank_state    [NUM_BANKS];
  stk_bank_ready_t ready_now     [NUM_BANKS];
  stk_bank_ready_t ready_next    [NUM_BANKS];
  stk_chan_ready_t chan_now;
  stk_chan_ready_t chan_next;

  // Init owns the row lane until it completes. The power unit issues only
  // while the scheduler is held.
  stk_row_cmd_t    power_cmd;
  logic            power_hold;
  logic            sched_hold;

  always_comb begin
    if (init_busy_i) begin
      row_cmd = init_cmd_i;
    end else if (power_cmd.valid) begin
      row_cmd = power_cmd;
    end else begin
      row_cmd = sched_row_cmd;
    end
  end

  assign sched_hold = hold || power_hold;

  // The committed set fans out to every bank timer of the channel, so it is
  // registered here together with its commit pulse, which keeps the two
  // aligned.
  stk_timing_t timing_shadow_q;
  logic        timing_commit_q;
  logic        bank_commit_pending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_shadow_q <= STK_TIMING_REF;
      timing_commit_q <= 1'b0;
    end else begin
      timing_shadow_q <= timing_shadow_i;
      timing_commit_q <= timing_commit_i;
    end
  end

  assign timing_pending_o = timing_commit_q || bank_commit_pending;

  // A commit is copied only once no refresh is owed and the channel has left
  // power-down, so that its restart always starts from an empty owed count.
  logic                   commit_allow;
  logic             [4:0] ref_owed;
  stk_power_state_e       power_state;

  assign commit_allow = ($signed(ref_owed) <= 5'sd0) && (power_state != POWER_DOWN);

  // MRS of init, registered for the init sequencer. An MRS legal at slot 0
  // stays legal in the next cycle, because init issues nothing else, unless
  // a commit arrives, which the flag anticipates.
  logic mrs_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mrs_ready_q <= 1'b0;
    end else begin
      mrs_ready_q <= chan_now.mrs.ok && (chan_now.mrs.slot == '0) && !timing_commit_q;
    end
  end

  assign mrs_ready_o = mrs_ready_q;

  // The control, power and policy fields reach deep into the scheduler, the
  // refresh unit and the power-state machine, so they take one register here
  // and every change to them applies one cycle after it leaves stk_regs.
  stk_chan_ctrl_t chan_ctrl;
  stk_power_cfg_t power_cfg;
  stk_sched_cfg_t sched_cfg;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_ctrl <= CHAN_CTRL_RESET;
      power_cfg <= POWER_CFG_RESET;
      sched_cfg <= STK_SCHED_CFG_RESET;
    end else begin
      chan_ctrl <= chan_ctrl_i;
      power_cfg <= power_cfg_i;
      sched_cfg <= sched_cfg_i;
    end
  end

  stk_bank #(
      .CFG(CFG)
  ) u_bank (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .timing_shadow_i (timing_shadow_q),
      .commit_req_i    (timing_commit_q),
      .commit_allow_i  (commit_allow),
      .commit_pending_o(bank_commit_pending),
      .hold_o          (hold),
      .timing_o        (timing),
      .row_cmd_i       (row_cmd),
      .col_cmd_i       (col_cmd),
      .bank_state_o    (bank_state),
      .ready_now_o     (ready_now),
      .ready_next_o    (ready_next),
      .chan_now_o      (chan_now),
      .chan_next_o     (chan_next)
  );

  // ---- Refresh ---------------------------------------------------------------

  stk_ref_req_t                 ref_req;
  logic                         sched_busy;
  logic                         sched_idle;
  logic         [NUM_BANKS-1:0] bank_pending;
  logic         [NUM_BANKS-1:0] bank_open;
  logic                         ref_flush;
  logic                         self_refresh;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bank_open[b] = bank_state[b].open;
    end
  end

  stk_ref #(
      .CFG(CFG)
  ) u_ref (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_i),
      .timing_i      (timing),
      .ctrl_i        (chan_ctrl),
      .busy_i        (sched_busy),
      .flush_i       (ref_flush),
      .self_refresh_i(self_refresh),
      .bank_pending_i(bank_pending),
      .bank_open_i   (bank_open),
      .row_cmd_i     (row_cmd),
      .ref_req_o     (ref_req),
      .owed_o        (ref_owed),
      .overrun_o     (ref_overrun_o)
  );

  // ---- Power states ----------------------------------------------------------
  // PDE and SRE wait until the data of every earlier column command has
  // passed the PHY interface.

  logic [5:0] quiet_cycles;
  logic [5:0] sched_rl;

  // Read data is registered once at the PHY edge, and its command once on the
  // way out
  assign sched_rl = {1'b0, chan_ctrl.rl} + 6'd2;

  assign quiet_cycles = (chan_ctrl.rl > chan_ctrl.wl) ? {1'b0, chan_ctrl.rl} + 6'd1 :
      {1'b0, chan_ctrl.wl} + 6'd1;

  stk_power u_power (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_i),
      .commit_i      (bank_commit_pending),
      .cfg_i         (power_cfg),
      .quiet_cycles_i(quiet_cycles),
      .enq_valid_i   (enq_valid_i),
      .idle_i        (idle_o),
      .col_valid_i   (col_cmd.valid),
      .ref_req_i     (ref_req),
      .owed_i        (ref_owed),
      .bank_state_i  (bank_state),
      .ready_now_i   (ready_now),
      .chan_now_i    (chan_now),
      .hold_o        (power_hold),
      .flush_o       (ref_flush),
      .self_refresh_o(self_refresh),
      .cmd_o         (power_cmd),
      .state_o       (power_state)
  );

  assign power_state_o = power_state;

  // ---- Scheduler -------------------------------------------------------------

  logic [NUM_BANKS-1:0] power_close;

  assign power_close = {NUM_BANKS{power_cmd.valid && (power_cmd.op == ROW_PREA)}};

  logic           [ENTRY_W-1:0] enq_entry;
  logic                         rsp_credit_return;
  stk_rmw_evt_t                 rmw_free;
  stk_entry_evt_t               wbuf_free;
  stk_wr_issue_t                wr_issue;
  stk_rmw_done_t                rmw_done;
  logic                         rd_return_valid;
  tag_t                         rd_return_tag;

  stk_sched #(
      .CFG  (CFG),
      .req_t(req_t),
      .tag_t(tag_t)
  ) u_sched (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable_i),
      .hold_i             (sched_hold),
      .enq_valid_i        (enq_valid_i),
      .enq_req_i          (enq_req_i),
      .enq_ready_o        (enq_ready_o),
      .enq_entry_o        (enq_entry),
      .bank_state_i       (bank_state),
      .ready_now_i        (ready_now),
      .ready_next_i       (ready_next),
      .chan_now_i         (chan_now),
      .chan_next_i        (chan_next),
      .ref_req_i          (ref_req),
      .close_i            (power_close),
      .row_cmd_o          (sched_row_cmd),
      .col_cmd_o          (col_cmd),
      .idle_close_i       (chan_ctrl.idle_close),
      .rl_i               (sched_rl),
      .sched_cfg_i        (sched_cfg),
      .t_faw_i            (timing.t_faw),
      .rsp_credit_return_i(rsp_credit_return),
      .rmw_free_i         (rmw_free),
      .wbuf_free_i        (wbuf_free),
      .wr_issue_o         (wr_issue),
      .rmw_done_i         (rmw_done),
      .rd_return_valid_o  (rd_return_valid),
      .rd_return_tag_o    (rd_return_tag),
      .idle_o             (sched_idle),
      .busy_o             (sched_busy),
      .bank_pending_o     (bank_pending),
      .tenant_count_o     (tenant_count_o),
      .free_count_o       (free_count_o)
  );

  // ---- PHY boundary ----------------------------------------------------------
  // Commands, write data and read data are registered once at the channel
  // edge. Commands and write data move together, so WL needs no change, and
  // read data reaches the read path RL + 2 cycles after the internal issue.

  stk_phy_wdata_t rmw_wdata;
  stk_phy_rdata_t phy_rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phy_cmd_o   <= '0;
      phy_wdata_o <= '0;
      phy_rdata_q <= '0;
    end else begin
      phy_cmd_o.row <= row_cmd;
      phy_cmd_o.col <= col_cmd;
      phy_wdata_o   <= rmw_wdata;
      phy_rdata_q   <= phy_rdata_i;
    end
  end

  // ---- Write path ------------------------------------------------------------

  stk_wbuf_alloc_t               alloc;
  stk_rmw_fill_t                 fill;
  logic            [ENTRY_W-1:0] fill_entry;
  logic                          rmw_idle;
  logic                          wr_poison;

  assign alloc.valid = enq_valid_i && enq_ready_o && enq_req_i.write;
  assign alloc.entry = enq_entry;
  assign alloc.scrub = enq_req_i.scrub;

  stk_rmw #(
      .CFG    (CFG),
      .wdata_t(wdata_t)
  ) u_rmw (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wl_i        (chan_ctrl.wl),
      .alloc_i     (alloc),
      .wdata_i     (wdata_i),
      .fill_i      (fill),
      .fill_entry_i(fill_entry),
      .rmw_done_o  (rmw_done),
      .wr_issue_i  (wr_issue),
      .wr_poison_o (wr_poison),
      .wbuf_free_o (wbuf_free),
      .rmw_free_o  (rmw_free),
      .phy_wdata_o (rmw_wdata),
      .idle_o      (rmw_idle)
  );

  // ---- Poison record ---------------------------------------------------------
  // A column command's line is its bank's open row at the command's column.

  stk_line_loc_t cmd_loc;
  logic          rd_issue;
  logic          record_hit;

  always_comb begin
    cmd_loc.bank_group = col_cmd.bank_group;
    cmd_loc.bank       = col_cmd.bank;
    cmd_loc.row        = bank_state[{col_cmd.bank_group, col_cmd.bank}].row;
    cmd_loc.column     = col_cmd.column;
  end

  assign rd_issue = col_cmd.valid && ((col_cmd.op == COL_RD) || (col_cmd.op == COL_RDA));

  /* verilator lint_off PINCONNECTEMPTY */
  stk_poison_rec u_poison (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rd_issue_i     (rd_issue),
      .wr_issue_i     (wr_issue.valid),
      .wr_poison_i    (wr_poison),
      .cmd_loc_i      (cmd_loc),
      .rd_return_i    (rd_return_valid),
      .rd_return_loc_i(rd_return_tag.loc),
      .rd_hit_o       (record_hit),
      .ecc_evt_i      (ecc_evt_o),
      .overflow_o     (record_overflow_o),
      .count_o        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---- Read path -------------------------------------------------------------

  logic                  rsp_push_valid;
  logic [PORT_IDX_W-1:0] rsp_push_port;
  rsp_t                  rsp_push;
  logic                  rd_idle;
  logic                  rsp_empty;

  stk_chan_rd #(
      .CFG  (CFG),
      .tag_t(tag_t),
      .rsp_t(rsp_t)
  ) u_rd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rd_return_valid_i(rd_return_valid),
      .rd_return_tag_i  (rd_return_tag),
      .record_hit_i     (record_hit),
      .phy_rdata_i      (phy_rdata_q),
      .erasure_mask_i   (erasure_mask_i),
      .erasure_load_i   (erasure_load_i),
      .erasure_busy_o   (erasure_busy_o),
      .erasure_full_o   (erasure_full_o),
      .phy_missing_o    (phy_missing_o),
      .phy_spurious_o   (phy_spurious_o),
      .ecc_evt_o        (ecc_evt_o),
      .rsp_push_valid_o (rsp_push_valid),
      .rsp_push_port_o  (rsp_push_port),
      .rsp_push_o       (rsp_push),
      .fill_o           (fill),
      .fill_entry_o     (fill_entry),
      .idle_o           (rd_idle)
  );

  stk_chan_rsp #(
      .CFG  (CFG),
      .rsp_t(rsp_t)
  ) u_rsp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_valid_i   (rsp_push_valid),
      .push_port_i    (rsp_push_port),
      .push_rsp_i     (rsp_push),
      .avail_o        (rsp_avail_o),
      .take_i         (rsp_take_i),
      .take_port_i    (rsp_take_port_i),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_o          (rsp_o),
      .credit_return_o(rsp_credit_return),
      .empty_o        (rsp_empty)
  );

  assign idle_o = sched_idle && rmw_idle && rd_idle && rsp_empty;

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_power_cmd_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   power_cmd.valid |-> !init_busy_i && !sched_row_cmd.valid && !col_cmd.valid);
  a_no_row_cmd_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy_i |-> !sched_row_cmd.valid);
  a_no_col_cmd_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_busy_i |-> !col_cmd.valid);
  a_no_enqueue_while_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !enable_i |-> !(enq_valid_i && enq_ready_o));
  a_rmw_done_entry_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rmw_done.valid |-> (32'(rmw_done.entry) < CFG.queue_depth));
`endif

endmodule
