// ============================================================================
// stk_gate_top_x_tb.sv
// Reset from X of the stk_axi netlist in Icarus
// ============================================================================

`timescale 1ns / 1ps

module stk_gate_top_x_tb;

  `include "stk_gate_top_x_ports.svh"

  localparam int ResetCycles = 16;
  localparam int RunCycles = 256;
  localparam int ErrorPrints = 40;

  // Column values of the check table below
  localparam int Free = -2;
  localparam int Known = -1;

  // ---- Netlist -------------------------------------------------------------------
  // Every input is held at zero, which is the idle value of each: no AXI,
  // APB or read-data valid, and no training result.

  reg                                           clk_i = 1'b0;
  reg                                           rst_ni = 1'b0;
  reg  [    AXI_REQ_I_COUNT*AXI_REQ_I_BITS-1:0] axi_req_i = '0;
  wire [    AXI_RSP_O_COUNT*AXI_RSP_O_BITS-1:0] axi_rsp_o;
  reg  [                    APB_REQ_I_BITS-1:0] apb_req_i = '0;
  wire [                    APB_RSP_O_BITS-1:0] apb_rsp_o;
  wire                                          irq_o;
  wire [    PHY_CMD_O_COUNT*PHY_CMD_O_BITS-1:0] phy_cmd_o;
  wire [PHY_WDATA_O_COUNT*PHY_WDATA_O_BITS-1:0] phy_wdata_o;
  reg  [PHY_RDATA_I_COUNT*PHY_RDATA_I_BITS-1:0] phy_rdata_i = '0;
  wire                                          phy_init_req_o;
  reg                                           phy_init_done_i = 1'b0;
  reg                                           phy_init_error_i = 1'b0;

  stk_gate_axi dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .axi_req_i       (axi_req_i),
      .axi_rsp_o       (axi_rsp_o),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .irq_o           (irq_o),
      .phy_cmd_o       (phy_cmd_o),
      .phy_wdata_o     (phy_wdata_o),
      .phy_rdata_i     (phy_rdata_i),
      .phy_init_req_o  (phy_init_req_o),
      .phy_init_done_i (phy_init_done_i),
      .phy_init_error_i(phy_init_error_i)
  );

  always #5 clk_i = ~clk_i;

  // ---- Checks --------------------------------------------------------------------

  integer cycle;
  integer errors = 0;
  integer checks = 0;
  integer first_error = -1;

  task automatic expect_field(input string name, input integer element, input logic [31:0] value,
                              input integer in_reset, input integer after_reset);
    integer expected;
    expected = rst_ni ? after_reset : in_reset;
    if (expected != Free) begin
      checks = checks + 1;
      if ((^value) === 1'bx || (expected >= 0 && value !== expected)) begin
        errors = errors + 1;
        if (first_error < 0) first_error = cycle;
        if (errors <= ErrorPrints) begin
          if (expected >= 0)
            $display(
                "gate-top-x: cycle %0d (%0s): %s[%0d] = %h, %0d expected",
                cycle,
                rst_ni ? "after reset" : "in reset",
                name,
                element,
                value,
                expected
            );
          else
            $display(
                "gate-top-x: cycle %0d (%0s): %s[%0d] = %h unknown",
                cycle,
                rst_ni ? "after reset" : "in reset",
                name,
                element,
                value
            );
        end
      end
    end
  endtask

  // A field's value while rst_ni is low and after it rises, for the inputs
  // held idle. Ready stays low until init completes, which is never started,
  // and nothing is requested, so no valid rises.
  task automatic check_outputs;
    logic [  AXI_RSP_O_BITS-1:0] rsp;
    logic [  PHY_CMD_O_BITS-1:0] cmd;
    logic [PHY_WDATA_O_BITS-1:0] wdata;

    for (int p = 0; p < AXI_RSP_O_COUNT; p++) begin
      rsp = axi_rsp_o[p*AXI_RSP_O_BITS+:AXI_RSP_O_BITS];
      expect_field("axi_rsp_o.aw_ready", p,
                   32'(rsp[AXI_RSP_O_AW_READY_LOW+:AXI_RSP_O_AW_READY_WIDTH]), 0, 0);
      expect_field("axi_rsp_o.w_ready", p, 32'(rsp[AXI_RSP_O_W_READY_LOW+:AXI_RSP_O_W_READY_WIDTH]),
                   0, 0);
      expect_field("axi_rsp_o.b_valid", p, 32'(rsp[AXI_RSP_O_B_VALID_LOW+:AXI_RSP_O_B_VALID_WIDTH]),
                   0, 0);
      expect_field("axi_rsp_o.ar_ready", p,
                   32'(rsp[AXI_RSP_O_AR_READY_LOW+:AXI_RSP_O_AR_READY_WIDTH]), 0, 0);
      expect_field("axi_rsp_o.r_valid", p, 32'(rsp[AXI_RSP_O_R_VALID_LOW+:AXI_RSP_O_R_VALID_WIDTH]),
                   0, 0);
    end

    // PREADY has no value outside an access phase after reset
    expect_field("apb_rsp_o.pready", 0,
                 32'(apb_rsp_o[APB_RSP_O_PREADY_LOW+:APB_RSP_O_PREADY_WIDTH]), 0, Known);
    expect_field("apb_rsp_o.pslverr", 0,
                 32'(apb_rsp_o[APB_RSP_O_PSLVERR_LOW+:APB_RSP_O_PSLVERR_WIDTH]), 0, 0);
    expect_field("irq_o", 0, 32'(irq_o), 0, 0);
    expect_field("phy_init_req_o", 0, 32'(phy_init_req_o), 0, 0);

    for (int c = 0; c < PHY_CMD_O_COUNT; c++) begin
      cmd = phy_cmd_o[c*PHY_CMD_O_BITS+:PHY_CMD_O_BITS];
      expect_field("phy_cmd_o.row.valid", c,
                   32'(cmd[PHY_CMD_O_ROW_VALID_LOW+:PHY_CMD_O_ROW_VALID_WIDTH]), 0, 0);
      expect_field("phy_cmd_o.row.op", c, 32'(cmd[PHY_CMD_O_ROW_OP_LOW+:PHY_CMD_O_ROW_OP_WIDTH]),
                   Free, Known);
      expect_field("phy_cmd_o.row.slot", c,
                   32'(cmd[PHY_CMD_O_ROW_SLOT_LOW+:PHY_CMD_O_ROW_SLOT_WIDTH]), Free, Known);
      expect_field("phy_cmd_o.col.valid", c,
                   32'(cmd[PHY_CMD_O_COL_VALID_LOW+:PHY_CMD_O_COL_VALID_WIDTH]), 0, 0);
      expect_field("phy_cmd_o.col.op", c, 32'(cmd[PHY_CMD_O_COL_OP_LOW+:PHY_CMD_O_COL_OP_WIDTH]),
                   Free, Known);
      expect_field("phy_cmd_o.col.slot", c,
                   32'(cmd[PHY_CMD_O_COL_SLOT_LOW+:PHY_CMD_O_COL_SLOT_WIDTH]), Free, Known);
    end
    for (int c = 0; c < PHY_WDATA_O_COUNT; c++) begin
      wdata = phy_wdata_o[c*PHY_WDATA_O_BITS+:PHY_WDATA_O_BITS];
      expect_field("phy_wdata_o.valid", c,
                   32'(wdata[PHY_WDATA_O_VALID_LOW+:PHY_WDATA_O_VALID_WIDTH]), 0, 0);
    end
  endtask

  // ---- Sequence ------------------------------------------------------------------
  // Each cycle is checked 1 ns before its rising edge, so cycle 0 is checked
  // before the first edge, with only the asynchronous reset applied.

  integer reset_checks;

  initial begin
    for (cycle = 0; cycle < ResetCycles + RunCycles; cycle = cycle + 1) begin
      if (cycle == ResetCycles) begin
        reset_checks = checks;
        rst_ni = 1'b1;
      end
      #4;
      check_outputs();
      if (cycle % 16 == 15) $display("gate-top-x: cycle %0d, %0d errors", cycle, errors);
      @(negedge clk_i);
    end
    $display(
        "gate-top-x: %0d reset and %0d later cycles, %0d field checks in reset and %0d after, %0d errors",
        ResetCycles, RunCycles, reset_checks, checks - reset_checks, errors);
    if (errors == 0) $display("PASS: gate-top-x");
    else $display("FAIL: gate-top-x (first error in cycle %0d)", first_error);
    $finish;
  end

endmodule
