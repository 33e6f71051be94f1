// ============================================================================
// stk_port_pkg.sv
// Host port internal types and widths
// ============================================================================

package stk_port_pkg;

  // Widths are sized for the largest shipped build
  localparam int unsigned BEATS_W = 9;  // beats of one burst, 1 to 256
  localparam int unsigned LINE_BEATS_W = 7;  // read beats of one line, 1 to 64
  localparam int unsigned MAX_SIZE = 6;  // AxSIZE of a full 512-bit beat
  localparam int unsigned TRK_W = 7;  // read or write tracker index

  // ---- Accepted burst --------------------------------------------------------

  typedef struct packed {
    logic [stk_pkg::ADDR_W-1:0] addr;
    logic [7:0]                 len;
    logic [2:0]                 size;
    logic [1:0]                 burst;
    stk_pkg::stk_tenant_t       tenant;
    logic [TRK_W-1:0]           tracker;
    logic [BEATS_W-1:0]         lines;
  } stk_port_cmd_t;

  // ---- Line requests of one burst --------------------------------------------
  // Used only to hold a burst back until its tenant has room. It matches the
  // splitter for every legal burst, and an illegal WRAP length may differ.

  function automatic logic [BEATS_W-1:0] burst_lines(
      input logic [stk_pkg::LINE_OFFSET_W-1:0] offset, input logic [7:0] len,
      input logic [2:0] size, input logic [1:0] burst, input logic write);
    logic [                       2:0] size_eff;
    logic [stk_pkg::LINE_OFFSET_W-1:0] start;
    logic [        BEATS_W+MAX_SIZE:0] bytes;
    logic [        BEATS_W+MAX_SIZE:0] reach;
    size_eff = (32'(size) > MAX_SIZE) ? 3'(MAX_SIZE) : size;
    start    = offset & ~stk_pkg::LINE_OFFSET_W'((1 << size_eff) - 1);
    bytes    = (BEATS_W + MAX_SIZE + 1)'(BEATS_W'(len) + 1'b1) << size_eff;
    if (burst == stk_pkg::AXI_BURST_FIXED) begin
      return write ? BEATS_W'(1) : BEATS_W'(len) + 1'b1;
    end
    if (burst == stk_pkg::AXI_BURST_WRAP) begin
      if (32'(bytes) <= (1 << stk_pkg::LINE_OFFSET_W)) begin
        return BEATS_W'(1);
      end
      return BEATS_W'(bytes >> stk_pkg::LINE_OFFSET_W) + BEATS_W'(start != '0);
    end
    reach = bytes + (BEATS_W + MAX_SIZE + 1)'(start) +
        (BEATS_W + MAX_SIZE + 1)'((1 << stk_pkg::LINE_OFFSET_W) - 1);
    return BEATS_W'(reach >> stk_pkg::LINE_OFFSET_W);
  endfunction

  // ---- Line request out of the splitter --------------------------------------

  typedef struct packed {
    stk_pkg::stk_line_addr_t line;
    stk_pkg::stk_tenant_t    tenant;
    logic [TRK_W-1:0]        tracker;
    logic [BEATS_W-1:0]      beats;
    logic                    first;
    logic                    last;
  } stk_port_line_t;

  // ---- Write line waiting for its data ---------------------------------------

  typedef struct packed {
    logic [stk_pkg::WBUF_IDX_W-1:0] index;
    stk_pkg::stk_line_addr_t        line;
    stk_pkg::stk_tenant_t           tenant;
    logic [TRK_W-1:0]               tracker;
    logic [BEATS_W-1:0]             beats;
    logic                           last;
  } stk_port_wdesc_t;

  // ---- Write line with complete data -----------------------------------------

  typedef struct packed {
    logic [stk_pkg::WBUF_IDX_W-1:0] index;
    stk_pkg::stk_line_addr_t        line;
    stk_pkg::stk_tenant_t           tenant;
    logic [TRK_W-1:0]               tracker;
    logic                           partial;
  } stk_port_wdone_t;

endpackage
