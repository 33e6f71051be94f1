// ============================================================================
// stk_chan_fv_pkg.sv
// Configuration of the response buffer and crossbar harnesses
// ============================================================================

package stk_chan_fv_pkg;

  // stk_axi sizes with the harness's ports, channels and buffer depth, and a
  // small queue and old-data buffer
  function automatic stk_pkg::stk_cfg_t rsp_fv_cfg(int unsigned num_ports, int unsigned num_channels,
                                                   int unsigned depth);
    stk_pkg::stk_cfg_t cfg;
    cfg                = stk_pkg::STK_CFG_AXI;
    cfg.num_ports      = num_ports;
    cfg.num_channels   = num_channels;
    cfg.queue_depth    = 4;
    cfg.chan_rsp_depth = depth;
    cfg.rmw_depth      = 2;
    return cfg;
  endfunction

endpackage
