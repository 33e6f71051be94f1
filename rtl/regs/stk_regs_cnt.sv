// ============================================================================
// stk_regs_cnt.sv
// Tenant line counters and read latency histograms
// ============================================================================

module stk_regs_cnt #(
    parameter int unsigned NUM_CH    = 4,
    parameter int unsigned NUM_PORTS = 4
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                     [stk_regs_pkg::REG_OFFSET_W-1:2] addr_i,
    input  logic                                                      write_i,
    input  logic                     [       stk_pkg::APB_DATA_W-1:0] wdata_i,
    output logic                                                      hit_o,
    output logic                                                      read_only_o,
    output logic                     [       stk_pkg::APB_DATA_W-1:0] rdata_o,
    input  stk_pkg::stk_bw_evt_t                                      bw_evt_i    [   NUM_CH],
    input  stk_pkg::stk_lat_sample_t                                  lat_sample_i[NUM_PORTS]
);

  import stk_pkg::*;
  import stk_regs_pkg::*;

  localparam int unsigned NUM_EDGES = HIST_BINS - 1;
  localparam int unsigned LINE_INC_W = $clog2(NUM_CH + 1);
  localparam int unsigned HIST_INC_W = $clog2(NUM_PORTS + 1);
  localparam int unsigned HI_W = LINE_COUNT_W - APB_DATA_W;

  // ---- Decode ----------------------------------------------------------------

  logic [REG_PAGE_W-1:0] page;
  logic [REG_WORD_W-1:0] word;
  logic                  count_page;
  logic                  hist_page;
  logic                  lines_word;
  logic                  ctrl_word;
  logic                  edge_word;

  assign page        = addr_i[8+:REG_PAGE_W];
  assign word        = addr_i[2+:REG_WORD_W];
  assign count_page  = (page == PAGE_COUNT);
  assign hist_page   = (page == PAGE_HIST0) || (page == PAGE_HIST1);
  assign lines_word  = !word[5];
  assign ctrl_word   = (word == WORD_CNT_CTRL);
  assign edge_word   = (word[5:4] == 2'b10) && (word[3:0] != '0);

  assign hit_o       = hist_page || (count_page && (lines_word || ctrl_word || edge_word));
  assign read_only_o = hist_page || (count_page && lines_word);

  // ---- Histogram edges -------------------------------------------------------

  logic [NUM_EDGES-1:0][HIST_EDGE_W-1:0] edge_q;

  for (genvar i = 0; i < NUM_EDGES; i++) begin : g_edge
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        edge_q[i] <= HIST_EDGE_W'(24 + 8 * i);
      end else if (write_i && count_page && edge_word && (32'(word[3:0]) == i + 1)) begin
        edge_q[i] <= wdata_i[HIST_EDGE_W-1:0];
      end
    end
  end

  // ---- Snapshot command ------------------------------------------------------
  // The command acts one cycle after the write, when the live counts hold
  // exactly the events before the write cycle and the events of that cycle
  // sit in the binning stage.

  logic snapshot_q;
  logic clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_q <= 1'b0;
      clear_q    <= 1'b0;
    end else begin
      snapshot_q <= write_i && count_page && ctrl_word && wdata_i[CNT_CTRL_SNAPSHOT];
      clear_q    <= write_i && count_page && ctrl_word && wdata_i[CNT_CTRL_SNAPSHOT] &&
          wdata_i[CNT_CTRL_CLEAR];
    end
  end

  // ---- Line events -----------------------------------------------------------

  logic [NUM_TENANTS-1:0][LINE_INC_W-1:0] rd_inc_q;
  logic [NUM_TENANTS-1:0][LINE_INC_W-1:0] wr_inc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_inc_q <= '0;
      wr_inc_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
        logic [LINE_INC_W-1:0] rd_sum;
        logic [LINE_INC_W-1:0] wr_sum;
        rd_sum = '0;
        wr_sum = '0;
        for (int unsigned c = 0; c < NUM_CH; c++) begin
          if (bw_evt_i[c].valid && (32'(bw_evt_i[c].tenant) == t)) begin
            if (bw_evt_i[c].write) begin
              wr_sum = wr_sum + 1'b1;
            end else begin
              rd_sum = rd_sum + 1'b1;
            end
          end
        end
        rd_inc_q[t] <= rd_sum;
        wr_inc_q[t] <= wr_sum;
      end
    end
  end

  // ---- Latency binning -------------------------------------------------------
  // Tenant and bin are registered one-hot, so the increment stage needs only
  // an AND per port ahead of its adder.

  logic [NUM_PORTS-1:0]                  sample_valid_q;
  logic [NUM_PORTS-1:0][NUM_TENANTS-1:0] sample_tenant_q;
  logic [NUM_PORTS-1:0][  HIST_BINS-1:0] sample_bin_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_bin
    logic [NUM_EDGES-1:0] at_or_below;
    logic [HIST_BINS-1:0] bin_onehot;

    always_comb begin
      for (int unsigned i = 0; i < NUM_EDGES; i++) begin
        at_or_below[i] = lat_sample_i[p].cycles <= edge_q[i];
      end
    end

    // Lowest bin whose edge is at or above the sample
    always_comb begin
      logic found;
      found = 1'b0;
      for (int unsigned i = 0; i < NUM_EDGES; i++) begin
        bin_onehot[i] = at_or_below[i] && !found;
        found         = found || at_or_below[i];
      end
      bin_onehot[HIST_BINS-1] = !found;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sample_valid_q[p]  <= 1'b0;
        sample_tenant_q[p] <= '0;
        sample_bin_q[p]    <= '0;
      end else begin
        sample_valid_q[p] <= lat_sample_i[p].valid;
        for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
          sample_tenant_q[p][t] <= lat_sample_i[p].valid && (32'(lat_sample_i[p].tenant) == t);
        end
        sample_bin_q[p] <= lat_sample_i[p].valid ? bin_onehot : '0;
      end
    end
  end

  // ---- Histogram increments --------------------------------------------------

  logic [NUM_TENANTS-1:0][HIST_BINS-1:0][HIST_INC_W-1:0] hist_inc;

  always_comb begin
    hist_inc = '0;
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      for (int unsigned b = 0; b < HIST_BINS; b++) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          hist_inc[t][b] = hist_inc[t][b] +
              HIST_INC_W'(sample_tenant_q[p][t] && sample_bin_q[p][b]);
        end
      end
    end
  end

  // ---- Tenant counter banks --------------------------------------------------

  logic [NUM_TENANTS-1:0][LINE_COUNT_W-1:0] rd_lines;
  logic [NUM_TENANTS-1:0][LINE_COUNT_W-1:0] wr_lines;
  logic [NUM_TENANTS-1:0][HIST_COUNT_W-1:0] hist_count;
  logic [ HIST_BIN_W-1:0]                   hist_bin;

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    stk_regs_cnt_tenant #(
        .NUM_CH   (NUM_CH),
        .NUM_PORTS(NUM_PORTS)
    ) u_tenant (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .snapshot_i(snapshot_q),
        .clear_i   (clear_q),
        .rd_inc_i  (rd_inc_q[t]),
        .wr_inc_i  (wr_inc_q[t]),
        .hist_inc_i(hist_inc[t]),
        .bin_i     (hist_bin),
        .rd_lines_o(rd_lines[t]),
        .wr_lines_o(wr_lines[t]),
        .hist_o    (hist_count[t])
    );
  end

  // ---- Read data -------------------------------------------------------------
  // stk_regs registers the read data in the setup phase. The tenant banks
  // forward a snapshot taken in that cycle, because the setup phase can follow
  // the CNT_CTRL write directly.

  logic [    TENANT_W-1:0] line_tenant;
  logic [    TENANT_W-1:0] hist_tenant;
  logic [LINE_COUNT_W-1:0] rd_snap_next;
  logic [LINE_COUNT_W-1:0] wr_snap_next;
  logic [HIST_COUNT_W-1:0] hist_snap_next;

  assign line_tenant = word[2+:TENANT_W];
  assign hist_tenant = {page == PAGE_HIST1, word[5:4]};
  assign hist_bin = word[3:0];

  assign rd_snap_next = rd_lines[line_tenant];
  assign wr_snap_next = wr_lines[line_tenant];
  assign hist_snap_next = hist_count[hist_tenant];

  always_comb begin
    rdata_o = '0;
    if (hist_page) begin
      rdata_o = hist_snap_next;
    end else if (count_page && lines_word) begin
      case (stk_lines_word_e'(word[1:0]))
        LINES_RD_LO: rdata_o = rd_snap_next[APB_DATA_W-1:0];
        LINES_RD_HI: rdata_o = APB_DATA_W'(rd_snap_next[APB_DATA_W+:HI_W]);
        LINES_WR_LO: rdata_o = wr_snap_next[APB_DATA_W-1:0];
        LINES_WR_HI: rdata_o = APB_DATA_W'(wr_snap_next[APB_DATA_W+:HI_W]);
        default:     rdata_o = '0;
      endcase
    end else if (count_page && edge_word) begin
      rdata_o = APB_DATA_W'(edge_q[word[3:0]-1'b1]);
    end
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  int unsigned samples_binned;
  int unsigned bins_incremented;

  always_comb begin
    samples_binned   = $countones(sample_valid_q);
    bins_incremented = 0;
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      for (int unsigned b = 0; b < HIST_BINS; b++) begin
        bins_incremented += 32'(hist_inc[t][b]);
      end
    end
  end

  a_no_sample_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bins_incremented == samples_binned);
  a_clear_with_snapshot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_q |-> snapshot_q);
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_sample_check
    a_one_bin :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sample_valid_q[p] |-> $onehot(
        sample_bin_q[p]
    ) && $onehot(
        sample_tenant_q[p]
    ));
    a_no_bin_when_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !sample_valid_q[p] |-> sample_bin_q[p] == '0 && sample_tenant_q[p] == '0);
  end
`endif

endmodule
