// ============================================================================
// stk_regs_if.sv
// Testbench interface around stk_regs
// ============================================================================

interface stk_regs_if (
    input logic clk_i
);

  import stk_pkg::*;

`ifdef TB_NAT
  localparam stk_cfg_t CFG = STK_CFG_NAT;
`else
  localparam stk_cfg_t CFG = STK_CFG_AXI;
`endif
  localparam int unsigned NUM_CH = CFG.num_channels;
  localparam int unsigned NUM_PORTS = CFG.num_ports;
  localparam int unsigned INIT_DEPTH = CFG.init_table_depth;

  logic                          rst_ni;
  stk_apb_req_t                  apb_req;
  stk_apb_rsp_t                  apb_rsp;
  logic                          irq;
  stk_timing_t                   timing_shadow;
  logic                          timing_commit;
  logic             [NUM_CH-1:0] timing_pending;
  stk_chan_ctrl_t                chan_ctrl;
  logic                          init_start;
  stk_init_entry_t               init_table       [ INIT_DEPTH];
  logic             [       5:0] init_len;
  logic             [      31:0] train_timeout;
  logic                          init_busy;
  logic                          init_done;
  logic                          init_fail;
  stk_map_cfg_t                  map_cfg;
  stk_tenant_cfg_t               tenant_cfg       [NUM_TENANTS];
  stk_port_cfg_t                 port_cfg         [  NUM_PORTS];
  logic                          map_conflict;
  logic                          idle;
  stk_qos_cfg_t                  qos_cfg;
  stk_lane_mask_t                erasure_mask     [     NUM_CH];
  logic             [NUM_CH-1:0] erasure_load;
  logic             [NUM_CH-1:0] erasure_busy;
  logic             [NUM_CH-1:0] erasure_full;
  stk_ecc_evt_t                  ecc_evt          [     NUM_CH];
  logic             [NUM_CH-1:0] phy_missing;
  logic             [NUM_CH-1:0] phy_spurious;
  stk_power_cfg_t                power_cfg;
  stk_power_state_e              power_state      [     NUM_CH];
  logic             [NUM_CH-1:0] ref_overrun;
  stk_scrub_cfg_t                scrub_cfg;
  logic             [NUM_CH-1:0] scrub_pass;
  stk_elog_entry_t               elog_head;
  logic             [       5:0] elog_count;
  logic             [      31:0] elog_drops;
  logic                          elog_overflow;
  logic                          elog_pop;
  logic                          elog_drops_clear;
  logic             [NUM_CH-1:0] record_complete;
  logic             [NUM_CH-1:0] record_overflow;
  stk_bw_evt_t                   bw_evt           [     NUM_CH];
  stk_lat_sample_t               lat_sample       [  NUM_PORTS];

endinterface
