// ============================================================================
// stk_sched_entry.sv
// Scheduler entry state, enqueue and entry updates
// ============================================================================

module stk_sched_entry
  import stk_pkg::*;
  import stk_sched_pkg::*;
#(
    parameter  int unsigned DEPTH     = 64,
    parameter  int unsigned RMW_DEPTH = 16,
    parameter  type         req_t     = stk_pkg::stk_chan_req_t,
    localparam int unsigned IDX_W     = stk_clog2(DEPTH),
    localparam int unsigned RMW_IDX_W = stk_clog2(RMW_DEPTH)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // enqueue
    input  logic                                      enq_valid_i,
    input  req_t                                      enq_req_i,
    // bank state
    input  stk_pkg::stk_bank_state_t                  bank_state_i  [NUM_BANKS],
    output logic                                      enq_ready_o,
    output logic                     [   ENTRY_W-1:0] enq_entry_o,
    output logic                                      enq_fire,
    output logic                     [     DEPTH-1:0] enq_onehot,
    output logic                     [     IDX_W-1:0] enq_index_q,
    // entry state
    output logic                     [     DEPTH-1:0] alloc_q,
    output logic                     [     DEPTH-1:0] pend_q,
    output logic                     [     DEPTH-1:0] settled_q,
    output logic                     [     DEPTH-1:0] hit_q,
    output logic                     [     DEPTH-1:0] lc_q,
    output logic                     [     DEPTH-1:0] scrub_q,
    output logic                     [     DEPTH-1:0] dep_q         [    DEPTH],
    output kind_e                                     kind_q        [    DEPTH],
    output phase_e                                    phase_q       [    DEPTH],
    output bank_id_t                                  bank_q        [    DEPTH],
    output logic                     [     ROW_W-1:0] row_q         [    DEPTH],
    output logic                     [     COL_W-1:0] column_q      [    DEPTH],
    output logic                     [    PORT_W-1:0] port_q        [    DEPTH],
    output logic                     [RSP_SLOT_W-1:0] slot_q        [    DEPTH],
    output logic                     [RMW_SLOT_W-1:0] rmw_slot_q    [    DEPTH],
    output stk_tenant_t                               tenant_q      [    DEPTH],
    // enqueue stage
    output stage_t                                    stage_q,
    output logic                                      stage_hit_q,
    // issued commands
    input  logic                                      act_fire,
    input  bank_id_t                                  act_bank,
    input  logic                     [     ROW_W-1:0] act_row,
    input  logic                     [ NUM_BANKS-1:0] row_close,
    input  logic                                      col_fire,
    input  logic                                      col_ap,
    input  bank_id_t                                  col_bank,
    // issue effects
    input  logic                     [     DEPTH-1:0] release_vec,
    input  logic                     [     DEPTH-1:0] read_done_vec,
    input  logic                     [     DEPTH-1:0] rmw_read_vec,
    input  logic                     [ RMW_IDX_W-1:0] rmw_free_index,
    // merge results and write-buffer frees
    input  stk_pkg::stk_rmw_done_t                    rmw_done_i,
    input  stk_pkg::stk_entry_evt_t                   wbuf_free_i
);

  typedef logic [DEPTH-1:0] entry_vec_t;

  // ==========================================================================
  // Entry state
  // ==========================================================================

  // alloc_q holds the storage (and write-buffer line) of an entry, pend_q is
  // set until its final command issues, settled_q once its dependency vector
  // and row-hit bit have been computed.

  logic              enq_ready_q;
  logic              stage_valid_q;
  logic  [IDX_W-1:0] stage_index_q;

  // ==========================================================================
  // Enqueue
  // ==========================================================================

  kind_e             enq_kind;

  assign enq_fire = enq_valid_i && enq_ready_q;
  assign enq_kind = !enq_req_i.write ? KIND_READ : (enq_req_i.partial ? KIND_RMW : KIND_WRITE);

  always_comb begin
    enq_onehot = '0;
    enq_onehot[enq_index_q] = enq_fire;
  end

  // ---- Free entry select -----------------------------------------------------
  // Two candidates come from registered state, one for a cycle without an
  // enqueue and one that skips the entry taken now. An entry freed in this
  // cycle becomes selectable one cycle later.

  entry_vec_t             free_now;
  entry_vec_t             free_after;
  logic                   free_now_any;
  logic                   free_after_any;
  logic       [IDX_W-1:0] free_now_index;
  logic       [IDX_W-1:0] free_after_index;

  assign free_now   = ~alloc_q;
  assign free_after = free_now & ~(entry_vec_t'(1) << enq_index_q);

  always_comb begin
    free_now_any     = 1'b0;
    free_after_any   = 1'b0;
    free_now_index   = '0;
    free_after_index = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (free_now[i]) begin
        free_now_any   = 1'b1;
        free_now_index = IDX_W'(i);
      end
      if (free_after[i]) begin
        free_after_any   = 1'b1;
        free_after_index = IDX_W'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_ready_q <= 1'b1;
      enq_index_q <= '0;
    end else if (enq_fire) begin
      enq_ready_q <= free_after_any;
      enq_index_q <= free_after_index;
    end else begin
      enq_ready_q <= free_now_any;
      enq_index_q <= free_now_index;
    end
  end

  assign enq_ready_o = enq_ready_q;
  assign enq_entry_o = ENTRY_W'(enq_index_q);

  // ---- Enqueue stage ---------------------------------------------------------
  // The request is written into its entry at the enqueue edge. Its dependency
  // vector and row-hit bit are computed in the next cycle against registered
  // entries, and the entry can be picked from the cycle after that.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_index_q <= '0;
      stage_q       <= '0;
    end else begin
      stage_valid_q <= enq_fire;
      if (enq_fire) begin
        stage_index_q  <= enq_index_q;
        stage_q.kind   <= enq_kind;
        stage_q.bank   <= {enq_req_i.bank_group, enq_req_i.bank};
        stage_q.row    <= enq_req_i.row;
        stage_q.column <= enq_req_i.column;
      end
    end
  end

  // ==========================================================================
  // Entry updates
  // ==========================================================================

  // ---- Dependency compare ----------------------------------------------------
  // Every pending entry other than the staged one is older than it. Entries
  // whose final command issues in this cycle are left out.

  entry_vec_t stage_match;
  entry_vec_t stage_dep;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      stage_match[i] = pend_q[i] && (32'(stage_index_q) != i) &&
          (bank_q[i] == stage_q.bank) && (row_q[i] == stage_q.row) &&
          (column_q[i] == stage_q.column) &&
          !((stage_q.kind == KIND_READ) && (kind_q[i] == KIND_READ));
    end
  end

  assign stage_dep = stage_match & ~release_vec;

  // ---- Row-hit update --------------------------------------------------------
  // The staged entry starts from stage_hit_q and takes this cycle's commands
  // like every other entry.

  logic       [NUM_BANKS-1:0] bank_close;
  entry_vec_t                 hit_next;

  always_comb begin
    bank_close = row_close;
    if (col_fire && col_ap) begin
      bank_close[col_bank] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      logic hit_base;
      hit_base = (stage_valid_q && (32'(stage_index_q) == i)) ? stage_hit_q : hit_q[i];
      if (act_fire && (bank_q[i] == act_bank)) begin
        hit_next[i] = (row_q[i] == act_row);
      end else if (bank_close[bank_q[i]]) begin
        hit_next[i] = 1'b0;
      end else begin
        hit_next[i] = hit_base;
      end
    end
  end

  // ---- Staged row hit --------------------------------------------------------
  // The request is compared with the bank state, which holds every command
  // before the enqueue cycle, and then takes that cycle's commands by the rule
  // above. The registered bit equals the bank state compare of the staged
  // entry in the following cycle, and it keeps the bank state off the
  // auto-precharge choice of the column command.

  bank_id_t enq_bank;
  logic     enq_state_hit;
  logic     enq_hit_next;

  assign enq_bank = {enq_req_i.bank_group, enq_req_i.bank};
  assign enq_state_hit = bank_state_i[enq_bank].open &&
      (bank_state_i[enq_bank].row == enq_req_i.row);

  always_comb begin
    if (act_fire && (enq_bank == act_bank)) begin
      enq_hit_next = (enq_req_i.row == act_row);
    end else if (bank_close[enq_bank]) begin
      enq_hit_next = 1'b0;
    end else begin
      enq_hit_next = enq_state_hit;
    end
  end

  // ---- Control state ---------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q     <= '0;
      pend_q      <= '0;
      settled_q   <= '0;
      hit_q       <= '0;
      stage_hit_q <= 1'b0;
      lc_q        <= '0;
      scrub_q     <= '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        dep_q[i]   <= '0;
        kind_q[i]  <= KIND_READ;
        phase_q[i] <= PHASE_READ;
      end
    end else begin
      alloc_q <= (alloc_q & ~read_done_vec) | enq_onehot;
      if (wbuf_free_i.valid) begin
        alloc_q[wbuf_free_i.entry[IDX_W-1:0]] <= 1'b0;
      end
      pend_q <= (pend_q & ~release_vec) | enq_onehot;
      hit_q <= hit_next & ~enq_onehot;
      stage_hit_q <= enq_fire && enq_hit_next;
      if (enq_fire) begin
        lc_q[enq_index_q]    <= enq_req_i.lc;
        scrub_q[enq_index_q] <= enq_req_i.scrub;
      end
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (enq_onehot[i]) begin
          settled_q[i] <= 1'b0;
          dep_q[i]     <= '0;
          kind_q[i]    <= enq_kind;
          phase_q[i]   <= enq_req_i.write && !enq_req_i.partial ? PHASE_WRITE : PHASE_READ;
        end else if (stage_valid_q && (32'(stage_index_q) == i)) begin
          settled_q[i] <= 1'b1;
          dep_q[i]     <= stage_dep;
        end else begin
          dep_q[i] <= dep_q[i] & ~release_vec;
        end
        if (rmw_read_vec[i]) begin
          phase_q[i] <= PHASE_WAIT;
        end
        if (rmw_done_i.valid && !rmw_done_i.skip && (32'(rmw_done_i.entry) == i)) begin
          phase_q[i] <= PHASE_WRITE;
        end
      end
    end
  end

  // ---- Entry fields ----------------------------------------------------------
  // Address and tag fields are data and carry no reset, because they are
  // only read while the entry is allocated.

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (enq_onehot[i]) begin
        bank_q[i]   <= {enq_req_i.bank_group, enq_req_i.bank};
        row_q[i]    <= enq_req_i.row;
        column_q[i] <= enq_req_i.column;
        port_q[i]   <= enq_req_i.port;
        slot_q[i]   <= enq_req_i.slot;
        tenant_q[i] <= enq_req_i.tenant;
      end
      if (rmw_read_vec[i]) begin
        rmw_slot_q[i] <= RMW_SLOT_W'(rmw_free_index);
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [IDX_W-1:0] rmw_done_index;
  logic [IDX_W-1:0] wbuf_free_index;

  assign rmw_done_index  = rmw_done_i.entry[IDX_W-1:0];
  assign wbuf_free_index = wbuf_free_i.entry[IDX_W-1:0];

  // ---- Handshakes and events -------------------------------------------------
  a_enq_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_valid_i |-> enq_ready_o);
  a_enq_entry_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_ready_o |-> !alloc_q[enq_index_q]);
  a_skip_scrub :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rmw_done_i.valid && rmw_done_i.skip) |-> scrub_q[rmw_done_index]);
  a_wbuf_free_not_skip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (wbuf_free_i.valid && rmw_done_i.valid && rmw_done_i.skip) |->
      (wbuf_free_index != rmw_done_index));

  // ---- Entry state -----------------------------------------------------------
  a_pend_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pend_q & ~alloc_q) == '0);

  // ---- Staged row hit --------------------------------------------------------
  logic stage_state_hit;

  assign stage_state_hit = bank_state_i[stage_q.bank].open &&
      (bank_state_i[stage_q.bank].row == stage_q.row);

  a_stage_hit_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_q |-> (stage_hit_q == stage_state_hit));
  a_stage_hit_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_hit_q |-> stage_valid_q);
`endif

endmodule
