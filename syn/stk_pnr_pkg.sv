// ============================================================================
// stk_pnr_pkg.sv
// Reduced configuration for layout of large units
// ============================================================================

package stk_pnr_pkg;

  // A shipped configuration with its channels, queue and tracker depths replaced
  function automatic stk_pkg::stk_cfg_t reduced(input stk_pkg::stk_cfg_t base,
                                                 input int unsigned num_channels,
                                                 input int unsigned queue_depth,
                                                 input int unsigned rd_outstanding,
                                                 input int unsigned wr_outstanding);
    stk_pkg::stk_cfg_t cfg;
    cfg                = base;
    cfg.num_channels   = num_channels;
    cfg.queue_depth    = queue_depth;
    cfg.rd_outstanding = rd_outstanding;
    cfg.wr_outstanding = wr_outstanding;
    return cfg;
  endfunction

  // Queue and tracker depths reduced, every width as in STK_CFG_AXI
  localparam stk_pkg::stk_cfg_t STK_CFG_PNR =
      reduced(stk_pkg::STK_CFG_AXI, stk_pkg::STK_CFG_AXI.num_channels, 16, 32, 16);

  // One port with two channels and eight read and eight write trackers. Every
  // width and tenant is as shipped. Eight trackers keep the write and response
  // buffers on macros, and fewer would build them from flops.
  localparam stk_pkg::stk_cfg_t STK_CFG_AXI_PORT_PNR =
      reduced(stk_pkg::STK_CFG_AXI, 2, stk_pkg::STK_CFG_AXI.queue_depth, 8, 8);
  localparam stk_pkg::stk_cfg_t STK_CFG_NAT_PORT_PNR =
      reduced(stk_pkg::STK_CFG_NAT, 2, stk_pkg::STK_CFG_NAT.queue_depth, 8, 8);

  // One refresh-management channel, every other field as in STK_CFG_AXI
  localparam stk_pkg::stk_cfg_t STK_CFG_RFM_PNR =
      reduced(stk_pkg::STK_CFG_AXI, 1, stk_pkg::STK_CFG_AXI.queue_depth,
              stk_pkg::STK_CFG_AXI.rd_outstanding, stk_pkg::STK_CFG_AXI.wr_outstanding);

endpackage
