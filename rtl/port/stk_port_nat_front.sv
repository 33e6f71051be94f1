// ============================================================================
// stk_port_nat_front.sv
// Native port acceptance, map, buffers and responses
// ============================================================================

module stk_port_nat_front #(
    parameter  stk_pkg::stk_cfg_t CFG        = stk_pkg::STK_CFG_NAT,
    parameter  int unsigned       PORT_INDEX = 0,
    parameter  type               nat_req_t  = stk_pkg::stk_nat_req_t,
    parameter  type               nat_rsp_t  = stk_pkg::stk_nat_rsp_t,
    parameter  type               req_t      = stk_pkg::stk_chan_req_t,
    localparam int unsigned       CH_N       = CFG.num_channels,
    localparam int unsigned       CH_IW      = (CH_N <= 1) ? 1 : $clog2(CH_N)
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               open_i,
    input  nat_req_t                                           nat_req_i,
    output nat_rsp_t                                           nat_rsp_o,
    input  stk_pkg::stk_port_cfg_t                             port_cfg_i,
    input  stk_pkg::stk_map_cfg_t                              map_cfg_i,
    input  stk_pkg::stk_tenant_cfg_t                           tenant_cfg_i  [stk_pkg::NUM_TENANTS],
    input  stk_pkg::stk_qos_cfg_t                              qos_cfg_i,
    // Tenant queue
    output logic                                               push_o,
    output logic                     [              CH_IW-1:0] push_channel_o,
    output req_t                                               push_req_o,
    input  logic                                               push_ready_i,
    input  logic                                               wr_present_i,
    input  logic                     [stk_pkg::RSP_SLOT_W-1:0] wr_index_i,
    input  logic                                               wr_granted_i,
    input  logic                                               queue_empty_i,
    output stk_pkg::stk_wdata_t                                wdata_o,
    // Lines returned by the channels
    input  logic                                               rsp_valid_i,
    input  stk_pkg::stk_line_rsp_t                             rsp_i,
    output stk_pkg::stk_lat_sample_t                           lat_sample_o,
    output logic                                               idle_o
);

  import stk_pkg::*;

  localparam int unsigned NUM_TEN = stk_pkg::NUM_TENANTS;
  localparam int unsigned RD_N = CFG.rd_outstanding;
  localparam int unsigned WR_N = CFG.wr_outstanding;
  localparam int unsigned SLOT_IW = $clog2(RD_N);
  localparam int unsigned WBUF_W = $clog2(WR_N);
  localparam int unsigned RD_COUNT_W = $clog2(RD_N + 1);
  localparam int unsigned WR_COUNT_W = $clog2(WR_N + 1);
  localparam int unsigned OWNER_W = TENANT_W + NAT_TAG_W;

  // ==========================================================================
  // Acceptance
  // ==========================================================================
  // live_q is cleared by reset, so nothing is taken while the port is in
  // reset. A request is taken only against an unused credit of its kind.

  logic        live_q;
  logic        rd_credit_avail;
  logic        wr_credit_avail;
  logic        take_read;
  logic        take_write;
  stk_tenant_t req_tenant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign req_tenant = stk_port_pkg::request_tenant(port_cfg_i, nat_req_i.tenant);

  assign take_read  = live_q && nat_req_i.valid && !nat_req_i.write && rd_credit_avail;
  assign take_write = live_q && nat_req_i.valid && nat_req_i.write && wr_credit_avail;

  // ---- Buffers taken at acceptance ------------------------------------------

  logic               slot_avail;
  logic [SLOT_IW-1:0] slot_index;
  logic               wbuf_avail;
  logic [ WBUF_W-1:0] wbuf_index;

  // ---- Accepted request ------------------------------------------------------

  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic                  refuse;
    stk_line_addr_t        line;
    logic [NAT_TAG_W-1:0]  tag;
    stk_tenant_t           tenant;
    logic [RSP_SLOT_W-1:0] index;
    logic [LATENCY_W-1:0]  stamp;
  } accepted_t;

  accepted_t                  acc_q;
  stk_wdata_t                 acc_data_q;
  logic       [LATENCY_W-1:0] now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else begin
      acc_q.valid  <= take_read || take_write;
      acc_q.write  <= take_write;
      acc_q.refuse <= !open_i;
      acc_q.line   <= nat_req_i.addr;
      acc_q.tag    <= nat_req_i.tag;
      acc_q.tenant <= req_tenant;
      acc_q.index  <= take_write ? RSP_SLOT_W'(wbuf_index) : RSP_SLOT_W'(slot_index);
      acc_q.stamp  <= now;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_write) begin
      acc_data_q.data <= nat_req_i.data;
      acc_data_q.strb <= nat_req_i.strb;
    end
  end

  // ==========================================================================
  // Request credits
  // ==========================================================================

  logic        [   NUM_TEN-1:0] reach;
  logic        [RD_COUNT_W-1:0] rd_cap                   [NUM_TEN];
  logic        [WR_COUNT_W-1:0] wr_cap                   [NUM_TEN];
  logic                         rd_return;
  stk_tenant_t                  rd_return_tenant;
  logic                         wr_return;
  logic                         wr_release_grant;
  stk_tenant_t                  wr_release_grant_tenant;
  logic                         wr_release_refuse;
  stk_tenant_t                  wr_release_refuse_tenant;
  logic                         rd_idle;
  logic                         wr_idle;
  logic                         rd_credit;
  logic                         wr_credit;

  always_comb begin
    reach = (port_cfg_i.tenant_src == TENANT_FROM_USER) ? '1 :
        (NUM_TEN'(1) << port_cfg_i.tenant_id);
    // Caps above the port's own depth saturate, because a build with fewer
    // trackers than the register's reset value would otherwise read them as 0
    for (int unsigned t = 0; t < NUM_TEN; t++) begin
      rd_cap[t] = (32'(qos_cfg_i.rd_slot_cap[t]) > RD_N) ? RD_COUNT_W'(RD_N) :
          RD_COUNT_W'(qos_cfg_i.rd_slot_cap[t]);
      wr_cap[t] = (32'(qos_cfg_i.wr_line_cap[t]) > WR_N) ? WR_COUNT_W'(WR_N) :
          WR_COUNT_W'(qos_cfg_i.wr_line_cap[t]);
    end
  end

  stk_port_nat_credit #(
      .LIMIT      (RD_N),
      .NUM_TENANTS(NUM_TEN)
  ) u_rd_credit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .open_i            (open_i && live_q),
      .cap_i             (rd_cap),
      .reach_i           (reach),
      .take_i            (take_read),
      .take_tenant_i     (req_tenant),
      .release_a_i       (rd_return),
      .release_a_tenant_i(rd_return_tenant),
      .release_b_i       (1'b0),
      .release_b_tenant_i('0),
      .return_i          (rd_return),
      .credit_o          (rd_credit),
      .unused_avail_o    (rd_credit_avail),
      .idle_o            (rd_idle)
  );

  stk_port_nat_credit #(
      .LIMIT      (WR_N),
      .NUM_TENANTS(NUM_TEN)
  ) u_wr_credit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .open_i            (open_i && live_q),
      .cap_i             (wr_cap),
      .reach_i           (reach),
      .take_i            (take_write),
      .take_tenant_i     (req_tenant),
      .release_a_i       (wr_release_grant),
      .release_a_tenant_i(wr_release_grant_tenant),
      .release_b_i       (wr_release_refuse),
      .release_b_tenant_i(wr_release_refuse_tenant),
      .return_i          (wr_return),
      .credit_o          (wr_credit),
      .unused_avail_o    (wr_credit_avail),
      .idle_o            (wr_idle)
  );

  // ==========================================================================
  // Address map
  // ==========================================================================

  typedef struct packed {
    logic                  write;
    logic                  partial;
    logic                  refuse;
    stk_tenant_t           tenant;
    logic [RSP_SLOT_W-1:0] index;
    logic [NAT_TAG_W-1:0]  tag;
  } map_side_t;

  map_side_t map_side;
  map_side_t out_side;
  logic      map_out_valid;
  logic      map_in_window;

  assign map_side.write   = acc_q.write;
  assign map_side.partial = acc_q.write && (acc_data_q.strb != '1);
  assign map_side.refuse  = acc_q.refuse;
  assign map_side.tenant  = acc_q.tenant;
  assign map_side.index   = acc_q.index;
  assign map_side.tag     = acc_q.tag;

  stk_port_map #(
      .CFG       (CFG),
      .PORT_INDEX(PORT_INDEX),
      .side_t    (map_side_t),
      .req_t     (req_t)
  ) u_map (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (acc_q.valid),
      .line_i      (acc_q.line),
      .tenant_i    (acc_q.tenant),
      .side_i      (map_side),
      .map_cfg_i   (map_cfg_i),
      .tenant_cfg_i(tenant_cfg_i),
      .valid_o     (map_out_valid),
      .in_window_o (map_in_window),
      .side_o      (out_side),
      .channel_o   (push_channel_o),
      .req_o       (push_req_o)
  );

  logic out_pass;
  logic out_refuse;

  assign out_pass = map_out_valid && map_in_window && !out_side.refuse;
  assign out_refuse = map_out_valid && !(map_in_window && !out_side.refuse);

  // ==========================================================================
  // Tenant queue push
  // ==========================================================================

  assign push_o = out_pass;

  // ==========================================================================
  // Write buffer
  // ==========================================================================

  logic        [     WR_N-1:0] wbuf_used;
  logic        [  OWNER_W-1:0] granted_owner;
  stk_tenant_t                 granted_tenant;
  logic        [NAT_TAG_W-1:0] granted_tag;

  assign wr_release_refuse        = out_refuse && out_side.write;
  assign wr_release_refuse_tenant = out_side.tenant;

  stk_port_wbuf #(
      .LINES(WR_N),
      .TAG_W(OWNER_W)
  ) u_wbuf (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_avail_o      (wbuf_avail),
      .alloc_index_o      (wbuf_index),
      .alloc_i            (take_write),
      .alloc_tag_i        ({req_tenant, nat_req_i.tag}),
      .wr_en_i            (acc_q.valid && acc_q.write),
      .wr_index_i         (acc_q.index[WBUF_W-1:0]),
      .wr_data_i          (acc_data_q),
      .rd_en_i            (wr_present_i),
      .rd_index_i         (wr_index_i[WBUF_W-1:0]),
      .rd_tag_o           (granted_owner),
      .wdata_o            (wdata_o),
      .free_grant_i       (wr_granted_i),
      .free_grant_index_i (wr_index_i[WBUF_W-1:0]),
      .free_refuse_i      (wr_release_refuse),
      .free_refuse_index_i(out_side.index[WBUF_W-1:0]),
      .used_o             (wbuf_used)
  );

  assign {granted_tenant, granted_tag} = granted_owner;
  assign wr_release_grant              = wr_granted_i;
  assign wr_release_grant_tenant       = granted_tenant;

  // ==========================================================================
  // Responses
  // ==========================================================================

  logic rsp_idle;

  stk_port_nat_rsp #(
      .CFG(CFG)
  ) u_rsp (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_avail_o     (slot_avail),
      .alloc_slot_o      (slot_index),
      .alloc_i           (take_read),
      .now_o             (now),
      .note_i            (acc_q.valid && !acc_q.write),
      .note_slot_i       (acc_q.index[SLOT_IW-1:0]),
      .note_tag_i        (acc_q.tag),
      .note_tenant_i     (acc_q.tenant),
      .note_stamp_i      (acc_q.stamp),
      .rsp_valid_i       (rsp_valid_i),
      .rsp_i             (rsp_i),
      .wr_done_i         (wr_granted_i),
      .wr_done_tag_i     (granted_tag),
      .refuse_i          (out_refuse),
      .refuse_write_i    (out_side.write),
      .refuse_key_i      (out_side.write ? out_side.tag : NAT_TAG_W'(out_side.index)),
      .rsp_credit_i      (nat_req_i.rsp_credit),
      .rsp_valid_o       (nat_rsp_o.valid),
      .rsp_write_o       (nat_rsp_o.write),
      .rsp_tag_o         (nat_rsp_o.tag),
      .rsp_status_o      (nat_rsp_o.status),
      .rsp_data_o        (nat_rsp_o.data),
      .rd_return_o       (rd_return),
      .rd_return_tenant_o(rd_return_tenant),
      .wr_return_o       (wr_return),
      .lat_sample_o      (lat_sample_o),
      .idle_o            (rsp_idle)
  );

  assign nat_rsp_o.rd_credit = rd_credit;
  assign nat_rsp_o.wr_credit = wr_credit;

  assign idle_o = rd_idle && wr_idle;

  // Only the port caps of the QoS set apply here
  logic unused_inputs;
  assign unused_inputs = ^{qos_cfg_i, wr_index_i};

  // The partial flag reaches the queues inside the request
  logic unused_side_partial;
  assign unused_side_partial = out_side.partial;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_read_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   nat_req_i.valid && !nat_req_i.write |-> live_q && rd_credit_avail);
  a_write_has_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   nat_req_i.valid && nat_req_i.write |-> live_q && wr_credit_avail);
  a_slot_for_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_read |-> slot_avail);
  a_line_for_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_write |-> wbuf_avail);
  a_queue_takes_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_o |-> push_ready_i);
  a_granted_write_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_granted_i |-> wr_present_i);
  a_idle_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   idle_o |-> wbuf_used == '0 && queue_empty_i && rsp_idle && !acc_q.valid);
`endif

endmodule
