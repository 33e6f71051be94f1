// ============================================================================
// stk_regfile_model.sv
// Simulation model of an ASAP7 1R1W register-file macro
// ============================================================================

// The platform ships Liberty and LEF views of these macros but no model with
// their pins. This model follows the Liberty pins. A read and a write to one
// address on the same edge return the old word, and wmask bit 1 writes.
module stk_regfile_model #(
    parameter int unsigned WORDS  = 64,
    parameter int unsigned BITS   = 64,
    parameter int unsigned ADDR_W = 6
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [  BITS-1:0] rdata_out,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [  BITS-1:0] wdata_in,
    input  logic [  BITS-1:0] wmask_in
);

  logic [BITS-1:0] mem[WORDS];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
