// ============================================================================
// stk_chan_rd.sv
// Read return pairing, decode and line steering
// ============================================================================

module stk_chan_rd #(
    parameter  stk_pkg::stk_cfg_t CFG        = stk_pkg::STK_CFG_AXI,
    parameter  type               tag_t      = stk_pkg::stk_rd_tag_t,
    parameter  type               rsp_t      = stk_pkg::stk_line_rsp_t,
    localparam int unsigned       PORT_IDX_W = stk_pkg::stk_clog2(CFG.num_ports)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           rd_return_valid_i,
    input  tag_t                                           rd_return_tag_i,
    input  logic                                           record_hit_i,
    input  stk_pkg::stk_phy_rdata_t                        phy_rdata_i,
    input  stk_pkg::stk_lane_mask_t                        erasure_mask_i,
    input  logic                                           erasure_load_i,
    output logic                                           erasure_busy_o,
    output logic                                           erasure_full_o,
    output logic                                           phy_missing_o,
    output logic                                           phy_spurious_o,
    output stk_pkg::stk_ecc_evt_t                          ecc_evt_o,
    output logic                                           rsp_push_valid_o,
    output logic                    [      PORT_IDX_W-1:0] rsp_push_port_o,
    output rsp_t                                           rsp_push_o,
    output stk_pkg::stk_rmw_fill_t                         fill_o,
    output logic                    [stk_pkg::ENTRY_W-1:0] fill_entry_o,
    output logic                                           idle_o
);

  import stk_pkg::*;

  localparam int unsigned DEC_LATENCY = stk_ecc_pkg::DEC_LATENCY;
  localparam int unsigned FLIGHT_W = $clog2(DEC_LATENCY + 3);

  typedef struct packed {
    tag_t tag;
    logic missing;
    logic record;
  } dec_tag_t;

  // ---- Input register --------------------------------------------------------
  // The read data is registered at the PHY boundary, and the due tag is
  // delayed with it so the two stay paired.

  logic      due_q;
  tag_t      due_tag_q;
  logic      record_q;
  logic      rdata_valid_q;
  stk_word_t rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q         <= 1'b0;
      due_tag_q     <= '0;
      record_q      <= 1'b0;
      rdata_valid_q <= 1'b0;
    end else begin
      due_q         <= rd_return_valid_i;
      due_tag_q     <= rd_return_tag_i;
      record_q      <= rd_return_valid_i && record_hit_i;
      rdata_valid_q <= phy_rdata_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (phy_rdata_i.valid) begin
      rdata_q <= phy_rdata_i.data;
    end
  end

  // ---- Pairing ---------------------------------------------------------------
  // A due line without read-valid still enters the decoder and is marked
  // missing, so later tags keep their place. A read-valid with no line due
  // is dropped.

  dec_tag_t dec_tag_in;

  assign dec_tag_in.tag     = due_tag_q;
  assign dec_tag_in.missing = !rdata_valid_q;
  assign dec_tag_in.record  = record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phy_missing_o  <= 1'b0;
      phy_spurious_o <= 1'b0;
    end else begin
      phy_missing_o  <= due_q && !rdata_valid_q;
      phy_spurious_o <= !due_q && rdata_valid_q;
    end
  end

  // ---- Decode ----------------------------------------------------------------

  logic            dec_valid;
  stk_data_t       dec_data;
  stk_ecc_status_t dec_status;
  dec_tag_t        dec_tag;

  stk_ecc_dec #(
      .tag_t(dec_tag_t)
  ) u_dec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .erasure_mask_i(erasure_mask_i),
      .erasure_load_i(erasure_load_i),
      .erasure_busy_o(erasure_busy_o),
      .erasure_full_o(erasure_full_o),
      .valid_i       (due_q),
      .word_i        (rdata_q),
      .tag_i         (dec_tag_in),
      .valid_o       (dec_valid),
      .data_o        (dec_data),
      .status_o      (dec_status),
      .tag_o         (dec_tag)
  );

  // ---- Poison record ---------------------------------------------------------
  // A line held by the record is poison whatever the decoder found, which
  // covers a poisoned line decoded with eight erased lanes.

  stk_ecc_status_t line_status;

  always_comb begin
    line_status = dec_status;
    if (dec_tag.record) begin
      line_status.ecc_class = ECC_POISON;
      line_status.errors    = '0;
      line_status.outside   = 1'b0;
    end
  end

  // ---- Steering --------------------------------------------------------------

  logic line_bad;

  assign line_bad = dec_tag.missing
                  || (line_status.ecc_class == ECC_UNCORRECTABLE)
                  || (line_status.ecc_class == ECC_POISON);

  assign rsp_push_valid_o = dec_valid && !dec_tag.tag.rmw;
  assign rsp_push_port_o = PORT_IDX_W'(dec_tag.tag.port);

  always_comb begin
    rsp_push_o      = '0;
    rsp_push_o.slot = dec_tag.tag.slot;
    rsp_push_o.resp = line_bad ? RESP_SLVERR : RESP_OKAY;
    rsp_push_o.data = dec_data;
  end

  always_comb begin
    fill_o.valid   = dec_valid && dec_tag.tag.rmw;
    fill_o.slot    = dec_tag.tag.rmw_slot;
    fill_o.status  = line_status;
    fill_o.missing = dec_tag.missing;
    fill_o.data    = dec_data;
  end

  assign fill_entry_o = dec_tag.tag.entry;

  always_comb begin
    ecc_evt_o.valid   = dec_valid;
    ecc_evt_o.status  = line_status;
    ecc_evt_o.missing = dec_tag.missing;
    ecc_evt_o.scrub   = dec_tag.tag.scrub;
    ecc_evt_o.record  = dec_tag.record;
    ecc_evt_o.loc     = dec_tag.tag.loc;
  end

  // ---- Idle ------------------------------------------------------------------

  logic [FLIGHT_W-1:0] in_flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + FLIGHT_W'(rd_return_valid_i) - FLIGHT_W'(dec_valid);
    end
  end

  assign idle_o = (in_flight_q == '0) && !rd_return_valid_i;

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  logic [DEC_LATENCY:0] due_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_history_q <= '0;
    end else begin
      due_history_q <= {due_history_q[DEC_LATENCY-1:0], due_q};
    end
  end

  a_decode_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_valid == due_history_q[DEC_LATENCY-1]);
  a_push_port_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_push_valid_o |-> (32'(dec_tag.tag.port) < CFG.num_ports));
  a_flight_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(in_flight_q) <= DEC_LATENCY + 2);
  a_record_is_poison :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (dec_valid && dec_tag.record) |-> line_bad);
`endif

endmodule
