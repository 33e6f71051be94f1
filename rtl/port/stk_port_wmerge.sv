// ============================================================================
// stk_port_wmerge.sv
// AXI write beats merged into write buffer lines
// ============================================================================

module stk_port_wmerge #(
    parameter int unsigned DESC_DEPTH = 8,
    parameter int unsigned DONE_DEPTH = 2
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic                                                    open_i,
    // Lines from the write splitter, in W order
    input  logic                                                    desc_valid_i,
    output logic                                                    desc_ready_o,
    input  stk_port_pkg::stk_port_wdesc_t                           desc_i,
    // W channel
    input  logic                                                    w_valid_i,
    input  stk_pkg::stk_axi_w_t                                     w_i,
    output logic                                                    w_ready_o,
    // Line fill
    output logic                                                    wr_en_o,
    output logic                          [stk_pkg::WBUF_IDX_W-1:0] wr_index_o,
    output stk_pkg::stk_wdata_t                                     wr_data_o,
    // Lines with complete data
    output logic                                                    done_valid_o,
    input  logic                                                    done_ready_i,
    output stk_port_pkg::stk_port_wdone_t                           done_o,
    // Beat count disagrees with WLAST
    output logic                                                    last_mismatch_o
);

  import stk_pkg::*;
  import stk_port_pkg::*;

  // ---- Line descriptors ------------------------------------------------------

  stk_port_wdesc_t                            desc;
  logic                                       desc_empty;
  logic                                       desc_full;
  logic                                       desc_pop;
  logic            [$clog2(DESC_DEPTH+1)-1:0] unused_desc_count;

  stk_fifo #(
      .data_t(stk_port_wdesc_t),
      .DEPTH (DESC_DEPTH)
  ) u_desc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (desc_valid_i && !desc_full),
      .push_data_i(desc_i),
      .full_o     (desc_full),
      .pop_i      (desc_pop),
      .pop_data_o (desc),
      .empty_o    (desc_empty),
      .count_o    (unused_desc_count)
  );

  assign desc_ready_o = !desc_full;

  // ---- Beat merge ------------------------------------------------------------
  // Bytes are taken where WSTRB is set. Lanes outside a narrow beat must
  // carry a low strobe, as AXI requires.

  logic                    line_open_q;
  logic      [BEATS_W-1:0] beat_count_q;
  stk_data_t               data_q;
  stk_strb_t               strb_q;
  stk_data_t               lane_mask;
  stk_data_t               merged_data;
  stk_strb_t               merged_strb;
  logic                    line_last;
  logic                    done_full;
  logic                    beat;

  always_comb begin
    for (int unsigned b = 0; b < STRB_W; b++) begin
      lane_mask[8*b+:8] = {8{w_i.strb[b]}};
    end
  end

  assign merged_data = line_open_q ? ((data_q & ~lane_mask) | (w_i.data & lane_mask))
                                   : (w_i.data & lane_mask);
  assign merged_strb = line_open_q ? (strb_q | w_i.strb) : w_i.strb;

  assign line_last = (beat_count_q + 1'b1 == desc.beats);
  assign w_ready_o = open_i && !desc_empty && !(line_last && done_full);
  assign beat = w_valid_i && w_ready_o;
  assign desc_pop = beat && line_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_open_q  <= 1'b0;
      beat_count_q <= '0;
    end else if (beat) begin
      line_open_q  <= !line_last;
      beat_count_q <= line_last ? '0 : beat_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat) begin
      data_q <= merged_data;
      strb_q <= merged_strb;
    end
  end

  assign wr_en_o        = desc_pop;
  assign wr_index_o     = desc.index;
  assign wr_data_o.data = merged_data;
  assign wr_data_o.strb = merged_strb;

  // ---- Completed lines -------------------------------------------------------

  stk_port_wdone_t                            done;
  logic                                       done_empty;
  logic            [$clog2(DONE_DEPTH+1)-1:0] unused_done_count;

  assign done.index   = desc.index;
  assign done.line    = desc.line;
  assign done.tenant  = desc.tenant;
  assign done.tracker = desc.tracker;
  assign done.partial = !(&merged_strb);

  stk_fifo #(
      .data_t(stk_port_wdone_t),
      .DEPTH (DONE_DEPTH)
  ) u_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (desc_pop),
      .push_data_i(done),
      .full_o     (done_full),
      .pop_i      (done_valid_o && done_ready_i),
      .pop_data_o (done_o),
      .empty_o    (done_empty),
      .count_o    (unused_done_count)
  );

  assign done_valid_o = !done_empty;

  // ---- Protocol check --------------------------------------------------------
  // WLAST must mark the last beat of the last line of a burst, and no other.

  assign last_mismatch_o = beat && (w_i.last != (line_last && desc.last));

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_desc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_valid_i |-> desc_ready_o);
  a_beats_positive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !desc_empty |-> desc.beats != '0);
  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_valid_i && !w_ready_o |=> w_valid_i && $stable(
      w_i
  ));
  a_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !last_mismatch_o);
`endif

endmodule
