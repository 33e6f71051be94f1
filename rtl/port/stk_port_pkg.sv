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
  } stk_port_cmd_t;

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
