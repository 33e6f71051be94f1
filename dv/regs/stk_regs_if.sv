// ============================================================================
// stk_regs_if.sv
// Testbench interface around stk_regs, stk_axi sizes
// ============================================================================

interface stk_regs_if (
    input logic clk_i
);

  import stk_pkg::*;

  localparam int unsigned NUM_CH = STK_CFG_AXI.num_channels;
  localparam int unsigned NUM_PORTS = STK_CFG_AXI.num_ports;
  localparam int unsigned INIT_DEPTH = STK_CFG_AXI.init_table_depth;

  logic                         rst_ni;
  stk_apb_req_t                 apb_req;
  stk_apb_rsp_t                 apb_rsp;
  logic                         irq;
  stk_timing_t                  timing_shadow;
  logic                         timing_commit;
  logic            [NUM_CH-1:0] timing_pending;
  stk_chan_ctrl_t               chan_ctrl;
  logic                         init_start;
  stk_init_entry_t              init_table     [ INIT_DEPTH];
  logic            [       5:0] init_len;
  logic            [      31:0] train_timeout;
  logic                         init_busy;
  logic                         init_done;
  logic                         init_fail;
  stk_map_cfg_t                 map_cfg;
  stk_tenant_cfg_t              tenant_cfg     [NUM_TENANTS];
  stk_port_cfg_t                port_cfg       [  NUM_PORTS];
  logic                         map_conflict;
  logic                         idle;
  stk_qos_cfg_t                 qos_cfg;
  stk_lane_mask_t               erasure_mask   [     NUM_CH];
  logic            [NUM_CH-1:0] erasure_load;
  logic            [NUM_CH-1:0] erasure_busy;
  logic            [NUM_CH-1:0] erasure_full;
  stk_ecc_evt_t                 ecc_evt        [     NUM_CH];
  logic            [NUM_CH-1:0] phy_missing;
  logic            [NUM_CH-1:0] phy_spurious;

endinterface
