// ============================================================================
// stk_fv_pkg.sv
// Configurations of the formal harnesses
// ============================================================================

package stk_fv_pkg;

  import stk_pkg::*;

  // stk_axi sizes, with the fields a harness names by argument changed
  function automatic stk_cfg_t fv_cfg(int unsigned num_ports      = STK_CFG_AXI.num_ports,
                                      int unsigned num_channels   = STK_CFG_AXI.num_channels,
                                      int unsigned queue_depth    = STK_CFG_AXI.queue_depth,
                                      int unsigned rd_outstanding = STK_CFG_AXI.rd_outstanding,
                                      int unsigned wr_outstanding = STK_CFG_AXI.wr_outstanding,
                                      int unsigned chan_rsp_depth = STK_CFG_AXI.chan_rsp_depth,
                                      int unsigned rmw_depth      = STK_CFG_AXI.rmw_depth);
    stk_cfg_t cfg;
    cfg                = STK_CFG_AXI;
    cfg.num_ports      = num_ports;
    cfg.num_channels   = num_channels;
    cfg.queue_depth    = queue_depth;
    cfg.rd_outstanding = rd_outstanding;
    cfg.wr_outstanding = wr_outstanding;
    cfg.chan_rsp_depth = chan_rsp_depth;
    cfg.rmw_depth      = rmw_depth;
    return cfg;
  endfunction

  // stk_axi sizes with the bank and table sizes of a refresh-management harness
  function automatic stk_cfg_t fv_rfm_cfg(int unsigned num_bank_groups   = STK_CFG_AXI.num_bank_groups,
                                          int unsigned banks_per_group   = STK_CFG_AXI.banks_per_group,
                                          int unsigned rfm_track_entries = STK_CFG_AXI.rfm_track_entries);
    stk_cfg_t cfg;
    cfg                   = STK_CFG_AXI;
    cfg.num_bank_groups   = num_bank_groups;
    cfg.banks_per_group   = banks_per_group;
    cfg.rfm_track_entries = rfm_track_entries;
    cfg.rfm_en            = 1;
    return cfg;
  endfunction

endpackage
