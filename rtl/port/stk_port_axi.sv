// ============================================================================
// stk_port_axi.sv
// AXI4 host port front end
// ============================================================================

module stk_port_axi #(
    parameter stk_pkg::stk_cfg_t CFG        = stk_pkg::STK_CFG_AXI,
    parameter int unsigned       PORT_INDEX = 0,
    parameter type               axi_req_t  = stk_pkg::stk_axi_req_t,
    parameter type               axi_rsp_t  = stk_pkg::stk_axi_rsp_t,
    parameter type               req_t      = stk_pkg::stk_chan_req_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic open_i,
    input axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o,
    input stk_pkg::stk_port_cfg_t port_cfg_i,
    input stk_pkg::stk_map_cfg_t map_cfg_i,
    input stk_pkg::stk_tenant_cfg_t tenant_cfg_i[stk_pkg::NUM_TENANTS],
    input stk_pkg::stk_qos_cfg_t qos_cfg_i,
    output logic [stk_pkg::NUM_TENANTS-1:0] adm_valid_o[CFG.num_channels],
    output req_t adm_req_o[CFG.num_channels][stk_pkg::NUM_TENANTS],
    input logic [stk_pkg::NUM_TENANTS-1:0] adm_grant_i[CFG.num_channels],
    output stk_pkg::stk_wdata_t wdata_o,
    input logic rsp_valid_i,
    input stk_pkg::stk_line_rsp_t rsp_i,
    output stk_pkg::stk_lat_sample_t lat_sample_o,
    output logic idle_o
);

  import stk_pkg::*;
  import stk_port_pkg::*;

  localparam int unsigned RD_N = CFG.rd_outstanding;
  localparam int unsigned WR_N = CFG.wr_outstanding;
  localparam int unsigned RD_IW = $clog2(RD_N);
  localparam int unsigned WR_IW = $clog2(WR_N);
  localparam int unsigned RSP_SLOTS = CFG.rd_outstanding;
  localparam int unsigned RSP_SLOT_IW = $clog2(RSP_SLOTS);
  localparam int unsigned WBUF_LINES = CFG.wr_outstanding;
  localparam int unsigned WBUF_W = $clog2(WBUF_LINES);
  localparam int unsigned CH_N = CFG.num_channels;
  localparam int unsigned CH_IW = (CH_N <= 1) ? 1 : $clog2(CH_N);
  localparam int unsigned RD_HELD_W = RSP_SLOT_W + 1;
  localparam int unsigned WR_HELD_W = WBUF_IDX_W + 1;
  localparam int unsigned ROOM_W = BEATS_W + 2;

  // ==========================================================================
  // Open for transfers
  // ==========================================================================
  // Ready is taken from a flop that reset clears, so no handshake completes
  // while the port is in reset, even when open_i is already high.

  logic live_q;
  logic accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign accept = open_i && live_q;

  // ==========================================================================
  // Tenant
  // ==========================================================================

  stk_tenant_t ar_tenant;
  stk_tenant_t aw_tenant;

  assign ar_tenant = request_tenant(port_cfg_i, axi_req_i.ar.user[TENANT_W-1:0]);
  assign aw_tenant = request_tenant(port_cfg_i, axi_req_i.aw.user[TENANT_W-1:0]);

  // ==========================================================================
  // Tenant room
  // ==========================================================================
  // A burst starts splitting only when its tenant will then hold no more
  // response slots (reads) or write buffer lines (writes) than its cap, or
  // when the tenant holds none. The line taken in this cycle is counted, and
  // lines leaving in this cycle are not. A cap as large as the pool is no
  // cap, so that a long burst can start while the pool is still busy.
  // Reads wait per tenant. Writes wait in AW order, because W beats follow
  // AW order and a later burst could not be filled first.

  logic        [  RD_HELD_W-1:0] rd_held_q       [NUM_TENANTS];
  logic        [  WR_HELD_W-1:0] wr_held_q       [NUM_TENANTS];
  stk_tenant_t                   slot_tenant_q   [  RSP_SLOTS];
  stk_tenant_t                   wline_tenant_q  [ WBUF_LINES];
  logic                          slot_free;
  logic        [RSP_SLOT_IW-1:0] slot_free_index;
  logic                          rd_start;
  logic                          wr_start;
  logic        [NUM_TENANTS-1:0] rd_room;
  logic                          wr_room;

  function automatic logic tenant_room(input logic [ROOM_W-1:0] held,
                                       input logic [ROOM_W-1:0] lines, input logic [ROOM_W-1:0] cap,
                                       input logic [ROOM_W-1:0] pool);
    return (cap >= pool) || (held == '0) || (held + lines <= cap);
  endfunction


  // ==========================================================================
  // Read acceptance and split
  // ==========================================================================
  // An AR waits while its ID has outstanding reads of another tenant, so the
  // reads of one ID always share a tenant queue and keep their order.

  logic                            rd_trk_avail;
  logic          [      RD_IW-1:0] rd_trk_index;
  logic                            ar_conflict;
  logic                            ar_fire;
  stk_port_cmd_t                   ar_cmd;
  stk_port_cmd_t                   ar_head;
  logic          [NUM_TENANTS-1:0] ar_tenant_valid;
  stk_port_cmd_t                   ar_tenant_head  [NUM_TENANTS];
  logic                            ar_queue_empty;
  logic                            ar_pop;

  assign axi_rsp_o.ar_ready = accept && rd_trk_avail && !ar_conflict;
  assign ar_fire = axi_req_i.ar_valid && axi_rsp_o.ar_ready;

  assign ar_cmd = burst_cmd(
      axi_req_i.ar.addr,
      axi_req_i.ar.len,
      axi_req_i.ar.size,
      axi_req_i.ar.burst,
      ar_tenant,
      TRK_W'(rd_trk_index),
      1'b0
  );

  // Every waiting burst holds a tracker, which names its entry
  stk_port_txq #(
      .N     (RD_N),
      .data_t(stk_port_cmd_t)
  ) u_ar_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (ar_fire),
      .push_index_i(rd_trk_index),
      .push_data_i (ar_cmd),
      .head_valid_o(ar_tenant_valid),
      .head_o      (ar_tenant_head),
      .ready_i     (rd_room),
      .take_i      (ar_pop),
      .valid_o     (rd_start),
      .data_o      (ar_head),
      .empty_o     (ar_queue_empty)
  );

  logic                             rd_line_valid;
  logic                             rd_line_ready;
  stk_port_line_t                   rd_line;
  logic                             slot_avail;
  logic           [RSP_SLOT_IW-1:0] slot_index;
  logic                             rd_line_fire;

  stk_port_split #(
      .WRITE(1'b0)
  ) u_rd_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cmd_valid_i (rd_start),
      .cmd_ready_o (ar_pop),
      .cmd_i       (ar_head),
      .line_valid_o(rd_line_valid),
      .line_ready_i(rd_line_ready),
      .line_o      (rd_line)
  );

  // ==========================================================================
  // Write acceptance, split and data
  // ==========================================================================

  logic                               wr_trk_avail;
  logic          [         WR_IW-1:0] wr_trk_index;
  logic                               aw_conflict;
  logic                               aw_fire;
  stk_port_cmd_t                      aw_cmd;
  stk_port_cmd_t                      aw_head;
  logic                               aw_queue_full;
  logic                               aw_queue_empty;
  logic                               aw_pop;
  logic          [$clog2(WR_N+1)-1:0] unused_aw_count;

  assign axi_rsp_o.aw_ready = accept && wr_trk_avail && !aw_conflict;
  assign aw_fire = axi_req_i.aw_valid && axi_rsp_o.aw_ready;

  assign aw_cmd = burst_cmd(
      axi_req_i.aw.addr,
      axi_req_i.aw.len,
      axi_req_i.aw.size,
      axi_req_i.aw.burst,
      aw_tenant,
      TRK_W'(wr_trk_index),
      1'b1
  );

  stk_port_ram_fifo #(
      .data_t(stk_port_cmd_t),
      .DEPTH (WR_N)
  ) u_aw_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (aw_fire),
      .push_data_i(aw_cmd),
      .full_o     (aw_queue_full),
      .pop_i      (aw_pop && wr_start),
      .pop_data_o (aw_head),
      .empty_o    (aw_queue_empty),
      .count_o    (unused_aw_count)
  );

  logic                         wr_line_valid;
  logic                         wr_line_ready;
  stk_port_line_t               wr_line;
  logic                         wr_line_fire;
  logic                         wbuf_avail;
  logic            [WBUF_W-1:0] wbuf_index;
  logic                         desc_ready;
  stk_port_wdesc_t              desc;

  stk_port_split #(
      .WRITE(1'b1)
  ) u_wr_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cmd_valid_i (wr_start),
      .cmd_ready_o (aw_pop),
      .cmd_i       (aw_head),
      .line_valid_o(wr_line_valid),
      .line_ready_i(wr_line_ready),
      .line_o      (wr_line)
  );

  // A write line takes its buffer line at split
  assign wr_line_ready = wbuf_avail && desc_ready;
  assign wr_line_fire  = wr_line_valid && wr_line_ready;

  assign desc.index   = WBUF_IDX_W'(wbuf_index);
  assign desc.line    = wr_line.line;
  assign desc.tenant  = wr_line.tenant;
  assign desc.tracker = wr_line.tracker;
  assign desc.beats   = wr_line.beats;
  assign desc.last    = wr_line.last;

  logic                             wfill_en;
  logic            [WBUF_IDX_W-1:0] wfill_index;
  stk_wdata_t                       wfill_data;
  logic                             wdone_valid;
  logic                             wdone_ready;
  stk_port_wdone_t                  wdone;
  logic                             last_mismatch;

  stk_port_wmerge u_wmerge (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .open_i         (accept),
      .desc_valid_i   (wr_line_fire),
      .desc_ready_o   (desc_ready),
      .desc_i         (desc),
      .w_valid_i      (axi_req_i.w_valid),
      .w_i            (axi_req_i.w),
      .w_ready_o      (axi_rsp_o.w_ready),
      .wr_en_o        (wfill_en),
      .wr_index_o     (wfill_index),
      .wr_data_o      (wfill_data),
      .done_valid_o   (wdone_valid),
      .done_ready_i   (wdone_ready),
      .done_o         (wdone),
      .last_mismatch_o(last_mismatch)
  );

  // ==========================================================================
  // Address map, shared by read lines and completed write lines
  // ==========================================================================

  logic                       map_prefer_write_q;
  logic                       map_take_read;
  logic                       map_take_write;
  logic                       map_valid;
  stk_line_addr_t             map_line;
  stk_tenant_t                map_tenant;
  stk_port_side_t             map_side;
  stk_port_side_t             out_side;
  logic                       map_out_valid;
  logic                       map_in_window;
  logic           [CH_IW-1:0] map_channel;
  req_t                       voq_req;

  assign map_take_write = wdone_valid && (map_prefer_write_q || !(rd_line_valid && slot_avail));
  assign map_take_read  = rd_line_valid && slot_avail && !map_take_write;
  assign rd_line_ready  = slot_avail && !map_take_write;
  assign rd_line_fire   = rd_line_valid && rd_line_ready;
  assign wdone_ready    = map_take_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_prefer_write_q <= 1'b0;
    end else if (map_take_write) begin
      map_prefer_write_q <= 1'b0;
    end else if (map_take_read) begin
      map_prefer_write_q <= 1'b1;
    end
  end

  assign map_valid = map_take_read || map_take_write;
  assign map_line = map_take_write ? wdone.line : rd_line.line;
  assign map_tenant = map_take_write ? wdone.tenant : rd_line.tenant;

  assign map_side.write = map_take_write;
  assign map_side.partial = map_take_write && wdone.partial;
  assign map_side.tenant = map_tenant;
  assign map_side.index = map_take_write ? RSP_SLOT_W'(wdone.index) : RSP_SLOT_W'(slot_index);
  assign map_side.tracker = wdone.tracker;

  stk_port_map #(
      .CFG       (CFG),
      .PORT_INDEX(PORT_INDEX),
      .side_t    (stk_port_side_t),
      .req_t     (req_t)
  ) u_map (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (map_valid),
      .line_i      (map_line),
      .tenant_i    (map_tenant),
      .side_i      (map_side),
      .map_cfg_i   (map_cfg_i),
      .tenant_cfg_i(tenant_cfg_i),
      .valid_o     (map_out_valid),
      .in_window_o (map_in_window),
      .side_o      (out_side),
      .channel_o   (map_channel),
      .req_o       (voq_req)
  );

  logic out_read_ok;
  logic out_read_decerr;
  logic out_write_ok;
  logic out_write_decerr;

  assign out_read_ok      = map_out_valid && !out_side.write && map_in_window;
  assign out_read_decerr  = map_out_valid && !out_side.write && !map_in_window;
  assign out_write_ok     = map_out_valid && out_side.write && map_in_window;
  assign out_write_decerr = map_out_valid && out_side.write && !map_in_window;

  // ==========================================================================
  // Tenant queues
  // ==========================================================================

  logic                  wr_present;
  logic [RSP_SLOT_W-1:0] wr_present_index;
  logic                  wr_granted;
  logic                  voq_empty;
  logic                  unused_push_ready;

  stk_port_tq #(
      .CFG  (CFG),
      .req_t(req_t)
  ) u_tq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (out_read_ok || out_write_ok),
      .push_channel_i(map_channel),
      .push_req_i    (voq_req),
      .push_ready_o  (unused_push_ready),
      .adm_valid_o   (adm_valid_o),
      .adm_req_o     (adm_req_o),
      .adm_grant_i   (adm_grant_i),
      .wr_present_o  (wr_present),
      .wr_index_o    (wr_present_index),
      .wr_granted_o  (wr_granted),
      .empty_o       (voq_empty)
  );

  // ==========================================================================
  // Write buffer
  // ==========================================================================

  logic [WBUF_LINES-1:0] wbuf_used;
  logic [     WR_IW-1:0] granted_tracker;

  stk_port_wbuf #(
      .LINES(WBUF_LINES),
      .TAG_W(WR_IW)
  ) u_wbuf (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_avail_o      (wbuf_avail),
      .alloc_index_o      (wbuf_index),
      .alloc_i            (wr_line_fire),
      .alloc_tag_i        (wr_line.tracker[WR_IW-1:0]),
      .wr_en_i            (wfill_en),
      .wr_index_i         (wfill_index[WBUF_W-1:0]),
      .wr_data_i          (wfill_data),
      .rd_en_i            (wr_present),
      .rd_index_i         (wr_present_index[WBUF_W-1:0]),
      .rd_tag_o           (granted_tracker),
      .wdata_o            (wdata_o),
      .free_grant_i       (wr_granted),
      .free_grant_index_i (wr_present_index[WBUF_W-1:0]),
      .free_refuse_i      (out_write_decerr),
      .free_refuse_index_i(out_side.index[WBUF_W-1:0]),
      .used_o             (wbuf_used)
  );

  // ==========================================================================
  // Held slots and lines per tenant
  // ==========================================================================

  logic [RD_HELD_W-1:0] rd_held_now [NUM_TENANTS];
  logic [WR_HELD_W-1:0] wr_held_now;

  always_ff @(posedge clk_i) begin
    if (rd_line_fire) begin
      slot_tenant_q[slot_index] <= rd_line.tenant;
    end
    if (wr_line_fire) begin
      wline_tenant_q[wbuf_index] <= wr_line.tenant;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
        rd_held_q[t] <= '0;
        wr_held_q[t] <= '0;
      end
    end else begin
      for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
        logic rd_take;
        logic rd_leave;
        logic wr_take;
        logic [1:0] wr_leave;
        rd_take = rd_line_fire && 32'(rd_line.tenant) == t;
        rd_leave = slot_free && 32'(slot_tenant_q[slot_free_index]) == t;
        wr_take = wr_line_fire && 32'(wr_line.tenant) == t;
        wr_leave = 2'(wr_granted && 32'(wline_tenant_q[wr_present_index[WBUF_W-1:0]]) == t) +
            2'(out_write_decerr && 32'(out_side.tenant) == t);
        rd_held_q[t] <= rd_held_q[t] + RD_HELD_W'(rd_take) - RD_HELD_W'(rd_leave);
        wr_held_q[t] <= wr_held_q[t] + WR_HELD_W'(wr_take) - WR_HELD_W'(wr_leave);
      end
    end
  end

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_rd_room
    assign rd_held_now[t] = rd_held_q[t] + RD_HELD_W'(rd_line_fire && 32'(rd_line.tenant) == t);
    assign rd_room[t] = tenant_room(
        ROOM_W'(rd_held_now[t]),
        ROOM_W'(ar_tenant_head[t].lines),
        ROOM_W'(qos_cfg_i.rd_slot_cap[t]),
        ROOM_W'(RSP_SLOTS)
    );
  end

  assign wr_held_now = wr_held_q[aw_head.tenant] +
      WR_HELD_W'(wr_line_fire && wr_line.tenant == aw_head.tenant);

  assign wr_room = tenant_room(
      ROOM_W'(wr_held_now),
      ROOM_W'(aw_head.lines),
      ROOM_W'(qos_cfg_i.wr_line_cap[aw_head.tenant]),
      ROOM_W'(WBUF_LINES)
  );
  assign wr_start = !aw_queue_empty && wr_room;

  // ==========================================================================
  // Write responses
  // ==========================================================================

  logic wr_idle;

  stk_port_bresp #(
      .CFG(CFG)
  ) u_bresp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_avail_o   (wr_trk_avail),
      .alloc_index_o   (wr_trk_index),
      .alloc_i         (aw_fire),
      .alloc_id_i      (axi_req_i.aw.id),
      .alloc_tenant_i  (aw_tenant),
      .alloc_conflict_o(aw_conflict),
      .split_i         (wr_line_fire),
      .split_tracker_i (wr_line.tracker[WR_IW-1:0]),
      .split_last_i    (wr_line.last),
      .grant_i         (wr_granted),
      .grant_tracker_i (granted_tracker),
      .decerr_i        (out_write_decerr),
      .decerr_tracker_i(out_side.tracker[WR_IW-1:0]),
      .b_valid_o       (axi_rsp_o.b_valid),
      .b_ready_i       (axi_req_i.b_ready),
      .b_o             (axi_rsp_o.b),
      .idle_o          (wr_idle)
  );

  // ==========================================================================
  // Response buffer and read release
  // ==========================================================================

  logic      [  RSP_SLOTS-1:0] slot_used;
  logic      [  RSP_SLOTS-1:0] slot_arrived;
  logic      [  RSP_SLOTS-1:0] slot_decerr;
  logic                        rbuf_rd_en;
  logic      [RSP_SLOT_IW-1:0] rbuf_rd_slot;
  stk_resp_e                   rbuf_rd_resp;
  stk_data_t                   rbuf_rd_data;
  logic                        rd_idle;
  logic      [       CH_N-1:0] rd_admit;
  logic      [RSP_SLOT_IW-1:0] rd_admit_slot[CH_N];

  // Read lines granted, one per channel
  always_comb begin
    for (int unsigned c = 0; c < CH_N; c++) begin
      rd_admit[c]      = 1'b0;
      rd_admit_slot[c] = '0;
      for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
        if (adm_valid_o[c][t] && adm_grant_i[c][t] && !adm_req_o[c][t].write) begin
          rd_admit[c] = 1'b1;
        end
        rd_admit_slot[c] |= {RSP_SLOT_IW{adm_grant_i[c][t]}} &
            adm_req_o[c][t].slot[RSP_SLOT_IW-1:0];
      end
    end
  end

  stk_port_rbuf #(
      .SLOTS(RSP_SLOTS)
  ) u_rbuf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_avail_o(slot_avail),
      .alloc_slot_o (slot_index),
      .alloc_i      (rd_line_fire),
      .rsp_valid_i  (rsp_valid_i),
      .rsp_i        (rsp_i),
      .decerr_i     (out_read_decerr),
      .decerr_slot_i(out_side.index[RSP_SLOT_IW-1:0]),
      .used_o       (slot_used),
      .arrived_o    (slot_arrived),
      .decerr_o     (slot_decerr),
      .rd_en_i      (rbuf_rd_en),
      .rd_slot_i    (rbuf_rd_slot),
      .rd_resp_o    (rbuf_rd_resp),
      .rd_data_o    (rbuf_rd_data),
      .free_i       (slot_free),
      .free_slot_i  (slot_free_index)
  );

  stk_port_release #(
      .CFG(CFG)
  ) u_release (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_avail_o   (rd_trk_avail),
      .alloc_index_o   (rd_trk_index),
      .alloc_i         (ar_fire),
      .alloc_id_i      (axi_req_i.ar.id),
      .alloc_beats_i   (BEATS_W'(axi_req_i.ar.len) + 1'b1),
      .alloc_tenant_i  (ar_tenant),
      .alloc_conflict_o(ar_conflict),
      .link_i          (rd_line_fire),
      .link_slot_i     (slot_index),
      .link_tracker_i  (rd_line.tracker[RD_IW-1:0]),
      .link_first_i    (rd_line.first),
      .link_last_i     (rd_line.last),
      .link_beats_i    (LINE_BEATS_W'(rd_line.beats)),
      .admit_i         (rd_admit),
      .admit_slot_i    (rd_admit_slot),
      .arrive_a_i      (rsp_valid_i),
      .arrive_a_slot_i (rsp_i.slot[RSP_SLOT_IW-1:0]),
      .arrive_b_i      (out_read_decerr),
      .arrive_b_slot_i (out_side.index[RSP_SLOT_IW-1:0]),
      .arrived_i       (slot_arrived),
      .decerr_i        (slot_decerr),
      .rd_en_o         (rbuf_rd_en),
      .rd_slot_o       (rbuf_rd_slot),
      .rd_resp_i       (rbuf_rd_resp),
      .rd_data_i       (rbuf_rd_data),
      .free_o          (slot_free),
      .free_slot_o     (slot_free_index),
      .r_valid_o       (axi_rsp_o.r_valid),
      .r_ready_i       (axi_req_i.r_ready),
      .r_o             (axi_rsp_o.r),
      .lat_sample_o    (lat_sample_o),
      .idle_o          (rd_idle)
  );

  assign idle_o = rd_idle && wr_idle;

  // Only the port caps of the QoS registers apply here
  stk_qos_cfg_t qos_other;
  logic         unused_qos_other;

  always_comb begin
    qos_other             = qos_cfg_i;
    qos_other.rd_slot_cap = '0;
    qos_other.wr_line_cap = '0;
  end

  assign unused_qos_other = ^qos_other;

  // Writes need no first-line mark, and room is only asked of waiting reads
  logic unused_line_marks;
  assign unused_line_marks = ^{wr_line.first, wr_present_index, ar_queue_empty, ar_tenant_valid};

  // The partial flag reaches the queues inside the request
  logic unused_side_partial;
  assign unused_side_partial = out_side.partial;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_aw_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |-> !aw_queue_full);
  a_closed_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !open_i |-> !axi_rsp_o.ar_ready && !axi_rsp_o.aw_ready && !axi_rsp_o.w_ready);
  a_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !last_mismatch);
  a_tq_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unused_push_ready);
  a_rd_held_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(rd_held_q[ar_head.tenant]) <= RSP_SLOTS);
  a_wr_held_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wr_held_q[aw_head.tenant]) <= WBUF_LINES);
  a_idle_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   idle_o |-> voq_empty && slot_used == '0 && wbuf_used == '0);

  // ---- AXI handshake rules ---------------------------------------------------
  property p_held(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_ar_held :
  assert property (p_held(axi_req_i.ar_valid, axi_rsp_o.ar_ready, axi_req_i.ar));
  a_aw_held :
  assert property (p_held(axi_req_i.aw_valid, axi_rsp_o.aw_ready, axi_req_i.aw));
  a_w_held :
  assert property (p_held(axi_req_i.w_valid, axi_rsp_o.w_ready, axi_req_i.w));
  a_r_held :
  assert property (p_held(axi_rsp_o.r_valid, axi_req_i.r_ready, axi_rsp_o.r));
  a_b_held :
  assert property (p_held(axi_rsp_o.b_valid, axi_req_i.b_ready, axi_rsp_o.b));
  a_no_exokay_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_rsp_o.r_valid |-> axi_rsp_o.r.resp != RESP_EXOKAY);
`endif

endmodule
