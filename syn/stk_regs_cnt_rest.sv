// ============================================================================
// stk_regs_cnt_rest.sv
// Layout top of stk_regs_cnt without its tenant banks
// ============================================================================

module stk_regs_cnt_rest #(
    parameter int unsigned NUM_CH    = 4,
    parameter int unsigned NUM_PORTS = 4
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                     [stk_regs_pkg::REG_OFFSET_W-1:2] addr_i,
    input  logic                                                      write_i,
    input  logic                     [       stk_pkg::APB_DATA_W-1:0] wdata_i,
    output logic                                                      hit_o,
    output logic                                                      read_only_o,
    output logic                     [       stk_pkg::APB_DATA_W-1:0] rdata_o,
    input  stk_pkg::stk_bw_evt_t                                      bw_evt_i    [   NUM_CH],
    input  stk_pkg::stk_lat_sample_t                                  lat_sample_i[NUM_PORTS]
);

  // The tenant banks are laid out on their own (stk_regs_cnt_tenant), so
  // syn/stk_rest.tcl removes them after elaboration and their pins become
  // ports of this top.
  stk_regs_cnt #(
      .NUM_CH   (NUM_CH),
      .NUM_PORTS(NUM_PORTS)
  ) u_cnt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .addr_i      (addr_i),
      .write_i     (write_i),
      .wdata_i     (wdata_i),
      .hit_o       (hit_o),
      .read_only_o (read_only_o),
      .rdata_o     (rdata_o),
      .bw_evt_i    (bw_evt_i),
      .lat_sample_i(lat_sample_i)
  );

endmodule
