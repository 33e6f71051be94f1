// ============================================================================
// stk_regs_map.sv
// Address map, tenant window and port registers
// ============================================================================

module stk_regs_map #(
    parameter stk_pkg::stk_cfg_t CFG = stk_pkg::STK_CFG_AXI
) (
    input logic clk_i,
    input logic rst_ni,
    input logic write_i,
    input logic [stk_regs_pkg::REG_OFFSET_W-1:2] addr_i,
    input logic [stk_pkg::APB_DATA_W-1:0] wdata_i,
    output logic value_ok_o,
    output logic [stk_pkg::APB_DATA_W-1:0] rdata_o,
    output stk_pkg::stk_map_cfg_t map_cfg_o,
    output stk_pkg::stk_tenant_cfg_t tenant_cfg_o[stk_pkg::NUM_TENANTS],
    output stk_pkg::stk_port_cfg_t port_cfg_o[CFG.num_ports]
);

  import stk_pkg::*;
  import stk_regs_pkg::*;

  localparam int unsigned NUM_PORTS = CFG.num_ports;

  // ---- Decode ----------------------------------------------------------------

  logic [  REG_PAGE_W-1:0] page;
  logic [  REG_WORD_W-1:0] word;
  logic [    TENANT_W-1:0] tenant;
  logic [TENANT_REG_W-1:0] tenant_reg;

  assign page       = addr_i[8+:REG_PAGE_W];
  assign word       = addr_i[2+:REG_WORD_W];
  assign tenant     = addr_i[5+:TENANT_W];
  assign tenant_reg = addr_i[2+:TENANT_REG_W];

  logic map_write;
  logic tenant_write;
  logic port_write;

  assign map_write    = write_i && (page == PAGE_MAP);
  assign tenant_write = write_i && (page == PAGE_TENANT);
  assign port_write   = write_i && (page == PAGE_PORT);

  // ---- Map selects -----------------------------------------------------------

  stk_map_cfg_t map_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_cfg_q <= MAP_CFG_RESET;
    end else if (map_write) begin
      case (word)
        WORD_MAP_COLUMN:     map_cfg_q.col_sel <= wdata_i[COL_W*MAP_SEL_W-1:0];
        WORD_MAP_CHANNEL:    map_cfg_q.channel_sel <= wdata_i[CH_W*MAP_SEL_W-1:0];
        WORD_MAP_BANK_GROUP: map_cfg_q.bank_group_sel <= wdata_i[BG_W*MAP_SEL_W-1:0];
        WORD_MAP_BANK:       map_cfg_q.bank_sel <= wdata_i[BA_W*MAP_SEL_W-1:0];
        WORD_MAP_CTRL:       map_cfg_q.xor_en <= wdata_i[0];
        default:             ;
      endcase
    end
  end

  assign map_cfg_o = map_cfg_q;

  // ---- Tenant windows --------------------------------------------------------

  stk_tenant_cfg_t tenant_cfg_q[NUM_TENANTS];

  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tenant_cfg_q[t] <= '0;
      end else if (tenant_write && (32'(tenant) == t)) begin
        case (tenant_reg)
          TREG_WIN_BASE_LO: begin
            tenant_cfg_q[t].win_base[WIN_BASE_LO_LINE_W-1:0] <= wdata_i[31:LINE_OFFSET_W];
          end
          TREG_WIN_BASE_HI: begin
            tenant_cfg_q[t].win_base[LINE_ADDR_W-1:WIN_BASE_LO_LINE_W] <=
                wdata_i[LINE_ADDR_W-WIN_BASE_LO_LINE_W-1:0];
          end
          TREG_WIN_SIZE: begin
            tenant_cfg_q[t].win_log2 <= WIN_LOG2_W'(wdata_i[WIN_SIZE_W-1:0]);
          end
          TREG_CONFINE: begin
            tenant_cfg_q[t].channel_mask  <= wdata_i[0+:CH_W];
            tenant_cfg_q[t].channel_value <= wdata_i[4+:CH_W];
            tenant_cfg_q[t].bank_mask     <= wdata_i[8+:BANK_ID_W];
            tenant_cfg_q[t].bank_value    <= wdata_i[12+:BANK_ID_W];
          end
          TREG_ROW_BASE: begin
            tenant_cfg_q[t].row_base <= wdata_i[ROW_W-1:0];
          end
          TREG_WIN_CTRL: begin
            tenant_cfg_q[t].enable <= wdata_i[0];
          end
          default: ;
        endcase
      end
    end

    assign tenant_cfg_o[t] = tenant_cfg_q[t];
  end

  // ---- Ports -----------------------------------------------------------------

  stk_port_cfg_t port_cfg_q[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_cfg_q[p] <= '0;
      end else if (port_write && (32'(word) == p)) begin
        port_cfg_q[p].tenant_id  <= wdata_i[TENANT_W-1:0];
        port_cfg_q[p].tenant_src <= stk_tenant_src_e'(wdata_i[8]);
      end
    end

    assign port_cfg_o[p] = port_cfg_q[p];
  end

  // ---- Window alignment ------------------------------------------------------
  // Each half of the base and the size are checked against the other
  // register's current value.

  function automatic logic window_aligned(input stk_line_addr_t base,
                                          input logic [WIN_SIZE_W-1:0] log2);
    stk_line_addr_t low_mask;
    low_mask = ~({LINE_ADDR_W{1'b1}} << log2);
    return (base & low_mask) == '0;
  endfunction

  stk_tenant_cfg_t                  selected;
  stk_line_addr_t                   base_lo_written;
  stk_line_addr_t                   base_hi_written;
  logic            [WIN_SIZE_W-1:0] size_written;
  logic                             tenant_ok;

  assign selected = tenant_cfg_q[tenant];
  assign size_written = wdata_i[WIN_SIZE_W-1:0];
  assign base_lo_written = {
    selected.win_base[LINE_ADDR_W-1:WIN_BASE_LO_LINE_W], wdata_i[31:LINE_OFFSET_W]
  };
  assign base_hi_written = {
    wdata_i[LINE_ADDR_W-WIN_BASE_LO_LINE_W-1:0], selected.win_base[WIN_BASE_LO_LINE_W-1:0]
  };

  always_comb begin
    case (tenant_reg)
      TREG_WIN_BASE_LO: begin
        tenant_ok = window_aligned(base_lo_written, selected.win_log2[WIN_SIZE_W-1:0]);
      end
      TREG_WIN_BASE_HI: begin
        tenant_ok = window_aligned(base_hi_written, selected.win_log2[WIN_SIZE_W-1:0]);
      end
      TREG_WIN_SIZE: begin
        tenant_ok = (32'(size_written) <= WIN_LOG2_MAX) &&
            window_aligned(selected.win_base, size_written);
      end
      default: tenant_ok = 1'b1;
    endcase
  end

  assign value_ok_o = (page != PAGE_TENANT) || tenant_ok;

  // ---- Read data -------------------------------------------------------------

  logic [APB_DATA_W-1:0] map_rdata;
  logic [APB_DATA_W-1:0] tenant_rdata;
  logic [APB_DATA_W-1:0] port_rdata;

  always_comb begin
    case (word)
      WORD_MAP_COLUMN:     map_rdata = APB_DATA_W'(map_cfg_q.col_sel);
      WORD_MAP_CHANNEL:    map_rdata = APB_DATA_W'(map_cfg_q.channel_sel);
      WORD_MAP_BANK_GROUP: map_rdata = APB_DATA_W'(map_cfg_q.bank_group_sel);
      WORD_MAP_BANK:       map_rdata = APB_DATA_W'(map_cfg_q.bank_sel);
      WORD_MAP_CTRL:       map_rdata = APB_DATA_W'(map_cfg_q.xor_en);
      default:             map_rdata = '0;
    endcase
  end

  always_comb begin
    tenant_rdata = '0;
    case (tenant_reg)
      TREG_WIN_BASE_LO: begin
        tenant_rdata[31:LINE_OFFSET_W] = selected.win_base[WIN_BASE_LO_LINE_W-1:0];
      end
      TREG_WIN_BASE_HI: begin
        tenant_rdata[LINE_ADDR_W-WIN_BASE_LO_LINE_W-1:0] =
            selected.win_base[LINE_ADDR_W-1:WIN_BASE_LO_LINE_W];
      end
      TREG_WIN_SIZE: tenant_rdata[WIN_LOG2_W-1:0] = selected.win_log2;
      TREG_CONFINE: begin
        tenant_rdata[0+:CH_W]       = selected.channel_mask;
        tenant_rdata[4+:CH_W]       = selected.channel_value;
        tenant_rdata[8+:BANK_ID_W]  = selected.bank_mask;
        tenant_rdata[12+:BANK_ID_W] = selected.bank_value;
      end
      TREG_ROW_BASE: tenant_rdata[ROW_W-1:0] = selected.row_base;
      TREG_WIN_CTRL: tenant_rdata[0] = selected.enable;
      default:       ;
    endcase
  end

  always_comb begin
    port_rdata = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (32'(word) == p) begin
        port_rdata[TENANT_W-1:0] = port_cfg_q[p].tenant_id;
        port_rdata[8]            = port_cfg_q[p].tenant_src;
      end
    end
  end

  always_comb begin
    case (page)
      PAGE_MAP:    rdata_o = map_rdata;
      PAGE_TENANT: rdata_o = tenant_rdata;
      PAGE_PORT:   rdata_o = port_rdata;
      default:     rdata_o = '0;
    endcase
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_tenant_check
    a_window_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni) window_aligned(
        tenant_cfg_q[t].win_base, tenant_cfg_q[t].win_log2[WIN_SIZE_W-1:0]
    ));
    a_window_size :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(tenant_cfg_q[t].win_log2) <= WIN_LOG2_MAX);
  end

  a_write_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> value_ok_o);
`endif

endmodule
