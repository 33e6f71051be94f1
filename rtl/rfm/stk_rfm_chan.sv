// ============================================================================
// stk_rfm_chan.sv
// Refresh-management requests and hold of one channel
// ============================================================================

module stk_rfm_chan #(
    parameter  stk_pkg::stk_cfg_t CFG       = stk_pkg::STK_CFG_AXI,
    parameter  type               obs_t     = stk_pkg::stk_rfm_obs_t,
    parameter  type               req_t     = stk_pkg::stk_rfm_req_t,
    localparam int unsigned       NUM_BANKS = CFG.num_bank_groups * CFG.banks_per_group,
    localparam int unsigned       RAA_W     = stk_rfm_pkg::RAA_W
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  stk_rfm_pkg::stk_rfm_regs_t                            regs_i,
    input  obs_t                                                  obs_i,
    output req_t                                                  req_o [NUM_BANKS],
    output logic                       [NUM_BANKS-1:0]            hold_o,
    output logic                       [NUM_BANKS-1:0][RAA_W-1:0] raa_o,
    output stk_rfm_pkg::stk_rfm_evt_t                             evt_o
);

  import stk_pkg::*;
  import stk_rfm_pkg::*;

  localparam int unsigned BANK_W = stk_clog2(NUM_BANKS);
  localparam int unsigned ENTRIES = CFG.rfm_track_entries;

  typedef logic [ROW_W-1:0] row_t;

  // ==========================================================================
  // Observed command
  // ==========================================================================
  // The first cycle after reset is ignored, as the register slave is not
  // ready in it either.

  logic                     ready_q;
  logic                     valid;
  logic                     act;
  logic                     refab;
  logic                     refpb;
  logic                     rfm;
  logic                     drfm;
  logic                     bank_ok;
  logic        [BANK_W-1:0] bank;
  row_t                     row;
  stk_tenant_t              tenant;
  int unsigned              bank_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign bank_sum = 32'(obs_i.cmd.bank_group) * CFG.banks_per_group + 32'(obs_i.cmd.bank);
  assign bank_ok  = (bank_sum < NUM_BANKS);
  assign bank     = BANK_W'(bank_sum);
  assign row      = obs_i.cmd.addr[ROW_W-1:0];
  assign valid    = ready_q && obs_i.cmd.valid;

  assign act      = valid && bank_ok && (obs_i.cmd.op == ROW_ACT);
  assign refab    = valid && (obs_i.cmd.op == ROW_REFAB);
  assign refpb    = valid && bank_ok && (obs_i.cmd.op == ROW_REFPB);
  assign rfm      = valid && bank_ok && (obs_i.cmd.op == ROW_RFM);
  assign drfm     = valid && bank_ok && (obs_i.cmd.op == ROW_DRFM);
  assign tenant   = act ? obs_i.tenant : '0;

  // ==========================================================================
  // Counts and table
  // ==========================================================================

  logic                [NUM_BANKS-1:0]            raa_want;
  logic                [NUM_BANKS-1:0]            raa_held;
  logic                [NUM_BANKS-1:0]            table_want;
  logic                [NUM_BANKS-1:0]            table_held;
  logic                [NUM_BANKS-1:0][ROW_W-1:0] table_row;
  logic                                           rfm_trigger;
  logic                                           raa_saturated;
  stk_rfm_tenant_evt_t                            drfm_trigger;
  logic                                           est_saturated;

  stk_rfm_raa #(
      .NUM_BANKS(NUM_BANKS)
  ) u_raa (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .imt_i        (regs_i.raa_imt),
      .mmt_i        (regs_i.raa_mmt),
      .ref_dec_i    (regs_i.raa_ref_dec),
      .rfm_dec_i    (regs_i.raa_rfm_dec),
      .act_i        (act),
      .refab_i      (refab),
      .refpb_i      (refpb),
      .rfm_i        (rfm),
      .bank_i       (bank),
      .raa_o        (raa_o),
      .want_o       (raa_want),
      .held_o       (raa_held),
      .rfm_trigger_o(rfm_trigger),
      .saturated_o  (raa_saturated)
  );

  stk_rfm_track #(
      .NUM_BANKS(NUM_BANKS),
      .ENTRIES  (ENTRIES)
  ) u_track (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .threshold_i      (regs_i.threshold),
      .threshold_slack_i(regs_i.threshold_slack),
      .window_log2_i    (regs_i.window_log2),
      .act_i            (act),
      .drfm_i           (drfm),
      .refab_i          (refab),
      .refpb_i          (refpb),
      .bank_i           (bank),
      .row_i            (row),
      .tenant_i         (tenant),
      .want_o           (table_want),
      .held_o           (table_held),
      .row_o            (table_row),
      .drfm_trigger_o   (drfm_trigger),
      .est_saturated_o  (est_saturated)
  );

  // ==========================================================================
  // Requests and hold
  // ==========================================================================

  req_t                 req_q  [NUM_BANKS];
  req_t                 cand   [NUM_BANKS];
  logic [NUM_BANKS-1:0] named;
  logic [NUM_BANKS-1:0] keep;
  logic [NUM_BANKS-1:0] hold_q;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic mine;
    logic table_skip;

    assign mine = (bank == BANK_W'(b));

    // The summary does not show a DRFM of this cycle yet
    assign table_skip = drfm && mine;

    // ---- Candidate -----------------------------------------------------------
    always_comb begin
      cand[b] = '0;
      if (raa_held[b]) begin
        cand[b].kind = RFM_REQ_RFM;
      end else if (table_held[b] && !table_skip) begin
        cand[b].kind = RFM_REQ_DRFM;
        cand[b].row  = table_row[b];
      end else if (raa_want[b]) begin
        cand[b].kind = RFM_REQ_RFM;
      end else if (table_want[b] && !table_skip) begin
        cand[b].kind = RFM_REQ_DRFM;
        cand[b].row  = table_row[b];
      end
    end

    // ---- Request and hold registers --------------------------------------------
    assign named[b] = mine &&
        (((req_q[b].kind == RFM_REQ_RFM) && rfm) ||
         ((req_q[b].kind == RFM_REQ_DRFM) && drfm && (req_q[b].row == row)));
    assign keep[b] = (req_q[b].kind != RFM_REQ_NONE) && !named[b];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_q[b]  <= '0;
        hold_q[b] <= 1'b0;
      end else begin
        hold_q[b] <= regs_i.enable && (raa_held[b] || table_held[b]);
        if (!regs_i.enable) begin
          req_q[b] <= '0;
        end else if (!keep[b]) begin
          req_q[b] <= cand[b];
        end
      end
    end

    assign req_o[b] = req_q[b];
  end

  assign hold_o = hold_q;

  // ==========================================================================
  // Events
  // ==========================================================================

  always_comb begin
    evt_o                    = '0;
    evt_o.act.valid          = act;
    evt_o.act.tenant         = tenant;
    evt_o.rfm_trigger.valid  = rfm_trigger;
    evt_o.rfm_trigger.tenant = tenant;
    evt_o.drfm_trigger       = drfm_trigger;
    evt_o.raa_saturated      = raa_saturated;
    evt_o.est_saturated      = est_saturated;
  end

  // Only the row of the command address is read
  logic unused_fields;
  assign unused_fields = ^{obs_i.cmd.addr, obs_i.cmd.slot, regs_i.slack};

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_geometry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (NUM_BANKS <= stk_pkg::NUM_BANKS) && (ENTRIES >= 2));
  a_bank_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid && (obs_i.cmd.op inside {ROW_ACT, ROW_REFPB, ROW_RFM, ROW_DRFM})) |->
      (bank_ok && (32'(obs_i.cmd.bank) < CFG.banks_per_group)));
  a_no_x_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({hold_o, raa_o, evt_o}));

  // Inputs and state of the last cycle, for the checks on registered outputs
  logic                            last_valid_q;
  logic                            last_enable_q;
  logic [    RAA_W-1:0]            last_mmt_q;
  logic [NUM_BANKS-1:0]            last_keep_q;
  logic [NUM_BANKS-1:0]            last_table_want_q;
  logic [NUM_BANKS-1:0]            last_table_held_q;
  logic [NUM_BANKS-1:0][ROW_W-1:0] last_table_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    last_enable_q     <= regs_i.enable;
    last_mmt_q        <= regs_i.raa_mmt;
    last_keep_q       <= keep;
    last_table_want_q <= table_want;
    last_table_held_q <= table_held;
    last_table_row_q  <= table_row;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    logic [$bits(req_t)-1:0] shown;
    logic                    hold_level;
    logic                    drfm_new;
    logic [$bits(req_t)-1:0] last_shown_q;

    always_ff @(posedge clk_i) begin
      last_shown_q <= shown;
    end

    assign shown      = req_o[b];
    assign hold_level = last_enable_q && ((raa_o[b] >= last_mmt_q) || last_table_held_q[b]);
    assign drfm_new   = (req_o[b].kind == RFM_REQ_DRFM) && !last_keep_q[b];

    a_request_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (last_valid_q && last_enable_q && last_keep_q[b]) |-> (shown == last_shown_q));
    a_hold_level :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        last_valid_q |-> (hold_o[b] == hold_level));
    a_disabled :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !regs_i.enable |=> ((req_o[b].kind == RFM_REQ_NONE) && !hold_o[b]));
    a_kind_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_o[b].kind inside {RFM_REQ_NONE, RFM_REQ_RFM, RFM_REQ_DRFM});
    a_row_only_drfm :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (req_o[b].kind != RFM_REQ_DRFM) |-> (req_o[b].row == '0));
    a_drfm_from_summary :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (last_valid_q && drfm_new) |->
        (last_table_want_q[b] && (req_o[b].row == last_table_row_q[b])));
    a_no_x_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(shown));
  end
`endif

endmodule
