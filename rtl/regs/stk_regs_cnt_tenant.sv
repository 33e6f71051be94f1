// ============================================================================
// stk_regs_cnt_tenant.sv
// Line counters and latency histogram of one tenant
// ============================================================================

module stk_regs_cnt_tenant #(
    parameter  int unsigned NUM_CH     = 4,
    parameter  int unsigned NUM_PORTS  = 4,
    localparam int unsigned LINE_INC_W = $clog2(NUM_CH + 1),
    localparam int unsigned HIST_INC_W = $clog2(NUM_PORTS + 1)
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  logic                                                  snapshot_i,
    input  logic                                                  clear_i,
    input  logic [                LINE_INC_W-1:0]                 rd_inc_i,
    input  logic [                LINE_INC_W-1:0]                 wr_inc_i,
    input  logic [   stk_regs_pkg::HIST_BINS-1:0][HIST_INC_W-1:0] hist_inc_i,
    input  logic [  stk_regs_pkg::HIST_BIN_W-1:0]                 bin_i,
    output logic [stk_regs_pkg::LINE_COUNT_W-1:0]                 rd_lines_o,
    output logic [stk_regs_pkg::LINE_COUNT_W-1:0]                 wr_lines_o,
    output logic [stk_regs_pkg::HIST_COUNT_W-1:0]                 hist_o
);

  import stk_regs_pkg::*;

  // ---- Line counters ---------------------------------------------------------

  logic [LINE_COUNT_W-1:0] rd_live_q;
  logic [LINE_COUNT_W-1:0] wr_live_q;
  logic [LINE_COUNT_W-1:0] rd_snap_q;
  logic [LINE_COUNT_W-1:0] wr_snap_q;

  function automatic logic [LINE_COUNT_W-1:0] add_lines(input logic [LINE_COUNT_W-1:0] count,
                                                        input logic [LINE_INC_W-1:0] inc);
    logic [LINE_COUNT_W:0] sum;
    sum = {1'b0, count} + (LINE_COUNT_W + 1)'(inc);
    return sum[LINE_COUNT_W] ? '1 : sum[LINE_COUNT_W-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_live_q <= '0;
      wr_live_q <= '0;
    end else if (clear_i) begin
      rd_live_q <= LINE_COUNT_W'(rd_inc_i);
      wr_live_q <= LINE_COUNT_W'(wr_inc_i);
    end else begin
      rd_live_q <= add_lines(rd_live_q, rd_inc_i);
      wr_live_q <= add_lines(wr_live_q, wr_inc_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_snap_q <= '0;
      wr_snap_q <= '0;
    end else if (snapshot_i) begin
      rd_snap_q <= rd_live_q;
      wr_snap_q <= wr_live_q;
    end
  end

  // ---- Histogram bins --------------------------------------------------------

  logic [HIST_BINS-1:0][HIST_COUNT_W-1:0] hist_live_q;
  logic [HIST_BINS-1:0][HIST_COUNT_W-1:0] hist_snap_q;

  for (genvar b = 0; b < HIST_BINS; b++) begin : g_bin
    logic [HIST_COUNT_W:0] sum;

    assign sum = {1'b0, hist_live_q[b]} + (HIST_COUNT_W + 1)'(hist_inc_i[b]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hist_live_q[b] <= '0;
      end else if (clear_i) begin
        hist_live_q[b] <= HIST_COUNT_W'(hist_inc_i[b]);
      end else begin
        hist_live_q[b] <= sum[HIST_COUNT_W] ? '1 : sum[HIST_COUNT_W-1:0];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hist_snap_q[b] <= '0;
      end else if (snapshot_i) begin
        hist_snap_q[b] <= hist_live_q[b];
      end
    end
  end

  // ---- Read data -------------------------------------------------------------
  // The live count is forwarded in the snapshot cycle, so that a read right
  // after the CNT_CTRL write sees the new snapshot.

  assign rd_lines_o = snapshot_i ? rd_live_q : rd_snap_q;
  assign wr_lines_o = snapshot_i ? wr_live_q : wr_snap_q;
  assign hist_o     = snapshot_i ? hist_live_q[bin_i] : hist_snap_q[bin_i];

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_hist_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (hist_live_q[0] == '1 && !clear_i) |=> hist_live_q[0] == '1);
  a_lines_saturate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (rd_live_q == '1 && !clear_i) |=> rd_live_q == '1);
`endif

endmodule
