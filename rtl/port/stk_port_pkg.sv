// ============================================================================
// stk_port_pkg.sv
// Host port internal types and widths
// ============================================================================

package stk_port_pkg;

  // Widths are sized for the largest shipped build
  localparam int unsigned BEATS_W = 9;  // beats of one burst, 1 to 256
  // The native port reads this package but never splits bursts into lines
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned LINE_BEATS_W = 7;  // read beats of one line, 1 to 64
  /* verilator lint_on UNUSEDPARAM */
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

  // ---- Accepted burst of an AR or AW ------------------------------------------

  function automatic stk_port_cmd_t burst_cmd(
      input logic [stk_pkg::ADDR_W-1:0] addr, input logic [7:0] len, input logic [2:0] size,
      input logic [1:0] burst, input stk_pkg::stk_tenant_t tenant, input logic [TRK_W-1:0] tracker,
      input logic write);
    stk_port_cmd_t cmd;
    cmd.addr    = addr;
    cmd.len     = len;
    cmd.size    = size;
    cmd.burst   = burst;
    cmd.tenant  = tenant;
    cmd.tracker = tracker;
    cmd.lines   = burst_lines(addr[stk_pkg::LINE_OFFSET_W-1:0], len, size, burst, write);
    return cmd;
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

  // ---- Map payload of an AXI line --------------------------------------------

  typedef struct packed {
    logic                           write;
    logic                           partial;
    stk_pkg::stk_tenant_t           tenant;
    logic [stk_pkg::RSP_SLOT_W-1:0] index;
    logic [TRK_W-1:0]               tracker;
  } stk_port_side_t;

  // ---- Tenant of a request ---------------------------------------------------

  function automatic stk_pkg::stk_tenant_t request_tenant(input stk_pkg::stk_port_cfg_t cfg,
                                                          input stk_pkg::stk_tenant_t field);
    return (cfg.tenant_src == stk_pkg::TENANT_FROM_USER) ? field : cfg.tenant_id;
  endfunction

  // ---- Stamp turns -----------------------------------------------------------
  // Turns of a cycle stamp counted since a request was stamped, saturating

  localparam int unsigned TURNS_W = 2;

  function automatic logic [TURNS_W-1:0] turns_add(input logic [TURNS_W-1:0] turns,
                                                   input logic turn);
    return (turn && turns != '1) ? turns + 1'b1 : turns;
  endfunction

endpackage
