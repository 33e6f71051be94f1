// ============================================================================
// tb_port_nat_pkg.sv
// Native port testbench types, map model and data patterns
// ============================================================================

package tb_port_nat_pkg;

  import stk_pkg::*;

  localparam int unsigned CHANNELS = 4;
  localparam int unsigned TENANTS = 8;
  localparam int unsigned PORT_INDEX = 5;
  localparam int unsigned RD_CREDITS = 128;
  localparam int unsigned WR_CREDITS = 64;
  localparam int unsigned WIN_LOG2 = 12;
  localparam int unsigned RSP_CREDIT_MAX = 255;

  // ---- Expected request at the tenant queue ----------------------------------

  typedef struct {
    int unsigned    serial;
    bit             write;
    bit [7:0]       tag;
    stk_tenant_t    tenant;
    stk_phys_addr_t phys;
    stk_data_t      data;
    stk_strb_t      strb;
  } expect_push_t;

  // ---- Request outstanding at the fabric -------------------------------------

  typedef struct {
    int unsigned     serial;
    stk_tenant_t     tenant;
    longint unsigned sent;
    stk_nat_status_e status;
    bit              check_data;
    stk_data_t       data;
    bit              in_queue;
    bit              admitted;
  } outstanding_t;

  // ---- Line returned by the channel model ------------------------------------

  typedef struct {
    longint unsigned       due;
    logic [RSP_SLOT_W-1:0] slot;
    stk_resp_e             resp;
    stk_data_t             data;
  } channel_return_t;

  // ---- Map model -------------------------------------------------------------
  // Reset selects, no XOR, no confinement. Tenant t owns a window of 2^12
  // lines at line (t + 1) * 2^16 and rows 4t to 4t + 3.

  function automatic stk_line_addr_t window_base(input int unsigned tenant);
    return stk_line_addr_t'(tenant) + 34'd1 << 16;
  endfunction

  function automatic logic [ROW_W-1:0] row_base(input int unsigned tenant);
    return ROW_W'(tenant * 4);
  endfunction

  function automatic bit in_window(input int unsigned tenant, input stk_line_addr_t line);
    return (line >> WIN_LOG2) == (window_base(tenant) >> WIN_LOG2);
  endfunction

  function automatic stk_phys_addr_t map_line(input int unsigned tenant, input stk_line_addr_t line);
    stk_phys_addr_t  phys;
    logic     [11:0] offset;
    offset          = line[11:0];
    phys.column     = offset[3:0];
    phys.channel    = offset[5:4];
    phys.bank_group = offset[7:6];
    phys.bank       = offset[9:8];
    phys.row        = row_base(tenant) + ROW_W'(offset[11:10]);
    return phys;
  endfunction

  function automatic longint unsigned phys_key(input stk_phys_addr_t phys);
    return longint'(phys);
  endfunction

  // Lines that the channel model answers as poisoned
  function automatic bit bad_line(input stk_phys_addr_t phys);
    return phys.column == 4'd7 && phys.bank == 2'd2;
  endfunction

  function automatic stk_data_t initial_data(input longint unsigned key);
    stk_data_t data;
    for (int unsigned i = 0; i < DATA_W / 32; i++) begin
      data[32*i+:32] = 32'(key * 64'd2654435761) ^ (32'h5A00_0000 + i);
    end
    return data;
  endfunction

  function automatic stk_data_t merge(input stk_data_t old, input stk_data_t data,
                                      input stk_strb_t strb);
    stk_data_t result;
    result = old;
    for (int unsigned b = 0; b < STRB_W; b++) begin
      if (strb[b]) begin
        result[8*b+:8] = data[8*b+:8];
      end
    end
    return result;
  endfunction

endpackage
