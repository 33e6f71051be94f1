// ============================================================================
// stk_gate_pkg.sv
// Reduced stk_axi configuration for the gate-level top test
// ============================================================================

package stk_gate_pkg;

  // ---- Reduced configuration ---------------------------------------------------
  // Ports, channels, tenants, widths and bank geometry are those of
  // STK_CFG_AXI, because the top-level testbench is written for them. Only
  // the queue and buffer depths are smaller, so that the netlist fits
  // the Verilator build.

  localparam stk_pkg::stk_cfg_t STK_CFG_GATE = '{
      num_ports         : 4,
      num_channels      : 4,
      num_bank_groups   : 4,
      banks_per_group   : 4,
      row_bits          : 15,
      col_bits          : 4,
      queue_depth       : 16,
      rd_outstanding    : 16,
      wr_outstanding    : 16,
      num_tenants       : 8,
      id_width          : 8,
      user_width        : 8,
      addr_width        : 40,
      nat_tag_width     : 8,
      chan_rsp_depth    : 8,
      rmw_depth         : 4,
      init_table_depth  : 8,
      rfm_en            : 0,
      rfm_track_entries : 8
  };

endpackage
