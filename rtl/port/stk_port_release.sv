// ============================================================================
// stk_port_release.sv
// AXI read reorder release in per-ID order
// ============================================================================

module stk_port_release #(
    parameter  stk_pkg::stk_cfg_t CFG    = stk_pkg::STK_CFG_AXI,
    localparam int unsigned       TRK_N  = CFG.rd_outstanding,
    localparam int unsigned       SLOTS  = CFG.rd_outstanding,
    localparam int unsigned       TRK_IW = (TRK_N <= 1) ? 1 : $clog2(TRK_N),
    localparam int unsigned       SLOT_W = (SLOTS <= 1) ? 1 : $clog2(SLOTS),
    localparam int unsigned       CH_N   = CFG.num_channels
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    // Tracker allocation at AR
    output logic                                                      alloc_avail_o,
    output logic                     [                    TRK_IW-1:0] alloc_index_o,
    input  logic                                                      alloc_i,
    input  logic                     [             stk_pkg::ID_W-1:0] alloc_id_i,
    input  logic                     [     stk_port_pkg::BEATS_W-1:0] alloc_beats_i,
    input  stk_pkg::stk_tenant_t                                      alloc_tenant_i,
    output logic                                                      alloc_conflict_o,
    // Line split, in acceptance order
    input  logic                                                      link_i,
    input  logic                     [                    SLOT_W-1:0] link_slot_i,
    input  logic                     [                    TRK_IW-1:0] link_tracker_i,
    input  logic                                                      link_first_i,
    input  logic                                                      link_last_i,
    input  logic                     [stk_port_pkg::LINE_BEATS_W-1:0] link_beats_i,
    // Read lines granted by admission, one per channel
    input  logic                     [                      CH_N-1:0] admit_i,
    input  logic                     [                    SLOT_W-1:0] admit_slot_i    [CH_N],
    // Lines landing in the response buffer
    input  logic                                                      arrive_a_i,
    input  logic                     [                    SLOT_W-1:0] arrive_a_slot_i,
    input  logic                                                      arrive_b_i,
    input  logic                     [                    SLOT_W-1:0] arrive_b_slot_i,
    input  logic                     [                     SLOTS-1:0] arrived_i,
    input  logic                     [                     SLOTS-1:0] decerr_i,
    // Response buffer read and slot release
    output logic                                                      rd_en_o,
    output logic                     [                    SLOT_W-1:0] rd_slot_o,
    input  stk_pkg::stk_resp_e                                        rd_resp_i,
    input  stk_pkg::stk_data_t                                        rd_data_i,
    output logic                                                      free_o,
    output logic                     [                    SLOT_W-1:0] free_slot_o,
    // R channel
    output logic                                                      r_valid_o,
    input  logic                                                      r_ready_i,
    output stk_pkg::stk_axi_r_t                                       r_o,
    // Read latency, one sample per transaction
    output stk_pkg::stk_lat_sample_t                                  lat_sample_o,
    output logic                                                      idle_o
);

  import stk_pkg::*;
  import stk_port_pkg::*;

  localparam int unsigned R_DEPTH = 4;
  localparam int unsigned R_COUNT_W = $clog2(R_DEPTH + 1);

  // ==========================================================================
  // Trackers
  // ==========================================================================

  logic [ TRK_N-1:0] trk_used;
  logic [ TRK_N-1:0] trk_valid;
  logic [ TRK_N-1:0] trk_head;
  logic [  ID_W-1:0] trk_id            [TRK_N];
  logic [TRK_IW-1:0] trk_prev          [TRK_N];
  logic [ TRK_N-1:0] trk_split_done;
  logic              trk_release;
  logic [TRK_IW-1:0] trk_release_index;

  stk_port_tracker #(
      .N   (TRK_N),
      .ID_W(ID_W)
  ) u_tracker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_avail_o   (alloc_avail_o),
      .alloc_index_o   (alloc_index_o),
      .alloc_i         (alloc_i),
      .alloc_id_i      (alloc_id_i),
      .alloc_tenant_i  (alloc_tenant_i),
      .alloc_conflict_o(alloc_conflict_o),
      .split_i         (link_i),
      .split_index_i   (link_tracker_i),
      .split_last_i    (link_last_i),
      .free_i          (trk_release),
      .free_index_i    (trk_release_index),
      .used_o          (trk_used),
      .valid_o         (trk_valid),
      .head_o          (trk_head),
      .id_o            (trk_id),
      .prev_o          (trk_prev),
      .split_done_o    (trk_split_done)
  );

  logic [     BEATS_W-1:0] trk_beats_q       [TRK_N];
  logic [      SLOT_W-1:0] trk_first_slot_q  [TRK_N];
  logic [LINE_BEATS_W-1:0] trk_first_beats_q [TRK_N];
  logic [       TRK_N-1:0] trk_first_ready_q;

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      trk_beats_q[alloc_index_o] <= alloc_beats_i;
    end
    if (link_i && link_first_i) begin
      trk_first_slot_q[link_tracker_i]  <= link_slot_i;
      trk_first_beats_q[link_tracker_i] <= link_beats_i;
    end
  end

  // ==========================================================================
  // Split progress
  // ==========================================================================
  // At most one transaction is part way through its split. A transaction of
  // more line requests than slots can never be split whole, so it may start
  // once it holds every slot and all of them are admitted. It then frees its
  // own slots only as it takes new ones, and no other transaction holds any.

  localparam int unsigned USED_W = $clog2(SLOTS + 1);

  logic [      USED_W-1:0] used_q;
  logic                    partial_q;
  logic [      TRK_IW-1:0] partial_trk_q;
  logic [      USED_W-1:0] partial_held_q;
  logic                    partial_free;
  logic                    partial_full;

  // ==========================================================================
  // Line lists
  // ==========================================================================
  // The lines of one transaction form a list through their slots, built in
  // split order. A slot stays allocated until its successor is linked, so a
  // late link never lands on a reused slot.

  logic [      TRK_IW-1:0] slot_owner_q      [SLOTS];
  logic [       SLOTS-1:0] slot_first_q;
  logic [       SLOTS-1:0] slot_next_valid_q;
  logic [      SLOT_W-1:0] slot_next_q       [SLOTS];
  logic [LINE_BEATS_W-1:0] slot_next_beats_q [SLOTS];
  logic [      SLOT_W-1:0] prev_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_first_q      <= '0;
      slot_next_valid_q <= '0;
      prev_slot_q       <= '0;
    end else if (link_i) begin
      slot_first_q[link_slot_i]      <= link_first_i;
      slot_next_valid_q[link_slot_i] <= 1'b0;
      if (!link_first_i) begin
        slot_next_valid_q[prev_slot_q] <= 1'b1;
      end
      prev_slot_q <= link_slot_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_i) begin
      slot_owner_q[link_slot_i] <= link_tracker_i;
      if (!link_first_i) begin
        slot_next_q[prev_slot_q]       <= link_slot_i;
        slot_next_beats_q[prev_slot_q] <= link_beats_i;
      end
    end
  end

  // ==========================================================================
  // Lines admitted
  // ==========================================================================

  logic [ TRK_N-1:0] trk_admitted;
  logic [USED_W-1:0] trk_pending  [TRK_N];

  stk_port_admit #(
      .CFG(CFG)
  ) u_admit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_i        (link_i),
      .link_tracker_i(link_tracker_i),
      .grant_i       (admit_i),
      .grant_slot_i  (admit_slot_i),
      .refuse_i      (arrive_b_i),
      .refuse_slot_i (arrive_b_slot_i),
      .slot_owner_i  (slot_owner_q),
      .admitted_o    (trk_admitted),
      .pending_o     (trk_pending)
  );

  // ==========================================================================
  // Pick the next transaction
  // ==========================================================================
  // A transaction may start once every one of its lines is admitted, its
  // first line has landed and no older transaction of its ID remains, other
  // than the one active or queued next, which finish before it. While active
  // it then waits only on channels, never on admission. The queued
  // transaction keeps only its tracker index, and its fields are read from
  // the tracker at load, to keep the tracker field mux out of the pick path.

  logic                    act_valid_q;
  logic [      TRK_IW-1:0] act_trk_q;
  logic [        ID_W-1:0] act_id_q;
  logic [     BEATS_W-1:0] act_txn_left_q;
  logic [      SLOT_W-1:0] act_slot_q;
  logic [LINE_BEATS_W-1:0] act_line_left_q;
  logic                    act_line_done_q;

  logic                    nxt_valid_q;
  logic [      TRK_IW-1:0] nxt_trk_q;

  logic [       TRK_N-1:0] after_active;
  logic [       TRK_N-1:0] after_next;
  logic [       TRK_N-1:0] eligible;
  logic [       TRK_N-1:0] pick_onehot;
  logic [      TRK_IW-1:0] pick_index;
  logic                    pick_valid;
  logic                    pick_take;
  logic                    load;

  // Successors are found by comparing each tracker's predecessor with the
  // active and queued trackers, rather than by decoding their next pointers.
  always_comb begin
    for (int unsigned t = 0; t < TRK_N; t++) begin
      after_active[t] = act_valid_q && (trk_prev[t] == act_trk_q);
      after_next[t]   = nxt_valid_q && (trk_prev[t] == nxt_trk_q);
    end
  end

  assign eligible = trk_valid & trk_first_ready_q & (trk_head | after_active | after_next) &
      trk_admitted & (trk_split_done | {TRK_N{partial_full}});

  stk_rr_arb #(
      .N(TRK_N)
  ) u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (eligible),
      .advance_i    (pick_take),
      .grant_o      (pick_onehot),
      .grant_idx_o  (pick_index),
      .grant_valid_o(pick_valid)
  );

  assign pick_take = pick_valid && (!nxt_valid_q || load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nxt_valid_q <= 1'b0;
    end else if (pick_take) begin
      nxt_valid_q <= 1'b1;
    end else if (load) begin
      nxt_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_take) begin
      nxt_trk_q <= pick_index;
    end
  end

  // ---- First line landed -----------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_first_ready_q <= '0;
    end else begin
      for (int unsigned t = 0; t < TRK_N; t++) begin
        if (pick_take && pick_onehot[t]) begin
          trk_first_ready_q[t] <= 1'b0;
        end
        if (arrive_a_i && slot_first_q[arrive_a_slot_i] &&
            32'(slot_owner_q[arrive_a_slot_i]) == t) begin
          trk_first_ready_q[t] <= 1'b1;
        end
        if (arrive_b_i && slot_first_q[arrive_b_slot_i] &&
            32'(slot_owner_q[arrive_b_slot_i]) == t) begin
          trk_first_ready_q[t] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Active transaction, one beat per cycle
  // ==========================================================================

  logic [R_COUNT_W-1:0] r_count;
  logic                 in_flight_q;
  logic                 credit_ok;
  logic                 issue;
  logic                 last_of_line;
  logic                 last_of_txn;
  logic                 link_ok;
  logic                 advance_now;
  logic                 advance_late;
  logic                 finish;

  assign credit_ok    = (32'(r_count) + 32'(in_flight_q)) < R_DEPTH;
  assign issue        = act_valid_q && !act_line_done_q && arrived_i[act_slot_q] && credit_ok;
  assign last_of_line = (act_line_left_q == LINE_BEATS_W'(1));
  assign last_of_txn  = (act_txn_left_q == BEATS_W'(1));
  assign link_ok      = slot_next_valid_q[act_slot_q];
  assign advance_now  = issue && last_of_line && !last_of_txn && link_ok;
  assign advance_late = act_valid_q && act_line_done_q && link_ok;
  assign finish       = issue && last_of_txn;
  assign load         = nxt_valid_q && (!act_valid_q || finish);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_valid_q     <= 1'b0;
      act_line_done_q <= 1'b0;
    end else if (load) begin
      act_valid_q     <= 1'b1;
      act_line_done_q <= 1'b0;
    end else if (finish) begin
      act_valid_q     <= 1'b0;
      act_line_done_q <= 1'b0;
    end else if (advance_now || advance_late) begin
      act_line_done_q <= 1'b0;
    end else if (issue && last_of_line) begin
      act_line_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      act_trk_q       <= nxt_trk_q;
      act_id_q        <= trk_id[nxt_trk_q];
      act_txn_left_q  <= trk_beats_q[nxt_trk_q];
      act_slot_q      <= trk_first_slot_q[nxt_trk_q];
      act_line_left_q <= trk_first_beats_q[nxt_trk_q];
    end else begin
      if (issue) begin
        act_txn_left_q  <= act_txn_left_q - 1'b1;
        act_line_left_q <= act_line_left_q - 1'b1;
      end
      if (advance_now || advance_late) begin
        act_slot_q      <= slot_next_q[act_slot_q];
        act_line_left_q <= slot_next_beats_q[act_slot_q];
      end
    end
  end

  assign trk_release       = finish;
  assign trk_release_index = act_trk_q;

  assign rd_en_o           = issue;
  assign rd_slot_o         = act_slot_q;
  assign free_o            = (issue && last_of_line && (last_of_txn || link_ok)) || advance_late;
  assign free_slot_o       = act_slot_q;

  // ---- Split progress --------------------------------------------------------

  assign partial_free      = free_o && partial_q && (act_trk_q == partial_trk_q);
  assign partial_full      = partial_q && (32'(partial_held_q) == SLOTS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q         <= '0;
      partial_q      <= 1'b0;
      partial_trk_q  <= '0;
      partial_held_q <= '0;
    end else begin
      used_q <= used_q + USED_W'(link_i) - USED_W'(free_o);
      if (link_i) begin
        partial_q     <= !link_last_i;
        partial_trk_q <= link_tracker_i;
      end
      if (link_i && link_first_i) begin
        partial_held_q <= USED_W'(1);
      end else begin
        partial_held_q <= partial_held_q + USED_W'(link_i) - USED_W'(partial_free);
      end
    end
  end

  // ==========================================================================
  // R output
  // ==========================================================================

  logic                  beat_last_q;
  logic                  beat_decerr_q;
  logic       [ID_W-1:0] beat_id_q;
  stk_axi_r_t            r_push;
  logic                  r_full;
  logic                  r_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= 1'b0;
    end else begin
      in_flight_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      beat_last_q   <= last_of_txn;
      beat_decerr_q <= decerr_i[act_slot_q];
      beat_id_q     <= act_id_q;
    end
  end

  // A line outside the window carries no data from any tenant
  assign r_push.id   = beat_id_q;
  assign r_push.data = beat_decerr_q ? '0 : rd_data_i;
  assign r_push.resp = beat_decerr_q ? RESP_DECERR : rd_resp_i;
  assign r_push.last = beat_last_q;

  stk_fifo #(
      .data_t(stk_axi_r_t),
      .DEPTH (R_DEPTH)
  ) u_r (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (in_flight_q),
      .push_data_i(r_push),
      .full_o     (r_full),
      .pop_i      (r_valid_o && r_ready_i),
      .pop_data_o (r_o),
      .empty_o    (r_empty),
      .count_o    (r_count)
  );

  assign r_valid_o = !r_empty;
  assign idle_o    = (trk_used == '0) && r_empty && !in_flight_q;

  // ==========================================================================
  // Read latency
  // ==========================================================================
  // A transaction is stamped with a 17-bit time at AR and counts the passes
  // of time over a 2^15 boundary, up to three. With fewer than three passes
  // the elapsed time is below 2^17, so the stamp difference is exact. Three
  // passes mean more than 2^16 cycles, and the sample saturates.

  localparam int unsigned TIME_W = LATENCY_W + 1;
  localparam int unsigned PASS_W = TURNS_W;
  localparam int unsigned LAT_DEPTH = R_DEPTH;
  localparam int unsigned LAT_IW = $clog2(LAT_DEPTH);

  typedef struct packed {
    stk_tenant_t       tenant;
    logic [TIME_W-1:0] stamp;
    logic [PASS_W-1:0] passes;
  } lat_tag_t;

  logic [TIME_W-1:0] now;
  logic              tick;

  stk_port_stamp #(
      .WIDTH    (TIME_W),
      .TURN_LOG2(TIME_W - 2)
  ) u_stamp (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .now_o (now),
      .turn_o(tick)
  );

  // ---- Per tracker -----------------------------------------------------------

  lat_tag_t trk_lat_q[TRK_N];

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < TRK_N; t++) begin
      if (alloc_i && 32'(alloc_index_o) == t) begin
        trk_lat_q[t].tenant <= alloc_tenant_i;
        trk_lat_q[t].stamp  <= now;
        trk_lat_q[t].passes <= PASS_W'(tick);
      end else begin
        trk_lat_q[t].passes <= turns_add(trk_lat_q[t].passes, tick);
      end
    end
  end

  // ---- Last beats in the R queue ---------------------------------------------
  // The tag leaves its tracker with the last beat and waits beside the R queue
  // for the RLAST handshake, still counting passes.

  lat_tag_t              finish_tag_q;
  lat_tag_t              lat_q        [LAT_DEPTH];
  logic     [LAT_IW-1:0] lat_wr_q;
  logic     [LAT_IW-1:0] lat_rd_q;
  logic     [  LAT_IW:0] lat_count_q;
  logic                  lat_push;
  logic                  lat_pop;

  always_ff @(posedge clk_i) begin
    if (finish) begin
      finish_tag_q        <= trk_lat_q[act_trk_q];
      finish_tag_q.passes <= turns_add(trk_lat_q[act_trk_q].passes, tick);
    end
  end

  assign lat_push = in_flight_q && beat_last_q;
  assign lat_pop  = r_valid_o && r_ready_i && r_o.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lat_wr_q    <= '0;
      lat_rd_q    <= '0;
      lat_count_q <= '0;
    end else begin
      lat_count_q <= lat_count_q + (LAT_IW + 1)'(lat_push) - (LAT_IW + 1)'(lat_pop);
      if (lat_push) begin
        lat_wr_q <= lat_wr_q + 1'b1;
      end
      if (lat_pop) begin
        lat_rd_q <= lat_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < LAT_DEPTH; i++) begin
      if (lat_push && 32'(lat_wr_q) == i) begin
        lat_q[i]        <= finish_tag_q;
        lat_q[i].passes <= turns_add(finish_tag_q.passes, tick);
      end else begin
        lat_q[i].passes <= turns_add(lat_q[i].passes, tick);
      end
    end
  end

  // ---- Sample ----------------------------------------------------------------

  lat_tag_t              done_tag;
  logic     [TIME_W-1:0] elapsed;
  logic                  saturate;

  assign done_tag = lat_q[lat_rd_q];
  assign elapsed  = now - done_tag.stamp;
  assign saturate = (done_tag.passes == '1) || (elapsed >= TIME_W'({LATENCY_W{1'b1}}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lat_sample_o <= '0;
    end else begin
      lat_sample_o.valid  <= lat_pop;
      lat_sample_o.tenant <= done_tag.tenant;
      lat_sample_o.cycles <= saturate ? '1 : elapsed[LATENCY_W-1:0];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_r_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q |-> !r_full);
  a_link_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   link_i && !link_first_i |-> slot_owner_q[prev_slot_q] == link_tracker_i);
  a_link_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_i |-> link_beats_i != '0);
  a_active_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   act_valid_q |-> trk_valid[act_trk_q] &&
                   slot_owner_q[act_slot_q] == act_trk_q);
  a_finish_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish |-> trk_head[act_trk_q]);
  a_pick_not_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pick_take |-> !(act_valid_q && pick_index == act_trk_q) &&
                   !(nxt_valid_q && pick_index == nxt_trk_q));
  a_r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid_o && !r_ready_i |=> r_valid_o && $stable(
      r_o
  ));
  a_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pick_onehot));
  a_one_partial :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pick_take && !trk_split_done[pick_index] |->
                   partial_q && pick_index == partial_trk_q && used_q == USED_W'(SLOTS));
  a_pick_admitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_take |-> trk_admitted[pick_index]);
  a_load_admitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> trk_admitted[nxt_trk_q]);
  a_alloc_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_i |-> trk_pending[alloc_index_o] == '0);

  // ---- Lines split per tracker, for the count checks -------------------------

  logic [BEATS_W-1:0] split_lines_q[TRK_N];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < TRK_N; t++) begin
        split_lines_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < TRK_N; t++) begin
        if (alloc_i && 32'(alloc_index_o) == t) begin
          split_lines_q[t] <= '0;
        end else if (link_i && 32'(link_tracker_i) == t) begin
          split_lines_q[t] <= split_lines_q[t] + 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < TRK_N; t++) begin : g_pending
    a_pending_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni) trk_pending[t] != '0 |-> trk_valid[t]);
    a_pending_lines :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     trk_valid[t] |-> 32'(trk_pending[t]) <= 32'(split_lines_q[t]) &&
                     32'(split_lines_q[t]) <= 32'(trk_beats_q[t]));
  end
  a_partial_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   link_i && !link_first_i |-> partial_q && link_tracker_i == partial_trk_q);
  a_used_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(used_q) <= SLOTS);
  a_partial_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   partial_q |-> partial_held_q != '0 && partial_held_q <= used_q);
  a_lat_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lat_pop |-> lat_count_q != '0);
  a_lat_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lat_push |-> 32'(lat_count_q) < LAT_DEPTH);
`endif

endmodule
