// ============================================================================
// stk_port_rbuf.sv
// Port response buffer with slot allocation
// ============================================================================

module stk_port_rbuf #(
    parameter  int unsigned SLOTS  = 128,
    localparam int unsigned SLOT_W = (SLOTS <= 1) ? 1 : $clog2(SLOTS)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Allocation at burst split
    output logic                                alloc_avail_o,
    output logic                   [SLOT_W-1:0] alloc_slot_o,
    input  logic                                alloc_i,
    // Line returned by a channel
    input  logic                                rsp_valid_i,
    input  stk_pkg::stk_line_rsp_t              rsp_i,
    // Line outside the window, answered without memory
    input  logic                                decerr_i,
    input  logic                   [SLOT_W-1:0] decerr_slot_i,
    // Slot state
    output logic                   [ SLOTS-1:0] used_o,
    output logic                   [ SLOTS-1:0] arrived_o,
    output logic                   [ SLOTS-1:0] decerr_o,
    // Release
    input  logic                                rd_en_i,
    input  logic                   [SLOT_W-1:0] rd_slot_i,
    output stk_pkg::stk_resp_e                  rd_resp_o,
    output stk_pkg::stk_data_t                  rd_data_o,
    input  logic                                free_i,
    input  logic                   [SLOT_W-1:0] free_slot_i
);

  import stk_pkg::*;

  localparam int unsigned WIDTH = $bits(stk_resp_e) + DATA_W;

  logic [ SLOTS-1:0] arrived_q;
  logic [ SLOTS-1:0] decerr_q;
  logic [ SLOTS-1:0] free_vec;
  logic [SLOT_W-1:0] rsp_slot;

  assign rsp_slot = rsp_i.slot[SLOT_W-1:0];
  assign free_vec = free_i ? (SLOTS'(1) << free_slot_i) : '0;

  // ---- Slot allocator --------------------------------------------------------

  stk_port_alloc #(
      .N(SLOTS)
  ) u_alloc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .avail_o  (alloc_avail_o),
      .index_o  (alloc_slot_o),
      .take_i   (alloc_i),
      .release_i(free_vec),
      .used_o   (used_o)
  );

  // ---- Arrival state ---------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
      decerr_q  <= '0;
    end else begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (alloc_i && 32'(alloc_slot_o) == s) begin
          arrived_q[s] <= 1'b0;
          decerr_q[s]  <= 1'b0;
        end
        if (rsp_valid_i && 32'(rsp_slot) == s) begin
          arrived_q[s] <= 1'b1;
        end
        if (decerr_i && 32'(decerr_slot_i) == s) begin
          arrived_q[s] <= 1'b1;
          decerr_q[s]  <= 1'b1;
        end
      end
    end
  end

  assign arrived_o = arrived_q;
  assign decerr_o  = decerr_q;

  // ---- Line storage ----------------------------------------------------------

  logic [WIDTH-1:0] rd_word;

  stk_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (rsp_valid_i),
      .wr_addr_i(rsp_slot),
      .wr_data_i({rsp_i.resp, rsp_i.data}),
      .rd_en_i  (rd_en_i),
      .rd_addr_i(rd_slot_i),
      .rd_data_o(rd_word)
  );

  assign rd_resp_o = stk_resp_e'(rd_word[WIDTH-1:DATA_W]);
  assign rd_data_o = rd_word[DATA_W-1:0];

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_rsp_slot_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> 32'(rsp_i.slot) < SLOTS);
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_i |-> used_o[rsp_slot] && !arrived_q[rsp_slot]);
  a_decerr_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decerr_i |-> used_o[decerr_slot_i] && !arrived_q[decerr_slot_i]);
  a_not_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_i && decerr_i |-> rsp_slot != decerr_slot_i);
  a_read_arrived :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_en_i |-> used_o[rd_slot_i] && arrived_q[rd_slot_i]);
  a_free_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_i |-> used_o[free_slot_i]);
`endif

endmodule
