// ============================================================================
// stk_rfm_raa.sv
// Rolling activation counts of one channel
// ============================================================================

module stk_rfm_raa #(
    parameter  int unsigned NUM_BANKS = stk_pkg::NUM_BANKS,
    localparam int unsigned BANK_W    = stk_pkg::stk_clog2(NUM_BANKS),
    localparam int unsigned RAA_W     = stk_rfm_pkg::RAA_W
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic [    RAA_W-1:0]            imt_i,
    input  logic [    RAA_W-1:0]            mmt_i,
    input  logic [    RAA_W-1:0]            ref_dec_i,
    input  logic [    RAA_W-1:0]            rfm_dec_i,
    input  logic                            act_i,
    input  logic                            refab_i,
    input  logic                            refpb_i,
    input  logic                            rfm_i,
    input  logic [   BANK_W-1:0]            bank_i,
    output logic [NUM_BANKS-1:0][RAA_W-1:0] raa_o,
    output logic [NUM_BANKS-1:0]            want_o,
    output logic [NUM_BANKS-1:0]            held_o,
    output logic                            rfm_trigger_o,
    output logic                            saturated_o
);

  import stk_rfm_pkg::RAA_MAX;

  typedef logic [RAA_W-1:0] count_t;

  // ---- Counts ----------------------------------------------------------------
  // Every bank keeps its incremented and decremented counts ready from the
  // registers, so the late command only selects one of them before the
  // threshold compares.

  count_t [NUM_BANKS-1:0] raa_q;
  count_t [NUM_BANKS-1:0] raa_d;
  logic   [NUM_BANKS-1:0] trigger;
  logic   [NUM_BANKS-1:0] saturated;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic             mine;
    logic             act;
    logic             ref_dec;
    logic             rfm_dec;
    count_t           raised;
    count_t           after_ref;
    count_t           after_rfm;
    logic   [RAA_W:0] ref_diff;
    logic   [RAA_W:0] rfm_diff;

    assign mine      = (bank_i == BANK_W'(b));
    assign act       = act_i && mine;
    assign ref_dec   = refab_i || (refpb_i && mine);
    assign rfm_dec   = rfm_i && mine;

    // Saturating increment, and decrements floored at zero
    assign raised    = (raa_q[b] == RAA_MAX) ? RAA_MAX : raa_q[b] + 1'b1;
    assign ref_diff  = {1'b0, raa_q[b]} - {1'b0, ref_dec_i};
    assign rfm_diff  = {1'b0, raa_q[b]} - {1'b0, rfm_dec_i};
    assign after_ref = ref_diff[RAA_W] ? '0 : ref_diff[RAA_W-1:0];
    assign after_rfm = rfm_diff[RAA_W] ? '0 : rfm_diff[RAA_W-1:0];

    always_comb begin
      raa_d[b] = raa_q[b];
      if (act) begin
        raa_d[b] = raised;
      end else if (ref_dec) begin
        raa_d[b] = after_ref;
      end else if (rfm_dec) begin
        raa_d[b] = after_rfm;
      end
    end

    // Levels on the count after this cycle's command
    assign want_o[b] = (raa_d[b] >= imt_i);
    assign held_o[b] = (raa_d[b] >= mmt_i);

    // The ACT that reaches IMT from below. With IMT of at least one, that is
    // the ACT whose unsaturated sum equals IMT.
    assign trigger[b] = act && (raised == imt_i) && (raa_q[b] != RAA_MAX);
    assign saturated[b] = act && (raised == RAA_MAX);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raa_q <= '0;
    end else begin
      raa_q <= raa_d;
    end
  end

  assign raa_o         = raa_q;
  assign rfm_trigger_o = |trigger;
  assign saturated_o   = |saturated;

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {act_i, refab_i, refpb_i, rfm_i}
  ));
  a_bank_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (act_i || refpb_i || rfm_i) |-> (32'(bank_i) < NUM_BANKS));
  a_one_trigger :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(trigger));

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    a_act_adds_one :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (act_i && (bank_i == BANK_W'(b)) && (raa_q[b] != RAA_MAX)) |->
        (raa_d[b] == raa_q[b] + 1'b1));
    a_no_wrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (raa_q[b] == RAA_MAX && !refab_i && !refpb_i && !rfm_i) |=> (raa_q[b] == RAA_MAX));
    a_floor :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (refab_i && (raa_q[b] <= ref_dec_i)) |=> (raa_q[b] == '0));
    a_trigger_crosses :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        trigger[b] |-> ((raa_q[b] < imt_i) && want_o[b]));
  end
`endif

endmodule
