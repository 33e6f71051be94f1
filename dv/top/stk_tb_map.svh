// ============================================================================
// stk_tb_map.svh
// Reference address map and tenant windows
// ============================================================================

typedef struct {
  bit          in_window;
  int unsigned tenant;
  int unsigned channel;
  int unsigned bank_group;
  int unsigned bank;
  int unsigned row;
  int unsigned column;
  int unsigned row_offset;
} stk_tb_phys_t;

// PHY storage key of a line within its channel
function automatic int unsigned stk_tb_key(int unsigned bank_group, int unsigned bank,
                                           int unsigned row, int unsigned column);
  return (bank_group << 21) | (bank << 19) | (row << 4) | column;
endfunction

class stk_tb_map;
  stk_tb_setup setup;

  function new(stk_tb_setup setup);
    this.setup = setup;
  endfunction

  function int unsigned tenant_of(int unsigned port, bit [7:0] user);
    if (setup.port_from_user[port]) return user[2:0];
    return setup.port_tenant[port];
  endfunction

  // ---- Forward map -----------------------------------------------------------

  function stk_tb_phys_t decode_line(int unsigned tenant, longint unsigned line);
    stk_tb_phys_t           phys;
    stk_tb_tenant           window;
    longint unsigned        offset;
    bit              [15:0] consumed;
    bit              [24:0] row_offset;
    int unsigned            index;
    bit              [ 3:0] bank_id;

    window = setup.tenant[tenant];
    phys = '{default: 0};
    phys.tenant = tenant;
    phys.in_window = window.enable && ((line >> window.log2) == (window.base_line >> window.log2));
    if (!phys.in_window) return phys;
    offset   = line & ((longint'(1) << window.log2) - 1);

    consumed = '0;
    for (int k = 0; k < COL_W; k++) begin
      phys.column[k] = offset[setup.col_sel[k]];
      consumed[setup.col_sel[k]] = 1;
    end
    for (int k = 0; k < CH_W; k++) begin
      if (window.channel_mask[k]) begin
        phys.channel[k] = window.channel_value[k];
      end else begin
        phys.channel[k] = offset[setup.channel_sel[k]];
        consumed[setup.channel_sel[k]] = 1;
      end
    end
    for (int k = 0; k < 4; k++) begin
      int unsigned select;
      select = (k < 2) ? setup.bank_sel[k] : setup.bank_group_sel[k-2];
      if (window.bank_mask[k]) begin
        bank_id[k] = window.bank_value[k];
      end else begin
        bank_id[k] = offset[select];
        consumed[select] = 1;
      end
    end

    row_offset = '0;
    index = 0;
    for (int i = 0; i < 16; i++) begin
      if (!consumed[i]) begin
        row_offset[index] = offset[i];
        index++;
      end
    end
    for (int i = 16; i < 25; i++) begin
      row_offset[index] = offset[i];
      index++;
    end

    if (setup.xor_en) begin
      for (int k = 0; k < 2; k++) begin
        if (!window.bank_mask[2+k]) bank_id[2+k] = bank_id[2+k] ^ row_offset[2+k];
        if (!window.bank_mask[k]) bank_id[k] = bank_id[k] ^ row_offset[k];
      end
    end

    phys.bank       = bank_id[1:0];
    phys.bank_group = bank_id[3:2];
    phys.row_offset = row_offset;
    phys.row        = (window.row_base + row_offset) & ((1 << ROW_W) - 1);
    return phys;
  endfunction

  function stk_tb_phys_t decode(int unsigned port, bit [7:0] user, longint unsigned address);
    return decode_line(tenant_of(port, user), address >> 6);
  endfunction

  // ---- Inverse map -----------------------------------------------------------
  // Builds the line of a tenant that lands on the given cell, row offset and
  // column, and checks it by the forward map. Returns 0 when no such line
  // exists in the window.

  function bit encode_line(int unsigned tenant, int unsigned channel, int unsigned bank_group,
                           int unsigned bank, int unsigned row_offset, int unsigned column,
                           output longint unsigned line);
    stk_tb_tenant           window;
    longint unsigned        offset;
    bit              [15:0] consumed;
    int unsigned            index;
    bit              [ 3:0] bank_id;
    bit              [24:0] row_bits;
    stk_tb_phys_t           check;

    window = setup.tenant[tenant];
    line = 0;
    offset = 0;
    consumed = '0;
    bank_id = {2'(bank_group), 2'(bank)};
    row_bits = 25'(row_offset);

    for (int k = 0; k < COL_W; k++) begin
      offset[setup.col_sel[k]]   = column[k];
      consumed[setup.col_sel[k]] = 1;
    end
    for (int k = 0; k < CH_W; k++) begin
      if (!window.channel_mask[k]) begin
        offset[setup.channel_sel[k]]   = channel[k];
        consumed[setup.channel_sel[k]] = 1;
      end
    end
    for (int k = 0; k < 4; k++) begin
      int unsigned select;
      bit value;
      select = (k < 2) ? setup.bank_sel[k] : setup.bank_group_sel[k-2];
      if (!window.bank_mask[k]) begin
        value = bank_id[k];
        if (setup.xor_en) value = value ^ row_bits[k];
        offset[select]   = value;
        consumed[select] = 1;
      end
    end
    index = 0;
    for (int i = 0; i < 16; i++) begin
      if (!consumed[i]) begin
        offset[i] = row_bits[index];
        index++;
      end
    end
    for (int i = 16; i < 25; i++) begin
      offset[i] = row_bits[index];
      index++;
    end
    if ((offset >> window.log2) != 0) return 0;
    line  = window.base_line + offset;
    check = decode_line(tenant, line);
    return check.in_window && check.channel == channel && check.bank_group == bank_group &&
        check.bank == bank && check.row_offset == row_offset && check.column == column;
  endfunction

  // Rows a tenant covers in each of its cells
  function int unsigned rows_of(int unsigned tenant);
    stk_tb_tenant window;
    int unsigned  free_bits;
    window = setup.tenant[tenant];
    free_bits = 4;
    for (int k = 0; k < CH_W; k++) if (!window.channel_mask[k]) free_bits++;
    for (int k = 0; k < 4; k++) if (!window.bank_mask[k]) free_bits++;
    if (window.log2 <= free_bits) return 1;
    return 1 << (window.log2 - free_bits);
  endfunction
endclass
