// ============================================================================
// stk_axi_gate.sv
// stk_axi ports around the packed-port netlist
// ============================================================================

// Takes the place of rtl/top/stk_axi.sv in the gate-level top test. CFG is
// accepted and ignored, because stk_gate_axi is built for STK_CFG_GATE.
module stk_axi #(
    parameter  stk_pkg::stk_cfg_t CFG          = stk_pkg::STK_CFG_AXI,
    parameter  type               axi_req_t    = stk_pkg::stk_axi_req_t,
    parameter  type               axi_rsp_t    = stk_pkg::stk_axi_rsp_t,
    parameter  type               req_t        = stk_pkg::stk_chan_req_t,
    parameter  type               wdata_t      = stk_pkg::stk_wdata_t,
    parameter  type               rsp_t        = stk_pkg::stk_line_rsp_t,
    parameter  type               tag_t        = stk_pkg::stk_rd_tag_t,
    localparam int unsigned       NUM_PORTS    = CFG.num_ports,
    localparam int unsigned       NUM_CHANNELS = CFG.num_channels
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  axi_req_t                axi_req_i       [   NUM_PORTS],
    output axi_rsp_t                axi_rsp_o       [   NUM_PORTS],
    input  stk_pkg::stk_apb_req_t   apb_req_i,
    output stk_pkg::stk_apb_rsp_t   apb_rsp_o,
    output logic                    irq_o,
    output stk_pkg::stk_phy_cmd_t   phy_cmd_o       [NUM_CHANNELS],
    output stk_pkg::stk_phy_wdata_t phy_wdata_o     [NUM_CHANNELS],
    input  stk_pkg::stk_phy_rdata_t phy_rdata_i     [NUM_CHANNELS],
    output logic                    phy_init_req_o,
    input  logic                    phy_init_done_i,
    input  logic                    phy_init_error_i
);

  import stk_pkg::*;

  // ---- Packed ports ----------------------------------------------------------------

  stk_axi_req_t   [   NUM_PORTS-1:0] axi_req;
  stk_axi_rsp_t   [   NUM_PORTS-1:0] axi_rsp;
  stk_phy_cmd_t   [NUM_CHANNELS-1:0] phy_cmd;
  stk_phy_wdata_t [NUM_CHANNELS-1:0] phy_wdata;
  stk_phy_rdata_t [NUM_CHANNELS-1:0] phy_rdata;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign axi_req[p]   = axi_req_i[p];
    assign axi_rsp_o[p] = axi_rsp[p];
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    assign phy_cmd_o[c]   = phy_cmd[c];
    assign phy_wdata_o[c] = phy_wdata[c];
    assign phy_rdata[c]   = phy_rdata_i[c];
  end

  // ---- Netlist -----------------------------------------------------------------------

  stk_gate_axi u_gate (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .axi_req_i       (axi_req),
      .axi_rsp_o       (axi_rsp),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .irq_o           (irq_o),
      .phy_cmd_o       (phy_cmd),
      .phy_wdata_o     (phy_wdata),
      .phy_rdata_i     (phy_rdata),
      .phy_init_req_o  (phy_init_req_o),
      .phy_init_done_i (phy_init_done_i),
      .phy_init_error_i(phy_init_error_i)
  );

  // ---- Row-lane probe ----------------------------------------------------------------
  // The testbench reads the scheduler's row command, held ACT and entry state,
  // and the admission requests, by hierarchical name for the lane breakdown
  // of random_util. The netlist has no such names, so the probe reads an idle
  // lane and an empty queue here. No check of smoke or random uses it.

  localparam int unsigned DEPTH = CFG.queue_depth;

  if (1) begin : u_core
    for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
      if (1) begin : u_qos
        logic [NUM_TENANTS-1:0] req_valid_i[NUM_PORTS];
        always_comb begin
          foreach (req_valid_i[p]) req_valid_i[p] = '0;
        end
      end
      if (1) begin : u_chan
        if (1) begin : u_sched
          stk_row_cmd_t row_cmd_o;
          assign row_cmd_o = '0;
          if (1) begin : u_select
            logic [DEPTH-1:0]     pend_q;
            logic [DEPTH-1:0]     settled_q;
            logic [DEPTH-1:0]     hit_q;
            logic [DEPTH-1:0]     dep_clear;
            logic [DEPTH-1:0]     resv_col_block;
            logic [DEPTH-1:0]     resv_row_block;
            logic [DEPTH-1:0]     aged;
            logic [DEPTH-1:0]     lc_q;
            logic [DEPTH-1:0]     entry_is_read;
            logic [DEPTH-1:0]     entry_is_rmw;
            logic [DEPTH-1:0]     phase_read;
            logic [DEPTH-1:0]     phase_write;
            logic [DEPTH-1:0]     phase_wait;
            logic [DEPTH-1:0]     entry_bank_open;
            logic [DEPTH-1:0]     entry_act_next;
            logic [DEPTH-1:0]     entry_pre_next;
            logic [NUM_BANKS-1:0] bank_keep;
            logic                 write_mode;
            logic                 rmw_slot_avail;
            logic [BANK_ID_W-1:0] bank_q         [DEPTH];
            assign pend_q          = '0;
            assign settled_q       = '0;
            assign hit_q           = '0;
            assign dep_clear       = '0;
            assign resv_col_block  = '0;
            assign resv_row_block  = '0;
            assign aged            = '0;
            assign lc_q            = '0;
            assign entry_is_read   = '0;
            assign entry_is_rmw    = '0;
            assign phase_read      = '0;
            assign phase_write     = '0;
            assign phase_wait      = '0;
            assign entry_bank_open = '0;
            assign entry_act_next  = '0;
            assign entry_pre_next  = '0;
            assign bank_keep       = '0;
            assign write_mode      = 1'b0;
            assign rmw_slot_avail  = 1'b0;
            always_comb begin
              foreach (bank_q[i]) bank_q[i] = '0;
            end
            if (1) begin : u_row
              logic                 act_chosen_o;
              logic [BANK_ID_W-1:0] act_bank_o;
              stk_row_cmd_t         row_cmd_o;
              stk_row_cmd_t         cmd_q;
              logic [NUM_BANKS-1:0] urgent_banks;
              logic [NUM_BANKS-1:0] lane_bank_mask;
              logic [NUM_BANKS-1:0] spare_bank_mask;
              assign act_chosen_o    = 1'b0;
              assign act_bank_o      = '0;
              assign row_cmd_o       = '0;
              assign cmd_q           = '0;
              assign urgent_banks    = '0;
              assign lane_bank_mask  = '0;
              assign spare_bank_mask = '0;
            end
          end
        end
      end
    end
  end

  // ---- Checks ------------------------------------------------------------------------

  initial begin
    assert (NUM_PORTS == stk_gate_pkg::STK_CFG_GATE.num_ports &&
            NUM_CHANNELS == stk_gate_pkg::STK_CFG_GATE.num_channels)
    else $fatal(1, "stk_axi netlist wrapper: ports or channels differ from STK_CFG_GATE");
  end

endmodule
