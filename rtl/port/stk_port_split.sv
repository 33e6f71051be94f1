// ============================================================================
// stk_port_split.sv
// AXI burst to line request splitter
// ============================================================================

module stk_port_split #(
    parameter bit WRITE = 1'b0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         cmd_valid_i,
    output logic                         cmd_ready_o,
    input  stk_port_pkg::stk_port_cmd_t  cmd_i,
    output logic                         line_valid_o,
    input  logic                         line_ready_i,
    output stk_port_pkg::stk_port_line_t line_o
);

  import stk_pkg::*;
  import stk_port_pkg::*;

  localparam int unsigned OFF_W = LINE_OFFSET_W;
  localparam int unsigned SPAN_W = OFF_W + 1;
  localparam int unsigned WRAP_W = 4;  // a WRAP burst covers at most 16 lines
  localparam int unsigned REGION_W = BEATS_W + MAX_SIZE;

  // ---- Burst state -----------------------------------------------------------

  logic                      busy_q;
  logic        [ ADDR_W-1:0] addr_q;
  logic        [BEATS_W-1:0] beats_left_q;
  logic        [        2:0] size_q;
  logic        [        1:0] burst_q;
  logic                      wrap_in_line_q;
  logic        [ WRAP_W-1:0] wrap_mask_q;
  stk_tenant_t               tenant_q;
  logic        [  TRK_W-1:0] tracker_q;
  logic                      first_q;

  // ---- Beats in the current line ---------------------------------------------

  logic        [  OFF_W-1:0] size_mask;
  logic        [  OFF_W-1:0] start;
  logic        [ SPAN_W-1:0] span;
  logic        [ SPAN_W-1:0] line_beats;
  logic        [BEATS_W-1:0] beats_now;
  logic                      last_now;
  logic                      fire;

  assign size_mask  = OFF_W'((1 << size_q) - 1);
  assign start      = addr_q[OFF_W-1:0] & ~size_mask;
  assign span       = SPAN_W'(1 << OFF_W) - SPAN_W'(start);
  assign line_beats = span >> size_q;

  always_comb begin
    if (burst_q == AXI_BURST_FIXED) begin
      // Reads repeat the line per beat, writes merge every beat into it
      beats_now = WRITE ? beats_left_q : BEATS_W'(1);
    end else if (burst_q == AXI_BURST_WRAP && wrap_in_line_q) begin
      beats_now = beats_left_q;
    end else if (beats_left_q < BEATS_W'(line_beats)) begin
      beats_now = beats_left_q;
    end else begin
      beats_now = BEATS_W'(line_beats);
    end
  end

  assign last_now = (beats_now == beats_left_q);
  assign fire     = line_valid_o && line_ready_i;

  // ---- Next line -------------------------------------------------------------

  stk_line_addr_t line_now;
  stk_line_addr_t line_inc;
  stk_line_addr_t line_next;
  stk_line_addr_t wrap_mask_line;

  assign line_now       = addr_q[ADDR_W-1:OFF_W];
  assign line_inc       = line_now + 1'b1;
  assign wrap_mask_line = LINE_ADDR_W'(wrap_mask_q);

  always_comb begin
    unique case (burst_q)
      AXI_BURST_FIXED: line_next = line_now;
      AXI_BURST_WRAP:  line_next = (line_now & ~wrap_mask_line) | (line_inc & wrap_mask_line);
      default:         line_next = line_inc;
    endcase
  end

  // ---- Load ------------------------------------------------------------------

  logic [         2:0] cmd_size;
  logic [REGION_W-1:0] region_bytes;
  logic [REGION_W-1:0] region_lines;

  assign cmd_size     = (32'(cmd_i.size) > MAX_SIZE) ? 3'(MAX_SIZE) : cmd_i.size;
  assign region_bytes = REGION_W'((BEATS_W'(cmd_i.len) + 1'b1)) << cmd_size;
  assign region_lines = region_bytes >> OFF_W;

  assign cmd_ready_o  = !busy_q || (fire && last_now);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      first_q <= 1'b0;
    end else begin
      if (cmd_valid_i && cmd_ready_o) begin
        busy_q  <= 1'b1;
        first_q <= 1'b1;
      end else if (fire) begin
        busy_q  <= !last_now;
        first_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_ready_o) begin
      addr_q         <= cmd_i.addr;
      beats_left_q   <= BEATS_W'(cmd_i.len) + 1'b1;
      size_q         <= cmd_size;
      burst_q        <= cmd_i.burst;
      wrap_in_line_q <= (region_bytes <= REGION_W'(1 << OFF_W));
      wrap_mask_q    <= WRAP_W'(region_lines - 1'b1);
      tenant_q       <= cmd_i.tenant;
      tracker_q      <= cmd_i.tracker;
    end else if (fire) begin
      addr_q       <= {line_next, OFF_W'(0)};
      beats_left_q <= beats_left_q - beats_now;
    end
  end

  // ---- Output ----------------------------------------------------------------

  assign line_valid_o   = busy_q;
  assign line_o.line    = line_now;
  assign line_o.tenant  = tenant_q;
  assign line_o.tracker = tracker_q;
  assign line_o.beats   = beats_now;
  assign line_o.first   = first_q;
  assign line_o.last    = last_now;

  // The line count serves the tenant room check in front of the splitter
  logic unused_cmd_lines;
  assign unused_cmd_lines = ^cmd_i.lines;

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_line_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_valid_o && !line_ready_i |=> line_valid_o && $stable(
      line_o
  ));
  a_beats_positive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_valid_o |-> (beats_now != '0) && (beats_now <= beats_left_q));
  a_read_line_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   line_valid_o && !WRITE |-> 32'(beats_now) <= (1 << MAX_SIZE));
`endif

endmodule
