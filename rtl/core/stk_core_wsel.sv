// ============================================================================
// stk_core_wsel.sv
// Channel write-data steering and bandwidth event
// ============================================================================

module stk_core_wsel #(
    parameter  stk_pkg::stk_cfg_t CFG        = stk_pkg::STK_CFG_AXI,
    parameter  type               req_t      = stk_pkg::stk_chan_req_t,
    parameter  type               wdata_t    = stk_pkg::stk_wdata_t,
    localparam int unsigned       NUM_PORTS  = CFG.num_ports,
    localparam int unsigned       PORT_IDX_W = stk_pkg::stk_clog2(NUM_PORTS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [stk_pkg::NUM_TENANTS-1:0] grant_i[NUM_PORTS],
    input logic scrub_grant_i,
    input logic enq_valid_i,
    // Only the write, scrub and tenant fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input req_t enq_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input wdata_t wdata_i[NUM_PORTS],
    output wdata_t wdata_o,
    output stk_pkg::stk_bw_evt_t bw_evt_o
);

  import stk_pkg::*;

  // ---- Write data steering -----------------------------------------------------
  // The granted port shows its line on wdata_i one cycle after the grant. A
  // scrub has no line, so zero data and zero strobes take its place.

  logic                  wr_grant_q;
  logic                  wr_scrub_q;
  logic [PORT_IDX_W-1:0] wr_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_grant_q <= 1'b0;
      wr_scrub_q <= 1'b0;
      wr_port_q  <= '0;
    end else begin
      wr_grant_q <= enq_valid_i && enq_req_i.write;
      wr_scrub_q <= scrub_grant_i;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (grant_i[p] != '0) begin
          wr_port_q <= PORT_IDX_W'(p);
        end
      end
    end
  end

  assign wdata_o = wr_scrub_q ? wdata_t'('0) : wdata_i[wr_port_q];

  // ---- Bandwidth event -----------------------------------------------------------

  stk_bw_evt_t bw_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bw_evt_q <= '0;
    end else begin
      bw_evt_q.valid  <= enq_valid_i && !enq_req_i.scrub;
      bw_evt_q.write  <= enq_req_i.write;
      bw_evt_q.tenant <= enq_req_i.tenant;
    end
  end

  assign bw_evt_o = bw_evt_q;

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  logic grant_any;

  always_comb begin
    grant_any = scrub_grant_i;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      grant_any = grant_any || (grant_i[p] != '0);
    end
  end

  a_grant_is_enqueue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_any == enq_valid_i);
  a_wdata_steered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (wr_grant_q && !wr_scrub_q) |-> (32'(wr_port_q) < NUM_PORTS));
  a_scrub_no_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_scrub_q |-> (wdata_o == wdata_t'('0)));
`endif

endmodule
