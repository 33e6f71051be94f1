// ============================================================================
// stk_pnr_pkg.sv
// Reduced configuration for layout of large units
// ============================================================================

package stk_pnr_pkg;

  // Queue and tracker depths reduced, every width as in STK_CFG_AXI
  localparam stk_pkg::stk_cfg_t STK_CFG_PNR = '{
      num_ports        : stk_pkg::STK_CFG_AXI.num_ports,
      num_channels     : stk_pkg::STK_CFG_AXI.num_channels,
      num_bank_groups  : stk_pkg::STK_CFG_AXI.num_bank_groups,
      banks_per_group  : stk_pkg::STK_CFG_AXI.banks_per_group,
      row_bits         : stk_pkg::STK_CFG_AXI.row_bits,
      col_bits         : stk_pkg::STK_CFG_AXI.col_bits,
      queue_depth      : 16,
      rd_outstanding   : 32,
      wr_outstanding   : 16,
      num_tenants      : stk_pkg::STK_CFG_AXI.num_tenants,
      id_width         : stk_pkg::STK_CFG_AXI.id_width,
      user_width       : stk_pkg::STK_CFG_AXI.user_width,
      addr_width       : stk_pkg::STK_CFG_AXI.addr_width,
      nat_tag_width    : stk_pkg::STK_CFG_AXI.nat_tag_width,
      chan_rsp_depth   : stk_pkg::STK_CFG_AXI.chan_rsp_depth,
      rmw_depth        : stk_pkg::STK_CFG_AXI.rmw_depth,
      init_table_depth : stk_pkg::STK_CFG_AXI.init_table_depth
  };

  // Trackers and response slots of one AXI port reduced to eight of each,
  // every width, channel and tenant as in STK_CFG_AXI
  localparam stk_pkg::stk_cfg_t STK_CFG_AXI_PORT_PNR = '{
      num_ports        : stk_pkg::STK_CFG_AXI.num_ports,
      num_channels     : stk_pkg::STK_CFG_AXI.num_channels,
      num_bank_groups  : stk_pkg::STK_CFG_AXI.num_bank_groups,
      banks_per_group  : stk_pkg::STK_CFG_AXI.banks_per_group,
      row_bits         : stk_pkg::STK_CFG_AXI.row_bits,
      col_bits         : stk_pkg::STK_CFG_AXI.col_bits,
      queue_depth      : stk_pkg::STK_CFG_AXI.queue_depth,
      rd_outstanding   : 8,
      wr_outstanding   : 8,
      num_tenants      : stk_pkg::STK_CFG_AXI.num_tenants,
      id_width         : stk_pkg::STK_CFG_AXI.id_width,
      user_width       : stk_pkg::STK_CFG_AXI.user_width,
      addr_width       : stk_pkg::STK_CFG_AXI.addr_width,
      nat_tag_width    : stk_pkg::STK_CFG_AXI.nat_tag_width,
      chan_rsp_depth   : stk_pkg::STK_CFG_AXI.chan_rsp_depth,
      rmw_depth        : stk_pkg::STK_CFG_AXI.rmw_depth,
      init_table_depth : stk_pkg::STK_CFG_AXI.init_table_depth
  };

  // Trackers and response slots of one native port reduced to eight of each,
  // every width, channel and tenant as in STK_CFG_NAT
  localparam stk_pkg::stk_cfg_t STK_CFG_NAT_PORT_PNR = '{
      num_ports        : stk_pkg::STK_CFG_NAT.num_ports,
      num_channels     : stk_pkg::STK_CFG_NAT.num_channels,
      num_bank_groups  : stk_pkg::STK_CFG_NAT.num_bank_groups,
      banks_per_group  : stk_pkg::STK_CFG_NAT.banks_per_group,
      row_bits         : stk_pkg::STK_CFG_NAT.row_bits,
      col_bits         : stk_pkg::STK_CFG_NAT.col_bits,
      queue_depth      : stk_pkg::STK_CFG_NAT.queue_depth,
      rd_outstanding   : 8,
      wr_outstanding   : 8,
      num_tenants      : stk_pkg::STK_CFG_NAT.num_tenants,
      id_width         : stk_pkg::STK_CFG_NAT.id_width,
      user_width       : stk_pkg::STK_CFG_NAT.user_width,
      addr_width       : stk_pkg::STK_CFG_NAT.addr_width,
      nat_tag_width    : stk_pkg::STK_CFG_NAT.nat_tag_width,
      chan_rsp_depth   : stk_pkg::STK_CFG_NAT.chan_rsp_depth,
      rmw_depth        : stk_pkg::STK_CFG_NAT.rmw_depth,
      init_table_depth : stk_pkg::STK_CFG_NAT.init_table_depth
  };

endpackage
