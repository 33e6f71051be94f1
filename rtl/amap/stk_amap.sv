// ============================================================================
// stk_amap.sv
// Tenant window check and line address map
// ============================================================================

module stk_amap #(
    parameter stk_pkg::stk_cfg_t CFG = stk_pkg::STK_CFG_AXI,
    parameter type side_t = logic
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  stk_pkg::stk_line_addr_t  line_i,
    input  stk_pkg::stk_tenant_t     tenant_i,
    input  side_t                    side_i,
    input  stk_pkg::stk_map_cfg_t    map_cfg_i,
    input  stk_pkg::stk_tenant_cfg_t tenant_cfg_i[stk_pkg::NUM_TENANTS],
    output logic                     valid_o,
    output stk_pkg::stk_phys_addr_t  phys_o,
    output logic                     in_window_o,
    output side_t                    side_o
);

  import stk_pkg::*;
  import stk_amap_pkg::*;

  localparam int unsigned NUM_TEN = CFG.num_tenants;

  // ==========================================================================
  // Per-tenant map, precomputed from the registers
  // ==========================================================================
  // A register write takes effect one cycle late, which the MAP access rule
  // (writes only while idle) allows.

  typedef logic [ROW_W-1:0][SRC_W-1:0] row_src_t;

  typedef struct packed {
    logic                 enable;
    stk_line_addr_t       base;
    stk_line_addr_t       mask;
    logic [CH_W-1:0]      channel_mask;
    logic [CH_W-1:0]      channel_value;
    logic [BANK_ID_W-1:0] bank_mask;
    logic [BANK_ID_W-1:0] bank_value;
    logic [ROW_W-1:0]     row_base;
    row_src_t             row_src;
  } tenant_map_t;

  // Offset bits of the low field that a tenant leaves to its row offset
  // xor_en does not change which bits are consumed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MAP_FIELD_W-1:0] row_keep(input stk_map_cfg_t map,
                                                      input logic [CH_W-1:0] channel_mask,
                                                      input logic [BANK_ID_W-1:0] bank_mask);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [MAP_FIELD_W-1:0] used;
    used = '0;
    for (int unsigned k = 0; k < COL_W; k++) begin
      used[map.col_sel[k]] = 1'b1;
    end
    for (int unsigned k = 0; k < CH_W; k++) begin
      if (!channel_mask[k]) begin
        used[map.channel_sel[k]] = 1'b1;
      end
    end
    for (int unsigned k = 0; k < BG_W; k++) begin
      if (!bank_mask[BA_W+k]) begin
        used[map.bank_group_sel[k]] = 1'b1;
      end
    end
    for (int unsigned k = 0; k < BA_W; k++) begin
      if (!bank_mask[k]) begin
        used[map.bank_sel[k]] = 1'b1;
      end
    end
    return ~used;
  endfunction

  // Source bit of each row offset bit. The kept low bits come first in
  // ascending order, then offset[24:16] from the next position on.
  function automatic row_src_t row_sources(input logic [MAP_FIELD_W-1:0] keep);
    row_src_t             src;
    logic     [SRC_W-1:0] below[MAP_FIELD_W];
    logic     [SRC_W-1:0] kept;
    kept = '0;
    for (int unsigned i = 0; i < MAP_FIELD_W; i++) begin
      below[i] = kept;
      kept     = kept + SRC_W'(keep[i]);
    end
    for (int unsigned j = 0; j < ROW_W; j++) begin
      src[j] = SRC_W'(MAP_FIELD_W + j) - kept;
      for (int unsigned i = 0; i < MAP_FIELD_W; i++) begin
        if (keep[i] && below[i] == SRC_W'(j)) begin
          src[j] = SRC_W'(i);
        end
      end
    end
    return src;
  endfunction

  function automatic stk_line_addr_t low_mask(input logic [WIN_LOG2_W-1:0] log2);
    stk_line_addr_t mask;
    for (int unsigned i = 0; i < LINE_ADDR_W; i++) begin
      mask[i] = (i < 32'(log2));
    end
    return mask;
  endfunction

  tenant_map_t  tenant_map_q[NUM_TEN];
  tenant_map_t  tenant_map_d[NUM_TEN];
  stk_map_cfg_t map_q;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TEN; t++) begin
      tenant_map_d[t].enable = tenant_cfg_i[t].enable;
      tenant_map_d[t].base = tenant_cfg_i[t].win_base;
      tenant_map_d[t].mask = low_mask(tenant_cfg_i[t].win_log2);
      tenant_map_d[t].channel_mask = tenant_cfg_i[t].channel_mask;
      tenant_map_d[t].channel_value = tenant_cfg_i[t].channel_value;
      tenant_map_d[t].bank_mask = tenant_cfg_i[t].bank_mask;
      tenant_map_d[t].bank_value = tenant_cfg_i[t].bank_value;
      tenant_map_d[t].row_base = tenant_cfg_i[t].row_base;
      tenant_map_d[t].row_src =
          row_sources(row_keep(map_cfg_i, tenant_cfg_i[t].channel_mask, tenant_cfg_i[t].bank_mask));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned t = 0; t < NUM_TEN; t++) begin
        tenant_map_q[t] <= '0;
      end
      map_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NUM_TEN; t++) begin
        tenant_map_q[t] <= tenant_map_d[t];
      end
      map_q <= map_cfg_i;
    end
  end

  // ==========================================================================
  // Stage 1: window, field selects, row offset
  // ==========================================================================

  tenant_map_t                   tm;
  logic                          in_window;
  logic        [   SRC_SPAN-1:0] offset;
  logic        [MAP_FIELD_W-1:0] field;
  logic        [      ROW_W-1:0] row_offset;
  logic        [       CH_W-1:0] channel;
  logic        [       BG_W-1:0] bank_group;
  logic        [       BA_W-1:0] bank;
  logic        [      COL_W-1:0] column;

  assign tm        = tenant_map_q[tenant_i[stk_clog2(NUM_TEN)-1:0]];
  assign in_window = tm.enable && ((line_i & ~tm.mask) == tm.base);
  assign offset    = SRC_SPAN'(line_i[OFFSET_W-1:0] & tm.mask[OFFSET_W-1:0]);
  assign field     = offset[MAP_FIELD_W-1:0];

  always_comb begin
    for (int unsigned j = 0; j < ROW_W; j++) begin
      row_offset[j] = offset[tm.row_src[j]];
    end

    for (int unsigned k = 0; k < COL_W; k++) begin
      column[k] = field[map_q.col_sel[k]];
    end

    for (int unsigned k = 0; k < CH_W; k++) begin
      channel[k] = tm.channel_mask[k] ? tm.channel_value[k] : field[map_q.channel_sel[k]];
    end

    // Hashing only touches bits the tenant does not force
    for (int unsigned k = 0; k < BG_W; k++) begin
      if (tm.bank_mask[BA_W+k]) begin
        bank_group[k] = tm.bank_value[BA_W+k];
      end else begin
        bank_group[k] = field[map_q.bank_group_sel[k]] ^ (map_q.xor_en && row_offset[BA_W+k]);
      end
    end
    for (int unsigned k = 0; k < BA_W; k++) begin
      if (tm.bank_mask[k]) begin
        bank[k] = tm.bank_value[k];
      end else begin
        bank[k] = field[map_q.bank_sel[k]] ^ (map_q.xor_en && row_offset[k]);
      end
    end
  end

  logic              s1_valid_q;
  logic              s1_in_window_q;
  logic  [ CH_W-1:0] s1_channel_q;
  logic  [ BG_W-1:0] s1_bank_group_q;
  logic  [ BA_W-1:0] s1_bank_q;
  logic  [COL_W-1:0] s1_column_q;
  logic  [ROW_W-1:0] s1_row_offset_q;
  logic  [ROW_W-1:0] s1_row_base_q;
  side_t             s1_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_in_window_q  <= in_window;
      s1_channel_q    <= channel;
      s1_bank_group_q <= bank_group;
      s1_bank_q       <= bank;
      s1_column_q     <= column;
      s1_row_offset_q <= row_offset;
      s1_row_base_q   <= tm.row_base;
      s1_side_q       <= side_i;
    end
  end

  // ==========================================================================
  // Stage 2: physical row
  // ==========================================================================

  logic           s2_valid_q;
  logic           s2_in_window_q;
  stk_phys_addr_t s2_phys_q;
  side_t          s2_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_in_window_q       <= s1_in_window_q;
      s2_phys_q.channel    <= s1_channel_q;
      s2_phys_q.bank_group <= s1_bank_group_q;
      s2_phys_q.bank       <= s1_bank_q;
      s2_phys_q.column     <= s1_column_q;
      s2_phys_q.row        <= s1_row_base_q + s1_row_offset_q;
      s2_side_q            <= s1_side_q;
    end
  end

  assign valid_o     = s2_valid_q;
  assign phys_o      = s2_phys_q;
  assign in_window_o = s2_in_window_q;
  assign side_o      = s2_side_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial assert (AMAP_LATENCY == 2);
  initial assert (NUM_TEN <= NUM_TENANTS);

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##AMAP_LATENCY valid_o);
  a_no_spurious_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> $past(valid_i, AMAP_LATENCY));
  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(
      {in_window_o, phys_o}
  ));
  a_side_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> side_o === $past(
      side_i, AMAP_LATENCY
  ));
`endif

endmodule
