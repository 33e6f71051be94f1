// ============================================================================
// stk_port_nat_rsp.sv
// Native response queues, release and latency samples
// ============================================================================

module stk_port_nat_rsp #(
    parameter  stk_pkg::stk_cfg_t CFG     = stk_pkg::STK_CFG_NAT,
    localparam int unsigned       SLOTS   = CFG.rd_outstanding,
    localparam int unsigned       SLOT_IW = $clog2(SLOTS),
    localparam int unsigned       WR_N    = CFG.wr_outstanding,
    localparam int unsigned       STAMP_W = stk_pkg::LATENCY_W
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // Slot taken by an accepted read
    output logic                                              alloc_avail_o,
    output logic                     [           SLOT_IW-1:0] alloc_slot_o,
    input  logic                                              alloc_i,
    output logic                     [           STAMP_W-1:0] now_o,
    // Read description, one cycle after acceptance
    input  logic                                              note_i,
    input  logic                     [           SLOT_IW-1:0] note_slot_i,
    input  logic                     [stk_pkg::NAT_TAG_W-1:0] note_tag_i,
    input  stk_pkg::stk_tenant_t                              note_tenant_i,
    input  logic                     [           STAMP_W-1:0] note_stamp_i,
    // Line returned by a channel
    input  logic                                              rsp_valid_i,
    input  stk_pkg::stk_line_rsp_t                            rsp_i,
    // Write admitted into a channel queue
    input  logic                                              wr_done_i,
    input  logic                     [stk_pkg::NAT_TAG_W-1:0] wr_done_tag_i,
    // Request refused by the map, read (slot) or write (tag)
    input  logic                                              refuse_i,
    input  logic                                              refuse_write_i,
    input  logic                     [stk_pkg::NAT_TAG_W-1:0] refuse_key_i,
    // Fabric side
    input  logic                                              rsp_credit_i,
    output logic                                              rsp_valid_o,
    output logic                                              rsp_write_o,
    output logic                     [stk_pkg::NAT_TAG_W-1:0] rsp_tag_o,
    output stk_pkg::stk_nat_status_e                          rsp_status_o,
    output stk_pkg::stk_data_t                                rsp_data_o,
    // Delivery, for credits and caps
    output logic                                              rd_return_o,
    output stk_pkg::stk_tenant_t                              rd_return_tenant_o,
    output logic                                              wr_return_o,
    output stk_pkg::stk_lat_sample_t                          lat_sample_o,
    output logic                                              idle_o
);

  import stk_pkg::*;

  localparam int unsigned RSP_CREDIT_W = 8;
  localparam int unsigned EPOCH_W = stk_port_pkg::TURNS_W;
  localparam int unsigned INFO_W = NAT_TAG_W + TENANT_W + STAMP_W;
  localparam int unsigned REFUSE_DEPTH = SLOTS + WR_N;
  localparam int unsigned KINDS = 3;
  localparam int unsigned KIND_ARRIVED = 0;
  localparam int unsigned KIND_WRITTEN = 1;
  localparam int unsigned KIND_REFUSED = 2;

  typedef struct packed {
    logic                 write;
    logic [NAT_TAG_W-1:0] key;
  } refuse_entry_t;

  // ==========================================================================
  // Cycle stamp
  // ==========================================================================

  logic [STAMP_W-1:0] now;
  logic               half_turn;

  stk_port_stamp #(
      .WIDTH    (STAMP_W),
      .TURN_LOG2(STAMP_W - 1)
  ) u_stamp (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .now_o (now),
      .turn_o(half_turn)
  );

  assign now_o = now;

  // ==========================================================================
  // Response buffer
  // ==========================================================================

  logic      [  SLOTS-1:0] slot_used;
  logic      [  SLOTS-1:0] unused_slot_arrived;
  logic      [  SLOTS-1:0] unused_slot_decerr;
  logic                    buf_rd_en;
  logic      [SLOT_IW-1:0] buf_rd_slot;
  stk_resp_e               buf_rd_resp;
  stk_data_t               buf_rd_data;
  logic                    slot_free;

  stk_port_rbuf #(
      .SLOTS(SLOTS)
  ) u_rbuf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_avail_o(alloc_avail_o),
      .alloc_slot_o (alloc_slot_o),
      .alloc_i      (alloc_i),
      .rsp_valid_i  (rsp_valid_i),
      .rsp_i        (rsp_i),
      .decerr_i     (1'b0),
      .decerr_slot_i('0),
      .used_o       (slot_used),
      .arrived_o    (unused_slot_arrived),
      .decerr_o     (unused_slot_decerr),
      .rd_en_i      (buf_rd_en),
      .rd_slot_i    (buf_rd_slot),
      .rd_resp_o    (buf_rd_resp),
      .rd_data_o    (buf_rd_data),
      .free_i       (slot_free),
      .free_slot_i  (buf_rd_slot)
  );

  // ---- Per-slot read description -----------------------------------------------

  logic              info_rd_en;
  logic [INFO_W-1:0] info_word;

  stk_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(INFO_W)
  ) u_info (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (note_i),
      .wr_addr_i(note_slot_i),
      .wr_data_i({note_tag_i, note_tenant_i, note_stamp_i}),
      .rd_en_i  (info_rd_en),
      .rd_addr_i(buf_rd_slot),
      .rd_data_o(info_word)
  );

  // ---- Stamp epochs ----------------------------------------------------------
  // Each slot counts the turns of the stamp's top bit since acceptance, so a
  // wait longer than the stamp range saturates instead of wrapping.

  logic [EPOCH_W-1:0] epoch_q[SLOTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        epoch_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (alloc_i && 32'(alloc_slot_o) == s) begin
          epoch_q[s] <= EPOCH_W'(half_turn);
        end else begin
          epoch_q[s] <= stk_port_pkg::turns_add(epoch_q[s], half_turn);
        end
      end
    end
  end

  // ==========================================================================
  // Response queues
  // ==========================================================================

  logic          [                 KINDS-1:0] kind_ready;
  logic          [                 KINDS-1:0] kind_pop;
  logic          [               SLOT_IW-1:0] arrived_slot;
  logic          [             NAT_TAG_W-1:0] written_tag;
  refuse_entry_t                              refused;
  refuse_entry_t                              refuse_push;
  logic          [                 KINDS-1:0] kind_full;
  logic          [       $clog2(SLOTS+1)-1:0] unused_arrived_count;
  logic          [        $clog2(WR_N+1)-1:0] unused_written_count;
  logic          [$clog2(REFUSE_DEPTH+1)-1:0] unused_refused_count;
  logic          [                 KINDS-1:0] kind_empty;

  stk_port_ram_fifo #(
      .data_t(logic [SLOT_IW-1:0]),
      .DEPTH (SLOTS)
  ) u_arrived (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rsp_valid_i),
      .push_data_i(rsp_i.slot[SLOT_IW-1:0]),
      .full_o     (kind_full[KIND_ARRIVED]),
      .pop_i      (kind_pop[KIND_ARRIVED]),
      .pop_data_o (arrived_slot),
      .empty_o    (kind_empty[KIND_ARRIVED]),
      .count_o    (unused_arrived_count)
  );

  stk_port_ram_fifo #(
      .data_t(logic [NAT_TAG_W-1:0]),
      .DEPTH (WR_N)
  ) u_written (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (wr_done_i),
      .push_data_i(wr_done_tag_i),
      .full_o     (kind_full[KIND_WRITTEN]),
      .pop_i      (kind_pop[KIND_WRITTEN]),
      .pop_data_o (written_tag),
      .empty_o    (kind_empty[KIND_WRITTEN]),
      .count_o    (unused_written_count)
  );

  assign refuse_push.write = refuse_write_i;
  assign refuse_push.key   = refuse_key_i;

  stk_port_ram_fifo #(
      .data_t(refuse_entry_t),
      .DEPTH (REFUSE_DEPTH)
  ) u_refused (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (refuse_i),
      .push_data_i(refuse_push),
      .full_o     (kind_full[KIND_REFUSED]),
      .pop_i      (kind_pop[KIND_REFUSED]),
      .pop_data_o (refused),
      .empty_o    (kind_empty[KIND_REFUSED]),
      .count_o    (unused_refused_count)
  );

  // ==========================================================================
  // Release, one response per cycle against a fabric credit
  // ==========================================================================

  logic [ RSP_CREDIT_W-1:0] rsp_credit_q;
  logic                     release_go;
  logic [        KINDS-1:0] pick;
  logic [$clog2(KINDS)-1:0] unused_pick_index;
  logic                     pick_valid;

  assign kind_ready = ~kind_empty;
  assign release_go = pick_valid && (rsp_credit_q != '0);

  stk_rr_arb #(
      .N(KINDS)
  ) u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (kind_ready),
      .advance_i    (release_go),
      .grant_o      (pick),
      .grant_idx_o  (unused_pick_index),
      .grant_valid_o(pick_valid)
  );

  assign kind_pop = release_go ? pick : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_credit_q <= '0;
    end else begin
      rsp_credit_q <= rsp_credit_q + RSP_CREDIT_W'(rsp_credit_i) - RSP_CREDIT_W'(release_go);
    end
  end

  // ---- Buffer reads ----------------------------------------------------------
  // A refused read has no line in the buffer, so only its description is read.

  logic read_arrived;
  logic read_refused;

  assign read_arrived = kind_pop[KIND_ARRIVED];
  assign read_refused = kind_pop[KIND_REFUSED] && !refused.write;
  assign buf_rd_en    = read_arrived;
  assign info_rd_en   = read_arrived || read_refused;
  assign buf_rd_slot  = read_arrived ? arrived_slot : refused.key[SLOT_IW-1:0];
  assign slot_free    = read_arrived || read_refused;

  // ==========================================================================
  // Output stage
  // ==========================================================================

  logic                 out_valid_q;
  logic                 out_write_q;
  logic                 out_memory_q;
  logic                 out_refused_q;
  logic [NAT_TAG_W-1:0] out_tag_q;
  logic [  EPOCH_W-1:0] out_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_write_q  <= 1'b0;
      out_memory_q <= 1'b0;
      out_refused_q <= 1'b0;
      out_tag_q    <= '0;
      out_epoch_q  <= '0;
    end else begin
      out_valid_q  <= release_go;
      out_write_q  <= kind_pop[KIND_WRITTEN] || (kind_pop[KIND_REFUSED] && refused.write);
      out_memory_q <= read_arrived;
      out_refused_q <= kind_pop[KIND_REFUSED];
      out_tag_q    <= kind_pop[KIND_WRITTEN] ? written_tag : refused.key;
      out_epoch_q  <= epoch_q[buf_rd_slot];
    end
  end

  logic        [NAT_TAG_W-1:0] info_tag;
  stk_tenant_t                 info_tenant;
  logic        [  STAMP_W-1:0] info_stamp;

  assign {info_tag, info_tenant, info_stamp} = info_word;

  always_comb begin
    rsp_valid_o  = out_valid_q;
    rsp_write_o  = out_write_q;
    rsp_tag_o    = out_write_q ? out_tag_q : info_tag;
    rsp_data_o   = out_memory_q ? buf_rd_data : '0;
    rsp_status_o = out_refused_q ? NAT_DECERR : NAT_OK;
    if (out_memory_q && buf_rd_resp != RESP_OKAY) begin
      rsp_status_o = NAT_POISON;
    end
  end

  // ==========================================================================
  // Latency sample
  // ==========================================================================

  logic                          sample_read;
  logic            [STAMP_W-1:0] elapsed;
  logic                          saturate;
  stk_lat_sample_t               sample_q;

  assign sample_read = out_valid_q && !out_write_q;
  assign elapsed     = now - info_stamp;

  // Two turns of the top bit leave the true wait ambiguous only below half
  // the stamp range, where it must have wrapped once.
  always_comb begin
    unique case (out_epoch_q)
      2'd0, 2'd1: saturate = 1'b0;
      2'd2:       saturate = !elapsed[STAMP_W-1];
      default:    saturate = 1'b1;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_q <= '0;
    end else begin
      sample_q.valid  <= sample_read;
      sample_q.tenant <= info_tenant;
      sample_q.cycles <= saturate ? '1 : elapsed;
    end
  end

  assign lat_sample_o       = sample_q;
  assign rd_return_o        = sample_read;
  assign rd_return_tenant_o = info_tenant;
  assign wr_return_o        = out_valid_q && out_write_q;
  assign idle_o             = (&kind_empty) && !out_valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_arrived_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> !kind_full[KIND_ARRIVED]);
  a_written_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_done_i |-> !kind_full[KIND_WRITTEN]);
  a_refused_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refuse_i |-> !kind_full[KIND_REFUSED]);
  a_response_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_go |-> rsp_credit_q != '0);
  a_rsp_credit_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_credit_i |-> rsp_credit_q != '1 || release_go);
  a_one_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(kind_pop));
  a_refused_read_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_refused |-> slot_used[refused.key[SLOT_IW-1:0]]);
  a_note_slot_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) note_i |-> slot_used[note_slot_i]);
`endif

endmodule
