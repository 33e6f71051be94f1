// ============================================================================
// stk_port_release_fv.sv
// Formal harness: read release order, slots and lines
// ============================================================================

module stk_port_release_fv
  import stk_pkg::*;
  import stk_port_pkg::*;
#(
    parameter int unsigned SLOTS = 4
) (
    input logic                                                     clk_i,
    input logic                                                     rst_ni,
    input logic                                                     ar_valid_i,
    input logic                                                     ar_id_i,
    input logic        [                 2:0]                       ar_len_i,
    input stk_tenant_t                                              ar_tenant_i,
    input logic                                                     split_valid_i,
    input logic        [stk_clog2(SLOTS)-1:0]                       split_tracker_i,
    input logic        [                 7:0]                       split_addr_i,
    input logic        [                 2:0]                       split_size_i,
    input logic        [                 1:0]                       split_burst_i,
    input logic                                                     map_busy_i,
    input logic        [                 1:0]                       admit_valid_i,
    input logic        [                 1:0][stk_clog2(SLOTS)-1:0] admit_slot_i,
    input logic                                                     rsp_valid_i,
    input logic        [stk_clog2(SLOTS)-1:0]                       rsp_slot_i,
    input stk_resp_e                                                rsp_resp_i,
    input logic                                                     decerr_valid_i,
    input logic        [stk_clog2(SLOTS)-1:0]                       decerr_slot_i,
    input logic                                                     r_ready_i
);

  localparam stk_cfg_t CFG = stk_fv_pkg::fv_cfg(.num_ports(1),
                                                .num_channels(2),
                                                .rd_outstanding(SLOTS),
                                                .wr_outstanding(4));

  // ---- Sizes -------------------------------------------------------------------

  localparam int unsigned TRK_N = CFG.rd_outstanding;
  localparam int unsigned TRK_IW = stk_clog2(TRK_N);
  localparam int unsigned SLOT_IW = stk_clog2(SLOTS);
  localparam int unsigned IDS = 2;
  localparam int unsigned CH_N = CFG.num_channels;
  localparam int unsigned MAX_LINES = 8;
  localparam int unsigned MAX_BEATS = 8;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned LINES_W = 4;
  localparam int unsigned SEQ_W = 4;
  localparam int unsigned SERIAL_W = 4;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned R_DEPTH = 4;
  localparam int unsigned SHADOW_N = 8;
  localparam int unsigned SHADOW_IW = 3;

  // ==========================================================================
  // Shadow of transactions, by tracker
  // ==========================================================================
  // Each ID numbers its transactions at AR. A transaction must enter the
  // splitter and start on R with the next number of its ID.

  logic      [   TRK_N-1:0] live_q;
  logic      [   TRK_N-1:0] id_q;
  logic      [SERIAL_W-1:0] serial_q     [TRK_N];
  logic      [         2:0] len_q        [TRK_N];
  logic      [   TRK_N-1:0] started_q;
  logic      [   TRK_N-1:0] split_done_q;
  logic      [ LINES_W-1:0] lines_q      [TRK_N];
  logic      [ COUNT_W-1:0] beats_split_q[TRK_N];
  logic      [SERIAL_W-1:0] ar_count_q   [  IDS];
  logic      [SERIAL_W-1:0] split_count_q[  IDS];
  logic      [SERIAL_W-1:0] r_count_q    [  IDS];

  // ---- Shadow of lines, by slot -------------------------------------------------

  logic      [   SLOTS-1:0] held_q;
  logic      [   SLOTS-1:0] landed_q;
  logic      [   SLOTS-1:0] admitted_q;
  logic      [   SLOTS-1:0] outside_q;
  stk_resp_e                resp_q       [SLOTS];
  logic      [  TRK_IW-1:0] owner_q      [SLOTS];
  logic      [   SEQ_W-1:0] seq_q        [SLOTS];
  logic      [ COUNT_W-1:0] beats_q      [SLOTS];
  logic      [ COUNT_W-1:0] left_q       [SLOTS];
  logic      [   SLOTS-1:0] last_line_q;
  logic      [   TAG_W-1:0] tag_q        [SLOTS];
  logic      [   TAG_W-1:0] tag_count_q;

  // ---- Transaction on the buffer read side --------------------------------------

  logic                     open_q;
  logic      [  TRK_IW-1:0] open_trk_q;
  logic      [   SEQ_W-1:0] open_seq_q;
  logic      [ COUNT_W-1:0] open_left_q;
  logic      [ SLOT_IW-1:0] open_slot_q;
  logic      [ COUNT_W-1:0] open_count_q;

  // ---- Beats issued and not yet taken on R --------------------------------------

  typedef struct packed {
    logic             id;
    logic             last;
    logic             outside;
    stk_resp_e        resp;
    logic [TAG_W-1:0] tag;
  } beat_t;

  beat_t                           shadow_q          [SHADOW_N];
  logic            [SHADOW_IW-1:0] shadow_wr_q;
  logic            [SHADOW_IW-1:0] shadow_rd_q;
  logic            [  SHADOW_IW:0] shadow_count_q;

  // ==========================================================================
  // Units under proof
  // ==========================================================================

  logic                            alloc_avail;
  logic            [   TRK_IW-1:0] alloc_index;
  logic                            alloc_conflict;
  logic                            ar_fire;
  stk_port_cmd_t                   split_cmd;
  logic                            split_ready;
  logic                            split_fire;
  logic                            line_valid;
  logic                            line_ready;
  stk_port_line_t                  line;
  logic                            link;
  logic                            slot_avail;
  logic            [  SLOT_IW-1:0] slot_index;
  stk_line_rsp_t                   rsp;
  logic            [    SLOTS-1:0] slot_used;
  logic            [    SLOTS-1:0] slot_arrived;
  logic            [    SLOTS-1:0] slot_decerr;
  logic                            rd_en;
  logic            [  SLOT_IW-1:0] rd_slot;
  stk_resp_e                       rd_resp;
  stk_data_t                       rd_data;
  logic                            slot_free;
  logic            [  SLOT_IW-1:0] slot_free_index;
  logic                            r_valid;
  stk_axi_r_t                      r;
  stk_lat_sample_t                 unused_lat_sample;
  logic                            idle;
  logic            [    TAG_W-1:0] rsp_tag;
  logic            [  SLOT_IW-1:0] admit_slot        [    CH_N];

  for (genvar c = 0; c < CH_N; c++) begin : g_admit
    assign admit_slot[c] = admit_slot_i[c];
  end

  assign ar_fire = ar_valid_i && alloc_avail && !alloc_conflict;

  // Burst shape is chosen when the burst enters the splitter, because no
  // other part of the read path looks at it before then.
  assign split_cmd = burst_cmd(
      ADDR_W'(split_addr_i),
      8'(len_q[split_tracker_i]),
      split_size_i,
      split_burst_i,
      stk_tenant_t'(0),
      TRK_W'(split_tracker_i),
      1'b0
  );

  stk_port_split #(
      .WRITE(1'b0)
  ) u_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cmd_valid_i (split_valid_i),
      .cmd_ready_o (split_ready),
      .cmd_i       (split_cmd),
      .line_valid_o(line_valid),
      .line_ready_i(line_ready),
      .line_o      (line)
  );

  assign split_fire = split_valid_i && split_ready;

  // Slot at split, as in stk_port_axi, with the map stage shared with writes
  assign line_ready = slot_avail && !map_busy_i;
  assign link       = line_valid && line_ready;

  assign rsp.slot   = RSP_SLOT_W'(rsp_slot_i);
  assign rsp.resp   = rsp_resp_i;
  assign rsp.data   = DATA_W'(rsp_tag);

  stk_port_rbuf #(
      .SLOTS(SLOTS)
  ) u_rbuf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_avail_o(slot_avail),
      .alloc_slot_o (slot_index),
      .alloc_i      (link),
      .rsp_valid_i  (rsp_valid_i),
      .rsp_i        (rsp),
      .decerr_i     (decerr_valid_i),
      .decerr_slot_i(decerr_slot_i),
      .used_o       (slot_used),
      .arrived_o    (slot_arrived),
      .decerr_o     (slot_decerr),
      .rd_en_i      (rd_en),
      .rd_slot_i    (rd_slot),
      .rd_resp_o    (rd_resp),
      .rd_data_o    (rd_data),
      .free_i       (slot_free),
      .free_slot_i  (slot_free_index)
  );

  stk_port_release #(
      .CFG(CFG)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_avail_o   (alloc_avail),
      .alloc_index_o   (alloc_index),
      .alloc_i         (ar_fire),
      .alloc_id_i      (ID_W'(ar_id_i)),
      .alloc_beats_i   (BEATS_W'(ar_len_i) + 1'b1),
      .alloc_tenant_i  (ar_tenant_i),
      .alloc_conflict_o(alloc_conflict),
      .link_i          (link),
      .link_slot_i     (slot_index),
      .link_tracker_i  (line.tracker[TRK_IW-1:0]),
      .link_first_i    (line.first),
      .link_last_i     (line.last),
      .link_beats_i    (LINE_BEATS_W'(line.beats)),
      .admit_i         (admit_valid_i),
      .admit_slot_i    (admit_slot),
      .arrive_a_i      (rsp_valid_i),
      .arrive_a_slot_i (rsp_slot_i),
      .arrive_b_i      (decerr_valid_i),
      .arrive_b_slot_i (decerr_slot_i),
      .arrived_i       (slot_arrived),
      .decerr_i        (slot_decerr),
      .rd_en_o         (rd_en),
      .rd_slot_o       (rd_slot),
      .rd_resp_i       (rd_resp),
      .rd_data_i       (rd_data),
      .free_o          (slot_free),
      .free_slot_o     (slot_free_index),
      .r_valid_o       (r_valid),
      .r_ready_i       (r_ready_i),
      .r_o             (r),
      .lat_sample_o    (unused_lat_sample),
      .idle_o          (idle)
  );

  // ---- Events --------------------------------------------------------------------

  logic                issue;
  logic  [SLOT_IW-1:0] issue_slot;
  logic  [ TRK_IW-1:0] issue_trk;
  logic                issue_last;
  logic  [COUNT_W-1:0] issue_count;
  logic  [ TRK_IW-1:0] link_trk;
  logic  [COUNT_W-1:0] link_beats;
  logic                r_pop;
  beat_t               issue_beat;
  beat_t               r_expect;
  logic  [COUNT_W-1:0] left_after  [SLOTS];
  logic  [  SLOTS-1:0] owner_mask  [TRK_N];

  assign issue              = rd_en;
  assign issue_slot         = rd_slot;
  assign issue_trk          = owner_q[issue_slot];
  assign issue_last         = (left_q[issue_slot] == COUNT_W'(1)) && last_line_q[issue_slot];
  assign issue_count        = (open_q ? open_count_q : '0) + 1'b1;
  assign link_trk           = line.tracker[TRK_IW-1:0];
  assign link_beats         = COUNT_W'(line.beats);
  assign r_pop              = r_valid && r_ready_i;
  assign rsp_tag            = tag_q[rsp_slot_i];

  assign issue_beat.id      = id_q[issue_trk];
  assign issue_beat.last    = issue_last;
  assign issue_beat.outside = outside_q[issue_slot];
  assign issue_beat.resp    = resp_q[issue_slot];
  assign issue_beat.tag     = tag_q[issue_slot];
  assign r_expect           = shadow_q[shadow_rd_q];

  always_comb begin
    for (int unsigned s = 0; s < SLOTS; s++) begin
      left_after[s] = left_q[s] - COUNT_W'(issue && (32'(issue_slot) == s));
    end
    for (int unsigned t = 0; t < TRK_N; t++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        owner_mask[t][s] = (32'(owner_q[s]) == t);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q         <= '0;
      id_q           <= '0;
      started_q      <= '0;
      split_done_q   <= '0;
      held_q         <= '0;
      landed_q       <= '0;
      admitted_q     <= '0;
      outside_q      <= '0;
      last_line_q    <= '0;
      tag_count_q    <= '0;
      open_q         <= 1'b0;
      open_trk_q     <= '0;
      open_seq_q     <= '0;
      open_left_q    <= '0;
      open_slot_q    <= '0;
      open_count_q   <= '0;
      shadow_wr_q    <= '0;
      shadow_rd_q    <= '0;
      shadow_count_q <= '0;
      for (int unsigned t = 0; t < TRK_N; t++) begin
        serial_q[t]      <= '0;
        len_q[t]         <= '0;
        lines_q[t]       <= '0;
        beats_split_q[t] <= '0;
      end
      for (int unsigned i = 0; i < IDS; i++) begin
        ar_count_q[i]    <= '0;
        split_count_q[i] <= '0;
        r_count_q[i]     <= '0;
      end
      for (int unsigned s = 0; s < SLOTS; s++) begin
        resp_q[s]  <= RESP_OKAY;
        owner_q[s] <= '0;
        seq_q[s]   <= '0;
        beats_q[s] <= '0;
        left_q[s]  <= '0;
        tag_q[s]   <= '0;
      end
      for (int unsigned e = 0; e < SHADOW_N; e++) begin
        shadow_q[e] <= '0;
      end
    end else begin

      // Transactions
      if (issue && issue_last) begin
        live_q[issue_trk]          <= 1'b0;
        r_count_q[id_q[issue_trk]] <= r_count_q[id_q[issue_trk]] + 1'b1;
      end
      if (split_fire) begin
        started_q[split_tracker_i]           <= 1'b1;
        split_count_q[id_q[split_tracker_i]] <= split_count_q[id_q[split_tracker_i]] + 1'b1;
      end
      if (link) begin
        lines_q[link_trk]       <= lines_q[link_trk] + 1'b1;
        beats_split_q[link_trk] <= beats_split_q[link_trk] + link_beats;
        if (line.last) begin
          split_done_q[link_trk] <= 1'b1;
        end
      end
      if (ar_fire) begin
        live_q[alloc_index]        <= 1'b1;
        id_q[alloc_index]          <= ar_id_i;
        serial_q[alloc_index]      <= ar_count_q[ar_id_i];
        len_q[alloc_index]         <= ar_len_i;
        started_q[alloc_index]     <= 1'b0;
        split_done_q[alloc_index]  <= 1'b0;
        lines_q[alloc_index]       <= '0;
        beats_split_q[alloc_index] <= '0;
        ar_count_q[ar_id_i]        <= ar_count_q[ar_id_i] + 1'b1;
      end

      // Lines
      for (int unsigned s = 0; s < SLOTS; s++) begin
        left_q[s] <= left_after[s];
      end
      if (rsp_valid_i) begin
        landed_q[rsp_slot_i] <= 1'b1;
        resp_q[rsp_slot_i]   <= rsp_resp_i;
      end
      for (int unsigned c = 0; c < CH_N; c++) begin
        if (admit_valid_i[c]) begin
          admitted_q[admit_slot_i[c]] <= 1'b1;
        end
      end
      if (decerr_valid_i) begin
        landed_q[decerr_slot_i]   <= 1'b1;
        outside_q[decerr_slot_i]  <= 1'b1;
        admitted_q[decerr_slot_i] <= 1'b1;
      end
      if (slot_free) begin
        held_q[slot_free_index] <= 1'b0;
      end
      if (link) begin
        held_q[slot_index]      <= 1'b1;
        landed_q[slot_index]    <= 1'b0;
        admitted_q[slot_index]  <= 1'b0;
        outside_q[slot_index]   <= 1'b0;
        resp_q[slot_index]      <= RESP_OKAY;
        owner_q[slot_index]     <= link_trk;
        seq_q[slot_index]       <= SEQ_W'(lines_q[link_trk]);
        beats_q[slot_index]     <= link_beats;
        left_q[slot_index]      <= link_beats;
        last_line_q[slot_index] <= line.last;
        tag_q[slot_index]       <= tag_count_q;
        tag_count_q             <= tag_count_q + 1'b1;
      end

      // Buffer read side
      if (issue) begin
        open_q       <= !issue_last;
        open_trk_q   <= issue_trk;
        open_seq_q   <= seq_q[issue_slot];
        open_left_q  <= left_q[issue_slot] - 1'b1;
        open_slot_q  <= issue_slot;
        open_count_q <= issue_count;
      end

      // R
      if (issue) begin
        shadow_q[shadow_wr_q] <= issue_beat;
        shadow_wr_q           <= shadow_wr_q + 1'b1;
      end
      if (r_pop) begin
        shadow_rd_q <= shadow_rd_q + 1'b1;
      end
      shadow_count_q <= shadow_count_q + (SHADOW_IW + 1)'(issue) - (SHADOW_IW + 1)'(r_pop);
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // A burst enters the splitter once, as the oldest waiting burst of its ID,
  // with a legal shape of one to eight lines and at most eight beats. Each
  // line is either granted once by one of two channels or found outside the
  // window by the map (DECERR). A granted line comes back once from its
  // channel, with OKAY or SLVERR, in any order and after any delay.

  logic [        8:0] env_legal;
  logic [BEATS_W-1:0] split_lines;
  logic               split_shape_ok;
  logic [        5:0] size_mask;

  assign size_mask   = 6'((1 << split_size_i) - 1);
  assign split_lines = split_cmd.lines;

  always_comb begin
    split_shape_ok = (32'(split_size_i) <= MAX_SIZE) && (split_burst_i != 2'b11) &&
        (split_lines != '0) && (32'(split_lines) <= MAX_LINES);
    if (split_burst_i == AXI_BURST_WRAP) begin
      split_shape_ok = split_shape_ok && (len_q[split_tracker_i] inside {3'd1, 3'd3, 3'd7}) &&
          ((split_addr_i[5:0] & size_mask) == '0);
    end
  end

  always_comb begin
    env_legal[0] = !split_valid_i || (live_q[split_tracker_i] && !started_q[split_tracker_i] &&
        (serial_q[split_tracker_i] == split_count_q[id_q[split_tracker_i]]));
    env_legal[1] = !split_valid_i || split_shape_ok;
    env_legal[2] = !rsp_valid_i ||
        (held_q[rsp_slot_i] && admitted_q[rsp_slot_i] && !landed_q[rsp_slot_i]);
    env_legal[3] = !rsp_valid_i || (rsp_resp_i == RESP_OKAY) || (rsp_resp_i == RESP_SLVERR);
    env_legal[4] = !decerr_valid_i || (held_q[decerr_slot_i] && !admitted_q[decerr_slot_i]);
    env_legal[5] = !(rsp_valid_i && decerr_valid_i && (rsp_slot_i == decerr_slot_i));
    env_legal[6] = (32'(SLOTS) == (1 << SLOT_IW));
    env_legal[7] = !(admit_valid_i[0] && admit_valid_i[1] && (admit_slot_i[0] == admit_slot_i[1]));
    env_legal[8] = 1'b1;
    for (int unsigned c = 0; c < CH_N; c++) begin
      if (admit_valid_i[c] && (!held_q[admit_slot_i[c]] || admitted_q[admit_slot_i[c]] ||
                               (decerr_valid_i && (decerr_slot_i == admit_slot_i[c])))) begin
        env_legal[8] = 1'b0;
      end
    end
  end

  stk_fv_env #(
      .WIDTH($bits(env_legal))
  ) u_env (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .legal_i(env_legal)
  );

  // ==========================================================================
  // Per-ID order and contiguous beats
  // ==========================================================================

  a_issue_landed :
  assert property (@(posedge clk_i) !rst_ni || !issue ||
      (held_q[issue_slot] && landed_q[issue_slot] && (left_q[issue_slot] != '0)));
  a_contiguous :
  assert property (@(posedge clk_i) !rst_ni || !issue || !open_q || (issue_trk == open_trk_q));
  a_line_whole :
  assert property (@(posedge clk_i) !rst_ni || !issue || !open_q || (open_left_q == '0) ||
      ((issue_slot == open_slot_q) && (left_q[issue_slot] == open_left_q)));
  a_line_next :
  assert property (@(posedge clk_i) !rst_ni || !issue || !open_q || (open_left_q != '0) ||
      ((seq_q[issue_slot] == open_seq_q + 1'b1) && (left_q[issue_slot] == beats_q[issue_slot])));
  a_first_line :
  assert property (@(posedge clk_i) !rst_ni || !issue || open_q ||
      ((seq_q[issue_slot] == '0) && (left_q[issue_slot] == beats_q[issue_slot])));
  a_id_order :
  assert property (@(posedge clk_i) !rst_ni || !issue || open_q ||
      (live_q[issue_trk] && (serial_q[issue_trk] == r_count_q[id_q[issue_trk]])));
  a_start_admitted :
  assert property (@(posedge clk_i) !rst_ni || !issue || open_q ||
      (((held_q & ~admitted_q & owner_mask[issue_trk]) == '0) &&
       (split_done_q[issue_trk] || ((held_q == '1) && (owner_mask[issue_trk] == '1)))));
  a_txn_beats :
  assert property (@(posedge clk_i) !rst_ni || !issue ||
      ((32'(issue_count) <= 32'(len_q[issue_trk]) + 1) &&
       (!issue_last || (32'(issue_count) == 32'(len_q[issue_trk]) + 1))));

  // ---- R against the issued beats ------------------------------------------------

  a_r_expected :
  assert property (@(posedge clk_i) !rst_ni || !r_valid || (shadow_count_q != '0));
  a_r_id :
  assert property (@(posedge clk_i) !rst_ni || !r_valid || (r.id == ID_W'(r_expect.id)));
  a_r_last :
  assert property (@(posedge clk_i) !rst_ni || !r_valid || (r.last == r_expect.last));
  a_r_resp :
  assert property (@(posedge clk_i) !rst_ni || !r_valid ||
      (r.resp == (r_expect.outside ? RESP_DECERR : r_expect.resp)));
  a_r_data :
  assert property (@(posedge clk_i) !rst_ni || !r_valid ||
      (r.data[TAG_W-1:0] == (r_expect.outside ? TAG_W'(0) : r_expect.tag)));
  a_r_count :
  assert property (@(posedge clk_i) !rst_ni ||
      (32'(shadow_count_q) == 32'(dut.r_count) + 32'(dut.in_flight_q)));

  // ==========================================================================
  // One line per slot
  // ==========================================================================

  a_link_free :
  assert property (@(posedge clk_i) !rst_ni || !link || !held_q[slot_index]);
  a_free_sent :
  assert property (@(posedge clk_i) !rst_ni || !slot_free ||
      (held_q[slot_free_index] && (left_after[slot_free_index] == '0)));
  a_slot_used :
  assert property (@(posedge clk_i) !rst_ni || (slot_used == held_q));

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_slot_landed :
    assert property (@(posedge clk_i) !rst_ni || !held_q[s] ||
        ((slot_arrived[s] == landed_q[s]) && (slot_decerr[s] == outside_q[s])));
  end

  // ==========================================================================
  // Lines from split to R
  // ==========================================================================

  a_ar_free :
  assert property (@(posedge clk_i) !rst_ni || !ar_fire || !live_q[alloc_index]);
  a_link_owner :
  assert property (@(posedge clk_i) !rst_ni || !link ||
      (live_q[link_trk] && started_q[link_trk] && !split_done_q[link_trk] &&
       (line.first == (lines_q[link_trk] == '0))));
  a_link_beats :
  assert property (@(posedge clk_i) !rst_ni || !link ||
      ((link_beats != '0) && (32'(line.beats) <= MAX_BEATS) &&
       (32'(beats_split_q[link_trk]) + 32'(link_beats) <= 32'(len_q[link_trk]) + 1) &&
       (!line.last ||
        (32'(beats_split_q[link_trk]) + 32'(link_beats) == 32'(len_q[link_trk]) + 1))));
  a_idle :
  assert property (@(posedge clk_i) !rst_ni || !idle ||
      ((live_q == '0) && (held_q == '0) && (shadow_count_q == '0)));

  // ==========================================================================
  // Strengthening invariants
  // ==========================================================================
  // They tie the state of the units to the shadow, so that an induction step
  // starts only from states that a run can reach. None of them is assumed.

  localparam int unsigned R_PTR_W = 2;
  localparam int unsigned HELD_BEATS_W = $clog2((SLOTS + 1) * MAX_BEATS + 1);

  logic [    SERIAL_W-1:0] pos           [TRK_N];
  logic [    SERIAL_W-1:0] waiting       [  IDS];
  logic [    SERIAL_W-1:0] split_ahead   [  IDS];
  logic [    SERIAL_W-1:0] live_count    [  IDS];
  logic [       TRK_N-1:0] splitting;
  logic [      TRK_IW-1:0] split_trk;
  logic [     LINES_W-1:0] held_lines    [TRK_N];
  logic [HELD_BEATS_W-1:0] held_beats    [TRK_N];
  logic [       SLOT_IW:0] held_count;
  logic [       SEQ_W-1:0] act_seq;
  logic [   SHADOW_IW-1:0] shadow_newest;
  logic [     SHADOW_IW:0] shadow_lasts;
  logic                    ram_word_ok   [SLOTS];

  assign split_trk     = u_split.tracker_q[TRK_IW-1:0];
  assign splitting     = live_q & started_q & ~split_done_q;
  assign act_seq       = seq_q[dut.act_slot_q];
  assign shadow_newest = shadow_wr_q - 1'b1;

  always_comb begin
    for (int unsigned i = 0; i < IDS; i++) begin
      waiting[i]     = ar_count_q[i] - r_count_q[i];
      split_ahead[i] = split_count_q[i] - r_count_q[i];
      live_count[i]  = '0;
      for (int unsigned t = 0; t < TRK_N; t++) begin
        live_count[i] = live_count[i] + SERIAL_W'(live_q[t] && (32'(id_q[t]) == i));
      end
    end
    for (int unsigned t = 0; t < TRK_N; t++) begin
      pos[t]        = serial_q[t] - r_count_q[id_q[t]];
      held_lines[t] = '0;
      held_beats[t] = (open_q && (32'(open_trk_q) == t)) ? HELD_BEATS_W'(open_count_q) : '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        held_lines[t] = held_lines[t] + LINES_W'(held_q[s] && (32'(owner_q[s]) == t));
        if (held_q[s] && (32'(owner_q[s]) == t)) begin
          held_beats[t] = held_beats[t] + HELD_BEATS_W'(left_q[s]);
        end
      end
    end
    held_count = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      held_count = held_count + (SLOT_IW + 1)'(held_q[s]);
    end
    shadow_lasts = '0;
    for (int unsigned e = 0; e < SHADOW_N; e++) begin
      if ((SHADOW_IW'(e - 32'(shadow_rd_q)) < SHADOW_IW'(shadow_count_q)) &&
          !(dut.in_flight_q && (SHADOW_IW'(e) == shadow_newest))) begin
        shadow_lasts = shadow_lasts + (SHADOW_IW + 1)'(shadow_q[e].last);
      end
    end
    for (int unsigned s = 0; s < SLOTS; s++) begin
      ram_word_ok[s] = (u_rbuf.u_ram.g_flop.mem[s][TAG_W-1:0] == tag_q[s]) &&
          (u_rbuf.u_ram.g_flop.mem[s][DATA_W+1:DATA_W] == resp_q[s]);
    end
  end

  // ---- Lines not yet admitted --------------------------------------------------
  // Grants and refusals reach the count one cycle late, through a register.

  localparam int unsigned EVENT_N = CH_N + 1;

  logic [3:0] admit_pending[TRK_N];

  always_comb begin
    for (int unsigned t = 0; t < TRK_N; t++) begin
      admit_pending[t] = '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        admit_pending[t] = admit_pending[t] + 4'(held_q[s] && !admitted_q[s] && owner_mask[t][s]);
      end
      for (int unsigned e = 0; e < EVENT_N; e++) begin
        admit_pending[t] = admit_pending[t] +
            4'(dut.u_admit.event_valid_q[e] && owner_mask[t][dut.u_admit.event_slot_q[e]]);
      end
    end
  end

  for (genvar e = 0; e < EVENT_N; e++) begin : g_inv_event
    h_admit_event :
    assert property (@(posedge clk_i) !rst_ni || !dut.u_admit.event_valid_q[e] ||
        (held_q[dut.u_admit.event_slot_q[e]] && admitted_q[dut.u_admit.event_slot_q[e]]));
  end

  for (genvar t = 0; t < TRK_N; t++) begin : g_inv_admit
    h_admit_pending :
    assert property (@(posedge clk_i) !rst_ni ||
        (32'(dut.u_admit.pending_q[t]) == 32'(admit_pending[t])));
  end

  // ---- Per ID -------------------------------------------------------------------

  for (genvar i = 0; i < IDS; i++) begin : g_inv_id
    h_id_counts :
    assert property (@(posedge clk_i) !rst_ni ||
        ((split_ahead[i] <= waiting[i]) && (waiting[i] == live_count[i])));
  end

  // ---- Per tracker ----------------------------------------------------------------

  h_trk_valid :
  assert property (@(posedge clk_i) !rst_ni || ((dut.trk_valid == live_q) && (dut.trk_used == live_q)));
  h_splitting :
  assert property (@(posedge clk_i) !rst_ni || ((splitting & (splitting - 1'b1)) == '0));
  h_split_busy :
  assert property (@(posedge clk_i) !rst_ni || (u_split.busy_q == (splitting != '0)));
  h_split_trk :
  assert property (@(posedge clk_i) !rst_ni || !u_split.busy_q ||
      (splitting[split_trk] && (u_split.tracker_q == TRK_W'(split_trk)) &&
       (u_split.first_q == (lines_q[split_trk] == '0)) &&
       (32'(u_split.beats_left_q) + 32'(beats_split_q[split_trk]) ==
        32'(len_q[split_trk]) + 1) && (32'(u_split.size_q) <= MAX_SIZE)));
  h_partial :
  assert property (@(posedge clk_i) !rst_ni ||
      (dut.partial_q == (u_split.busy_q && (lines_q[split_trk] != '0))));
  h_partial_held :
  assert property (@(posedge clk_i) !rst_ni || !dut.partial_q ||
      ((dut.partial_trk_q == split_trk) &&
       (32'(dut.partial_held_q) == 32'(held_lines[split_trk]))));
  h_prev_slot :
  assert property (@(posedge clk_i) !rst_ni || !dut.partial_q ||
      (held_q[dut.prev_slot_q] && (owner_q[dut.prev_slot_q] == split_trk) &&
       (seq_q[dut.prev_slot_q] + 1'b1 == SEQ_W'(lines_q[split_trk]))));
  h_used :
  assert property (@(posedge clk_i) !rst_ni || (32'(dut.used_q) == 32'(held_count)));

  for (genvar t = 0; t < TRK_N; t++) begin : g_inv_trk
    h_trk_fields :
    assert property (@(posedge clk_i) !rst_ni || !live_q[t] ||
        ((dut.trk_id[t] == ID_W'(id_q[t])) &&
         (32'(dut.trk_beats_q[t]) == 32'(len_q[t]) + 1) &&
         (dut.trk_split_done[t] == split_done_q[t])));
    h_trk_pos :
    assert property (@(posedge clk_i) !rst_ni || !live_q[t] ||
        ((pos[t] < waiting[id_q[t]]) && (dut.trk_head[t] == (pos[t] == '0)) &&
         (started_q[t] == (pos[t] < split_ahead[id_q[t]])) &&
         (dut.u_tracker.u_id_order.tail_q[t] == (pos[t] + 1'b1 == waiting[id_q[t]])) &&
         (dut.u_tracker.u_id_order.next_valid_q[t] == (pos[t] + 1'b1 != waiting[id_q[t]]))));
    h_trk_prev :
    assert property (@(posedge clk_i) !rst_ni || !live_q[t] || (pos[t] == '0) ||
        (live_q[dut.trk_prev[t]] && (id_q[dut.trk_prev[t]] == id_q[t]) &&
         (pos[dut.trk_prev[t]] + 1'b1 == pos[t])));
    h_trk_next :
    assert property (@(posedge clk_i) !rst_ni || !live_q[t] ||
        !dut.u_tracker.u_id_order.next_valid_q[t] ||
        (live_q[dut.u_tracker.u_id_order.next_q[t]] &&
         (id_q[dut.u_tracker.u_id_order.next_q[t]] == id_q[t]) &&
         (pos[dut.u_tracker.u_id_order.next_q[t]] == pos[t] + 1'b1)));
    h_trk_split :
    assert property (@(posedge clk_i) !rst_ni || !live_q[t] ||
        ((started_q[t] || ((lines_q[t] == '0) && (beats_split_q[t] == '0) && !split_done_q[t])) &&
         (!split_done_q[t] || (32'(beats_split_q[t]) == 32'(len_q[t]) + 1)) &&
         (split_done_q[t] || (32'(beats_split_q[t]) <= 32'(len_q[t]))) &&
         (32'(lines_q[t]) <= 32'(beats_split_q[t])) &&
         ((lines_q[t] == '0) == (beats_split_q[t] == '0))));
    h_trk_lines :
    assert property (@(posedge clk_i) !rst_ni || !live_q[t] ||
        ((dut.act_valid_q && (32'(dut.act_trk_q) == t)) ?
         (32'(held_lines[t]) + 32'(act_seq) == 32'(lines_q[t])) :
         (held_lines[t] == lines_q[t])));
    h_trk_beats :
    assert property (@(posedge clk_i) !rst_ni || !live_q[t] ||
        (32'(held_beats[t]) == 32'(beats_split_q[t])));
    h_trk_dead :
    assert property (@(posedge clk_i) !rst_ni || live_q[t] ||
        ((held_lines[t] == '0) && !dut.trk_first_ready_q[t]));
    h_first_ready :
    assert property (@(posedge clk_i) !rst_ni || !live_q[t] ||
        (dut.trk_first_ready_q[t] == ((lines_q[t] != '0) && landed_q[dut.trk_first_slot_q[t]] &&
          !(dut.nxt_valid_q && (32'(dut.nxt_trk_q) == t)) &&
          !(dut.act_valid_q && (32'(dut.act_trk_q) == t)))));
    h_first_slot :
    assert property (@(posedge clk_i) !rst_ni || !live_q[t] || (lines_q[t] == '0) ||
        (dut.act_valid_q && (32'(dut.act_trk_q) == t)) ||
        (held_q[dut.trk_first_slot_q[t]] && (32'(owner_q[dut.trk_first_slot_q[t]]) == t) &&
         (seq_q[dut.trk_first_slot_q[t]] == '0) &&
         (32'(dut.trk_first_beats_q[t]) == 32'(beats_q[dut.trk_first_slot_q[t]]))));
    for (genvar u = 0; u < TRK_N; u++) begin : g_pair
      if (u != t) begin : g_other
        h_serial_unique :
        assert property (@(posedge clk_i) !rst_ni || !live_q[t] || !live_q[u] ||
            (id_q[t] != id_q[u]) || (serial_q[t] != serial_q[u]));
      end
    end
  end

  // ---- Per slot -----------------------------------------------------------------

  for (genvar s = 0; s < SLOTS; s++) begin : g_inv_slot
    h_slot_line :
    assert property (@(posedge clk_i) !rst_ni || !held_q[s] ||
        (live_q[owner_q[s]] && started_q[owner_q[s]] &&
         (32'(seq_q[s]) < 32'(lines_q[owner_q[s]])) && (dut.slot_owner_q[s] == owner_q[s]) &&
         (dut.slot_first_q[s] == (seq_q[s] == '0)) && (beats_q[s] != '0) &&
         (left_q[s] <= beats_q[s]) && (landed_q[s] || (left_q[s] == beats_q[s])) &&
         (!outside_q[s] || landed_q[s]) && (!landed_q[s] || admitted_q[s]) &&
         (last_line_q[s] == (split_done_q[owner_q[s]] &&
                             (32'(seq_q[s]) + 1 == 32'(lines_q[owner_q[s]]))))));
    h_slot_next :
    assert property (@(posedge clk_i) !rst_ni || !held_q[s] ||
        (dut.slot_next_valid_q[s] == (32'(seq_q[s]) + 1 < 32'(lines_q[owner_q[s]]))));
    h_slot_next_line :
    assert property (@(posedge clk_i) !rst_ni || !held_q[s] || !dut.slot_next_valid_q[s] ||
        (held_q[dut.slot_next_q[s]] && (owner_q[dut.slot_next_q[s]] == owner_q[s]) &&
         (seq_q[dut.slot_next_q[s]] == seq_q[s] + 1'b1) &&
         (32'(dut.slot_next_beats_q[s]) == 32'(beats_q[dut.slot_next_q[s]]))));
    h_slot_sent :
    assert property (@(posedge clk_i) !rst_ni || !held_q[s] ||
        (dut.act_valid_q && (dut.act_trk_q == owner_q[s]) && (seq_q[s] == act_seq)) ||
        (left_q[s] == beats_q[s]));
    h_slot_ahead :
    assert property (@(posedge clk_i) !rst_ni || !held_q[s] || !dut.act_valid_q ||
        (dut.act_trk_q != owner_q[s]) || (seq_q[s] >= act_seq));
    h_slot_data :
    assert property (@(posedge clk_i) !rst_ni || !held_q[s] || !landed_q[s] || outside_q[s] ||
        ram_word_ok[s]);
    for (genvar k = 0; k < SLOTS; k++) begin : g_pair
      if (k != s) begin : g_other
        h_slot_unique :
        assert property (@(posedge clk_i) !rst_ni || !held_q[s] || !held_q[k] ||
            (owner_q[s] != owner_q[k]) || (seq_q[s] != seq_q[k]));
      end
    end
  end

  // ---- Active and next transaction ------------------------------------------------

  h_open :
  assert property (@(posedge clk_i) !rst_ni || !open_q ||
      (dut.act_valid_q && (dut.act_trk_q == open_trk_q) && (open_count_q != '0) &&
       (32'(open_seq_q) < 32'(lines_q[open_trk_q]))));
  h_act :
  assert property (@(posedge clk_i) !rst_ni || !dut.act_valid_q ||
      (live_q[dut.act_trk_q] && (pos[dut.act_trk_q] == '0) &&
       (dut.act_id_q == ID_W'(id_q[dut.act_trk_q])) &&
       (32'(dut.act_txn_left_q) + (open_q ? 32'(open_count_q) : 0) ==
        32'(len_q[dut.act_trk_q]) + 1) &&
       held_q[dut.act_slot_q] && (owner_q[dut.act_slot_q] == dut.act_trk_q)));
  h_act_line :
  assert property (@(posedge clk_i) !rst_ni || !dut.act_valid_q ||
      (dut.act_line_done_q ?
       (open_q && (open_left_q == '0) && (dut.act_slot_q == open_slot_q) &&
        (act_seq == open_seq_q) && (left_q[dut.act_slot_q] == '0)) :
       ((32'(dut.act_line_left_q) == 32'(left_q[dut.act_slot_q])) &&
        (left_q[dut.act_slot_q] != '0) &&
        (!open_q ? (act_seq == '0) && (left_q[dut.act_slot_q] == beats_q[dut.act_slot_q]) &&
                   landed_q[dut.act_slot_q] :
         (open_left_q != '0) ? (dut.act_slot_q == open_slot_q) && (act_seq == open_seq_q) &&
                                (left_q[dut.act_slot_q] == open_left_q) &&
                                (open_left_q < beats_q[dut.act_slot_q]) :
         (32'(act_seq) == 32'(open_seq_q) + 1) &&
         (left_q[dut.act_slot_q] == beats_q[dut.act_slot_q])))));
  h_nxt :
  assert property (@(posedge clk_i) !rst_ni || !dut.nxt_valid_q ||
      (live_q[dut.nxt_trk_q] && !(dut.act_valid_q && (dut.act_trk_q == dut.nxt_trk_q)) &&
       (lines_q[dut.nxt_trk_q] != '0) && landed_q[dut.trk_first_slot_q[dut.nxt_trk_q]] &&
       ((pos[dut.nxt_trk_q] == '0) ||
        (dut.act_valid_q && (id_q[dut.act_trk_q] == id_q[dut.nxt_trk_q]) &&
         (pos[dut.nxt_trk_q] == SERIAL_W'(1))))));

  // Picked and loaded transactions admitted
  h_nxt_admitted :
  assert property (@(posedge clk_i) !rst_ni || !dut.nxt_valid_q ||
      (((held_q & ~admitted_q & owner_mask[dut.nxt_trk_q]) == '0) &&
       (split_done_q[dut.nxt_trk_q] || ((held_q == '1) && (owner_mask[dut.nxt_trk_q] == '1)))));
  h_act_admitted :
  assert property (@(posedge clk_i) !rst_ni || !dut.act_valid_q || open_q ||
      (((held_q & ~admitted_q & owner_mask[dut.act_trk_q]) == '0) &&
       (split_done_q[dut.act_trk_q] || ((held_q == '1) && (owner_mask[dut.act_trk_q] == '1)))));

  // ---- R path ---------------------------------------------------------------------

  h_shadow :
  assert property (@(posedge clk_i) !rst_ni ||
      ((SHADOW_IW'(shadow_wr_q - shadow_rd_q) == SHADOW_IW'(shadow_count_q)) &&
       (32'(shadow_count_q) <= R_DEPTH) &&
       (R_PTR_W'(dut.u_r.wr_ptr_q - dut.u_r.rd_ptr_q) == R_PTR_W'(dut.r_count)) &&
       (32'(dut.lat_count_q) == 32'(shadow_lasts))));
  h_in_flight :
  assert property (@(posedge clk_i) !rst_ni || !dut.in_flight_q ||
      ((dut.beat_id_q == ID_W'(shadow_q[shadow_newest].id)) &&
       (dut.beat_last_q == shadow_q[shadow_newest].last) &&
       (dut.beat_decerr_q == shadow_q[shadow_newest].outside) &&
       (shadow_q[shadow_newest].outside ||
        ((rd_data[TAG_W-1:0] == shadow_q[shadow_newest].tag) &&
         (rd_resp == shadow_q[shadow_newest].resp)))));

  for (genvar e = 0; e < R_DEPTH; e++) begin : g_inv_r
    beat_t      queued;
    stk_axi_r_t stored;

    assign queued = shadow_q[shadow_rd_q+SHADOW_IW'(e)];
    assign stored = dut.u_r.storage_q[dut.u_r.rd_ptr_q+R_PTR_W'(e)];

    h_r_queue :
    assert property (@(posedge clk_i) !rst_ni || (32'(dut.r_count) <= e) ||
        ((stored.id == ID_W'(queued.id)) && (stored.last == queued.last) &&
         (stored.resp == (queued.outside ? RESP_DECERR : queued.resp)) &&
         (stored.data[TAG_W-1:0] == (queued.outside ? TAG_W'(0) : queued.tag))));
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  logic [TRK_N-1:0] live_id1;
  logic [TRK_N-1:0] older_q      [TRK_N];
  logic             landed_early;

  assign live_id1 = live_q & id_q;

  // Trackers accepted before each live one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < TRK_N; t++) begin
        older_q[t] <= '0;
      end
    end else if (ar_fire) begin
      older_q[alloc_index] <= live_q;
    end
  end

  always_comb begin
    landed_early = 1'b0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (rsp_valid_i && held_q[s] && !landed_q[s] && (owner_q[s] == owner_q[rsp_slot_i]) &&
          (seq_q[s] < seq_q[rsp_slot_i])) begin
        landed_early = 1'b1;
      end
    end
  end

  c_two_ids :
  cover property (@(posedge clk_i) rst_ni && (live_id1 != '0) && ((live_q & ~id_q) != '0) &&
                  ((started_q & live_q) == live_q));
  c_out_of_order :
  cover property (@(posedge clk_i) rst_ni && landed_early);
  c_slots_full :
  cover property (@(posedge clk_i) rst_ni && (held_q == '1));
  c_partial_start :
  cover property (@(posedge clk_i) rst_ni && dut.pick_take && !dut.trk_split_done[dut.pick_index]);
  c_id_pass :
  cover property (@(posedge clk_i) rst_ni && issue && issue_last &&
                  ((older_q[issue_trk] & live_q & (id_q[issue_trk] ? ~id_q : id_q)) != '0));
  c_r_full :
  cover property (@(posedge clk_i) rst_ni && (32'(dut.r_count) == R_DEPTH) && !r_ready_i);

endmodule
