// ============================================================================
// stk_bank_ready.sv
// Readiness merge with the previous cycle's bypass
// ============================================================================

module stk_bank_ready
  import stk_pkg::*;
  import stk_bank_pkg::*;
#(
    parameter int unsigned NUM_GROUPS = 4
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // views of the stored timers in the next cycle
    input  stk_bank_pkg::stk_bank_view_t                   bank_view_i   [ NUM_BANKS],
    input  stk_bank_pkg::stk_group_view_t                  group_view_i  [NUM_GROUPS],
    input  stk_bank_pkg::stk_chan_view_t                   chan_view_i,
    // commands of this cycle with their spacings
    input  stk_pkg::stk_row_cmd_t                          row_cmd_i,
    input  stk_pkg::stk_col_cmd_t                          col_cmd_i,
    input  stk_bank_pkg::stk_row_spacing_t                 row_spacing_i,
    input  stk_bank_pkg::stk_col_spacing_t                 col_spacing_i,
    input  stk_bank_pkg::stk_timer_t                       auto_wait_i,
    // state
    input  logic                                           active_i,
    input  logic                                           awake_i,
    input  logic                                           power_down_i,
    input  logic                                           self_refresh_i,
    input  logic                                           pending_i,
    input  logic                           [NUM_BANKS-1:0] open_i,
    output stk_pkg::stk_bank_ready_t                       ready_now_o   [ NUM_BANKS],
    output stk_pkg::stk_bank_ready_t                       ready_next_o  [ NUM_BANKS],
    output stk_pkg::stk_chan_ready_t                       chan_now_o,
    output stk_pkg::stk_chan_ready_t                       chan_next_o
);

  // ---- Views of the issued commands ------------------------------------------

  typedef struct packed {
    stk_view_t rc;
    stk_view_t rp;
    stk_view_t ras;
    stk_view_t rcd_rd;
    stk_view_t rcd_wr;
    stk_view_t rfc_pb;
    stk_view_t rrefd;
    stk_view_t rrd_s;
    stk_view_t rrd_l;
    stk_view_t chan;
    stk_view_t mod;
    stk_view_t cke;
    stk_view_t srx;
  } row_view_t;

  typedef struct packed {
    stk_view_t to_pre;
    stk_view_t auto_pre;
    stk_view_t wait_pre;
    stk_view_t rd_same;
    stk_view_t rd_other;
    stk_view_t wr_same;
    stk_view_t wr_other;
  } col_view_t;

  // Where each view applies
  typedef struct packed {
    logic [NUM_BANKS-1:0]  act_bank;
    logic [NUM_BANKS-1:0]  rp_bank;
    logic [NUM_BANKS-1:0]  rfc_pb_bank;
    logic [NUM_BANKS-1:0]  rrefd_bank;
    logic [NUM_GROUPS-1:0] act_same;
    logic [NUM_GROUPS-1:0] act_other;
    logic                  any_act;
    logic                  any_rp;
    logic                  any_refpb;
  } row_select_t;

  typedef struct packed {
    logic [NUM_BANKS-1:0]  col_bank;
    logic [NUM_BANKS-1:0]  auto_bank;
    logic [NUM_GROUPS-1:0] col_same;
    logic [NUM_GROUPS-1:0] col_other;
    logic                  any_col;
    logic                  any_auto;
  } col_select_t;

  row_view_t   row_view_d;
  row_view_t   row_view_q;
  col_view_t   col_view_d;
  col_view_t   col_view_q;
  row_select_t row_select_d;
  row_select_t row_select_q;
  col_select_t col_select_d;
  col_select_t col_select_q;

  always_comb begin
    row_view_d.rc       = stk_view(row_spacing_i.rc);
    row_view_d.rp       = stk_view(row_spacing_i.rp);
    row_view_d.ras      = stk_view(row_spacing_i.ras);
    row_view_d.rcd_rd   = stk_view(row_spacing_i.rcd_rd);
    row_view_d.rcd_wr   = stk_view(row_spacing_i.rcd_wr);
    row_view_d.rfc_pb   = stk_view(row_spacing_i.rfc_pb);
    row_view_d.rrefd    = stk_view(row_spacing_i.rrefd);
    row_view_d.rrd_s    = stk_view(row_spacing_i.rrd_s);
    row_view_d.rrd_l    = stk_view(row_spacing_i.rrd_l);
    row_view_d.chan     = stk_view(row_spacing_i.chan);
    row_view_d.mod      = stk_view(row_spacing_i.mod);
    row_view_d.cke      = stk_view(row_spacing_i.cke);
    row_view_d.srx      = stk_view(row_spacing_i.srx);

    col_view_d.to_pre   = stk_view(col_spacing_i.to_pre);
    col_view_d.auto_pre = stk_view(col_spacing_i.auto_pre);
    col_view_d.wait_pre = stk_view(auto_wait_i);
    col_view_d.rd_same  = stk_view(col_spacing_i.rd_same);
    col_view_d.rd_other = stk_view(col_spacing_i.rd_other);
    col_view_d.wr_same  = stk_view(col_spacing_i.wr_same);
    col_view_d.wr_other = stk_view(col_spacing_i.wr_other);
  end

  // ---- Selects of the issued commands ----------------------------------------

  logic                 row_act;
  logic                 row_pre;
  logic                 row_prea;
  logic                 row_refpb;
  logic [BANK_ID_W-1:0] row_bank;
  logic                 col_auto;
  logic [BANK_ID_W-1:0] col_bank;

  always_comb begin
    row_act   = row_cmd_i.valid && (row_cmd_i.op == ROW_ACT);
    row_pre   = row_cmd_i.valid && (row_cmd_i.op == ROW_PRE);
    row_prea  = row_cmd_i.valid && (row_cmd_i.op == ROW_PREA);
    row_refpb = row_cmd_i.valid && (row_cmd_i.op == ROW_REFPB);
    row_bank  = {row_cmd_i.bank_group, row_cmd_i.bank};
    col_auto  = (col_cmd_i.op == COL_RDA) || (col_cmd_i.op == COL_WRA);
    col_bank  = {col_cmd_i.bank_group, col_cmd_i.bank};

    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      logic row_here;
      logic col_here;
      row_here                    = (row_bank == BANK_ID_W'(b));
      col_here                    = col_cmd_i.valid && (col_bank == BANK_ID_W'(b));
      row_select_d.act_bank[b]    = row_act && row_here;
      row_select_d.rp_bank[b]     = (row_pre && row_here) || row_prea;
      row_select_d.rfc_pb_bank[b] = row_refpb && row_here;
      row_select_d.rrefd_bank[b]  = row_refpb && !row_here;
      col_select_d.col_bank[b]    = col_here;
      col_select_d.auto_bank[b]   = col_here && col_auto;
    end
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      logic row_same;
      logic col_same;
      row_same                  = (row_cmd_i.bank_group == BG_W'(g));
      col_same                  = (col_cmd_i.bank_group == BG_W'(g));
      row_select_d.act_same[g]  = row_act && row_same;
      row_select_d.act_other[g] = row_act && !row_same;
      col_select_d.col_same[g]  = col_cmd_i.valid && col_same;
      col_select_d.col_other[g] = col_cmd_i.valid && !col_same;
    end
    row_select_d.any_act   = row_act;
    row_select_d.any_rp    = row_pre || row_prea;
    row_select_d.any_refpb = row_refpb;
    col_select_d.any_col   = col_cmd_i.valid;
    col_select_d.any_auto  = col_cmd_i.valid && col_auto;
  end

  // ---- Registered views --------------------------------------------------------

  stk_bank_view_t  bank_q    [ NUM_BANKS];
  stk_group_view_t group_q   [NUM_GROUPS];
  stk_chan_view_t  chan_q;
  stk_view_t       all_pre_d;
  stk_view_t       all_rp_d;
  stk_view_t       all_pre_q;
  stk_view_t       all_rp_q;

  // Every bank's PRE and refresh views, for the all-bank commands
  always_comb begin
    stk_slot_list_t pre_now;
    stk_slot_list_t pre_next;
    stk_slot_list_t rp_now;
    stk_slot_list_t rp_next;
    pre_now  = STK_SLOT_LIST_FREE;
    pre_next = STK_SLOT_LIST_FREE;
    rp_now   = STK_SLOT_LIST_FREE;
    rp_next  = STK_SLOT_LIST_FREE;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      pre_now[b]  = bank_view_i[b].pre.now;
      pre_next[b] = bank_view_i[b].pre.next;
      rp_now[b]   = bank_view_i[b].refpb.now;
      rp_next[b]  = bank_view_i[b].refpb.next;
    end
    all_pre_d.now  = stk_merge_list(pre_now, 1'b1);
    all_pre_d.next = stk_merge_list(pre_next, 1'b1);
    all_rp_d.now   = stk_merge_list(rp_now, 1'b1);
    all_rp_d.next  = stk_merge_list(rp_next, 1'b1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        bank_q[b] <= {5{STK_VIEW_FREE}};
      end
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        group_q[g] <= {3{STK_VIEW_FREE}};
      end
      chan_q       <= {5{STK_VIEW_FREE}};
      all_pre_q    <= STK_VIEW_FREE;
      all_rp_q     <= STK_VIEW_FREE;
      row_view_q   <= {13{STK_VIEW_FREE}};
      col_view_q   <= {7{STK_VIEW_FREE}};
      row_select_q <= '0;
      col_select_q <= '0;
    end else begin
      bank_q       <= bank_view_i;
      group_q      <= group_view_i;
      chan_q       <= chan_view_i;
      all_pre_q    <= all_pre_d;
      all_rp_q     <= all_rp_d;
      row_view_q   <= row_view_d;
      col_view_q   <= col_view_d;
      row_select_q <= row_select_d;
      col_select_q <= col_select_d;
    end
  end

  // ---- Merge -------------------------------------------------------------------
  // Each readiness is the registered view of the stored timers merged with
  // the views of the previous cycle's commands at the places they apply.

  typedef struct packed {
    stk_slot_list_t now;
    stk_slot_list_t next;
  } view_list_t;

  localparam view_list_t VIEW_LIST_FREE = '{now: STK_SLOT_LIST_FREE, next: STK_SLOT_LIST_FREE};

  // The list is returned, not written through ref arguments, because
  // read_slang drops writes to a ref argument without a warning.
  function automatic view_list_t put(input view_list_t list, input int unsigned index,
                                     input stk_view_t view);
    view_list_t out;
    out             = list;
    out.now[index]  = view.now;
    out.next[index] = view.next;
    return out;
  endfunction

  stk_view_t base;
  stk_view_t mod;
  stk_view_t chan_bypass;
  stk_view_t mod_bypass;

  assign base        = chan_q.base;
  assign mod         = chan_q.mod;
  assign chan_bypass = row_view_q.chan;
  assign mod_bypass  = row_view_q.mod;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      logic       [BG_W-1:0] g;
      view_list_t            refpb;
      view_list_t            act;
      view_list_t            pre;
      view_list_t            rd;
      view_list_t            wr;
      stk_view_t             rp_bypass;
      stk_view_t             rfc_pb_bypass;
      stk_view_t             rrefd_bypass;
      stk_view_t             wait_bypass;
      stk_view_t             auto_bypass;
      g = BG_W'(b >> BA_W);

      rp_bypass = stk_view_gate(row_select_q.rp_bank[b], row_view_q.rp);
      rfc_pb_bypass = stk_view_gate(row_select_q.rfc_pb_bank[b], row_view_q.rfc_pb);
      rrefd_bypass = stk_view_gate(row_select_q.rrefd_bank[b], row_view_q.rrefd);
      wait_bypass = stk_view_gate(col_select_q.auto_bank[b], col_view_q.wait_pre);
      auto_bypass = stk_view_gate(col_select_q.auto_bank[b], col_view_q.auto_pre);

      // Channel spacings
      refpb = VIEW_LIST_FREE;
      refpb = put(refpb, 0, base);
      refpb = put(refpb, 1, mod);
      refpb = put(refpb, 2, chan_bypass);
      refpb = put(refpb, 3, mod_bypass);
      pre = refpb;
      rd = refpb;
      wr = refpb;

      // Precharge and refresh to REFPB and ACT
      refpb = put(refpb, 4, bank_q[b].refpb);
      refpb = put(refpb, 5, rp_bypass);
      refpb = put(refpb, 6, rfc_pb_bypass);
      refpb = put(refpb, 7, rrefd_bypass);
      refpb = put(refpb, 8, wait_bypass);
      refpb = put(refpb, 9, auto_bypass);

      act = refpb;
      act = put(act, 4, bank_q[b].act);
      act = put(act, 10, group_q[g].act);
      act = put(act, 11, chan_q.faw);
      act = put(act, 12, stk_view_gate(row_select_q.act_bank[b], row_view_q.rc));
      act = put(act, 13, stk_view_gate(row_select_q.act_same[g], row_view_q.rrd_l));
      act = put(act, 14, stk_view_gate(row_select_q.act_other[g], row_view_q.rrd_s));

      pre = put(pre, 4, bank_q[b].pre);
      pre = put(pre, 5, stk_view_gate(row_select_q.act_bank[b], row_view_q.ras));
      pre = put(pre, 6, stk_view_gate(col_select_q.col_bank[b], col_view_q.to_pre));

      rd = put(rd, 4, bank_q[b].rd);
      rd = put(rd, 5, group_q[g].rd);
      rd = put(rd, 6, stk_view_gate(row_select_q.act_bank[b], row_view_q.rcd_rd));
      rd = put(rd, 7, stk_view_gate(col_select_q.col_same[g], col_view_q.rd_same));
      rd = put(rd, 8, stk_view_gate(col_select_q.col_other[g], col_view_q.rd_other));

      wr = put(wr, 4, bank_q[b].wr);
      wr = put(wr, 5, group_q[g].wr);
      wr = put(wr, 6, stk_view_gate(row_select_q.act_bank[b], row_view_q.rcd_wr));
      wr = put(wr, 7, stk_view_gate(col_select_q.col_same[g], col_view_q.wr_same));
      wr = put(wr, 8, stk_view_gate(col_select_q.col_other[g], col_view_q.wr_other));

      ready_now_o[b].act = stk_merge_list(act.now, active_i && !open_i[b]);
      ready_now_o[b].pre = stk_merge_list(pre.now, active_i && open_i[b]);
      ready_now_o[b].rd = stk_merge_list(rd.now, active_i && open_i[b]);
      ready_now_o[b].wr = stk_merge_list(wr.now, active_i && open_i[b]);
      ready_now_o[b].refpb = stk_merge_list(refpb.now, awake_i && !open_i[b]);

      ready_next_o[b].act = stk_merge_list(act.next, active_i && !open_i[b]);
      ready_next_o[b].pre = stk_merge_list(pre.next, active_i && open_i[b]);
      ready_next_o[b].rd = stk_merge_list(rd.next, active_i && open_i[b]);
      ready_next_o[b].wr = stk_merge_list(wr.next, active_i && open_i[b]);
      ready_next_o[b].refpb = stk_merge_list(refpb.next, awake_i && !open_i[b]);
    end
  end

  // REFAB, MRS, PDE and SRE need every bank idle, so they wait on every
  // bank's precharge and refresh timer. MRS does not wait for tMOD.
  always_comb begin
    logic       all_closed;
    view_list_t cmd;
    view_list_t prea;
    view_list_t idle;
    view_list_t mrs;
    view_list_t pdx;
    view_list_t srx;
    all_closed = (open_i == '0);

    cmd = VIEW_LIST_FREE;
    cmd = put(cmd, 0, base);
    cmd = put(cmd, 1, mod);
    cmd = put(cmd, 2, chan_bypass);
    cmd = put(cmd, 3, mod_bypass);

    prea = cmd;
    prea = put(prea, 4, all_pre_q);
    prea = put(prea, 5, stk_view_gate(row_select_q.any_act, row_view_q.ras));
    prea = put(prea, 6, stk_view_gate(col_select_q.any_col, col_view_q.to_pre));

    idle = cmd;
    idle = put(idle, 4, all_rp_q);
    idle = put(idle, 5, stk_view_gate(row_select_q.any_rp, row_view_q.rp));
    idle = put(idle, 6, stk_view_gate(row_select_q.any_refpb, row_view_q.rfc_pb));
    idle = put(idle, 7, stk_view_gate(row_select_q.any_refpb, row_view_q.rrefd));
    idle = put(idle, 8, stk_view_gate(col_select_q.any_auto, col_view_q.wait_pre));
    idle = put(idle, 9, stk_view_gate(col_select_q.any_auto, col_view_q.auto_pre));

    mrs = idle;
    mrs.now[1]  = STK_SLOT_FREE;
    mrs.now[3]  = STK_SLOT_FREE;
    mrs.next[1] = STK_SLOT_FREE;
    mrs.next[3] = STK_SLOT_FREE;

    pdx = cmd;
    pdx = put(pdx, 4, chan_q.pdx);
    pdx = put(pdx, 5, row_view_q.cke);

    srx = cmd;
    srx = put(srx, 4, chan_q.srx);
    srx = put(srx, 5, row_view_q.srx);

    chan_now_o.prea   = stk_merge_list(prea.now, awake_i);
    chan_now_o.refab  = stk_merge_list(idle.now, awake_i && all_closed);
    chan_now_o.mrs    = stk_merge_list(mrs.now, active_i && all_closed);
    chan_now_o.pde    = stk_merge_list(idle.now, active_i && all_closed);
    chan_now_o.sre    = stk_merge_list(idle.now, active_i && all_closed);
    chan_now_o.pdx    = stk_merge_list(pdx.now, power_down_i);
    chan_now_o.srx    = stk_merge_list(srx.now, self_refresh_i && !pending_i);

    chan_next_o.prea  = stk_merge_list(prea.next, awake_i);
    chan_next_o.refab = stk_merge_list(idle.next, awake_i && all_closed);
    chan_next_o.mrs   = stk_merge_list(mrs.next, active_i && all_closed);
    chan_next_o.pde   = stk_merge_list(idle.next, active_i && all_closed);
    chan_next_o.sre   = stk_merge_list(idle.next, active_i && all_closed);
    chan_next_o.pdx   = stk_merge_list(pdx.next, power_down_i);
    chan_next_o.srx   = stk_merge_list(srx.next, self_refresh_i && !pending_i);
  end

  // Column address, row address and slots are already in the spacings
  logic unused_fields;
  assign unused_fields = ^{row_cmd_i.addr, row_cmd_i.slot, col_cmd_i.column, col_cmd_i.slot};

  // ---- Assertions --------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_act_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(row_select_q.act_bank));
  a_one_col_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(col_select_q.col_bank));
  a_auto_is_col :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (col_select_q.auto_bank & ~col_select_q.col_bank) == '0);
  a_power_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {active_i, power_down_i, self_refresh_i}
  ));
`endif

endmodule
