// ============================================================================
// stk_ecc_dec.sv
// RS(72,64) errors-and-erasures decoder pipeline
// ============================================================================

module stk_ecc_dec
  import stk_ecc_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  stk_pkg::stk_lane_mask_t  erasure_mask_i,
    input  logic                     erasure_load_i,
    output logic                     erasure_busy_o,
    output logic                     erasure_full_o,
    input  logic                     valid_i,
    input  stk_pkg::stk_word_t       word_i,
    input  tag_t                     tag_i,
    output logic                     valid_o,
    output stk_pkg::stk_data_t       data_o,
    output stk_pkg::stk_ecc_status_t status_o,
    output tag_t                     tag_o
);

  // Stage numbers: 1 syndromes, 2 init, 3..6 key equation, 7 Chien,
  // 8 correction and output.
  localparam int unsigned INIT_STAGE = 2;
  localparam int unsigned CHIEN_STAGE = INIT_STAGE + BM_STAGES + 1;

  if (DEC_LATENCY > DEC_LATENCY_LIMIT) begin : g_latency_limit
    $error("decoder latency exceeds its limit");
  end

  logic               [ DEC_LATENCY:1] valid_q;
  tag_t                                tag_q       [DEC_LATENCY];
  stk_pkg::stk_data_t                  data_q      [CHIEN_STAGE];
  logic               [ CHIEN_STAGE:1] zero_q;
  logic               [ CHIEN_STAGE:2] poison_q;
  logic                                select_q;

  erasure_bank_t      [           1:0] bank;
  logic                                active;
  gf_syndrome_t                        syndrome;
  // B, theta and gamma of the last stage are not read, and synthesis drops
  // their flops.
  /* verilator lint_off UNUSEDSIGNAL */
  bm_state_t          [   BM_STAGES:0] bm_state;
  /* verilator lint_on UNUSEDSIGNAL */

  logic               [     LANES-1:0] root;
  gf_t                [DATA_LANES-1:0] numerator;
  gf_t                [DATA_LANES-1:0] denominator;
  erasure_count_t                      degree;
  erasure_count_t                      length;
  logic                                length_ok;
  erasure_count_t                      erasures;

  // ---- Erasure locator -----------------------------------------------------

  stk_ecc_erasure u_erasure (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .mask_i  (erasure_mask_i),
      .load_i  (erasure_load_i),
      .busy_o  (erasure_busy_o),
      .full_o  (erasure_full_o),
      .active_o(active),
      .bank_o  (bank)
  );

  // ---- Valid, tag and raw data ---------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DEC_LATENCY-1:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0]  <= tag_i;
    data_q[0] <= word_i[stk_pkg::DATA_W-1:0];
    select_q  <= active;
    for (int unsigned stage = 1; stage < DEC_LATENCY; stage++) begin
      tag_q[stage] <= tag_q[stage-1];
    end
    for (int unsigned stage = 1; stage < CHIEN_STAGE; stage++) begin
      data_q[stage] <= data_q[stage-1];
    end
    for (int unsigned stage = 2; stage <= CHIEN_STAGE; stage++) begin
      zero_q[stage] <= zero_q[stage-1];
    end
    for (int unsigned stage = INIT_STAGE + 1; stage <= CHIEN_STAGE; stage++) begin
      poison_q[stage] <= poison_q[stage-1];
    end
  end

  // ---- Syndromes -----------------------------------------------------------

  stk_ecc_syndrome u_syndrome (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_i),
      .word_i    (word_i),
      .syndrome_o(syndrome),
      .zero_o    (zero_q[1])
  );

  // ---- Initialization ------------------------------------------------------
  // The bank is chosen by the select captured on entry, so a codeword keeps
  // the erasure mask that was active when it arrived.

  stk_ecc_init u_init (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_q[1]),
      .syndrome_i(syndrome),
      .bank_i    (bank[select_q]),
      .state_o   (bm_state[0]),
      .poison_o  (poison_q[INIT_STAGE])
  );

  // ---- Key equation --------------------------------------------------------

  for (genvar stage = 0; stage < BM_STAGES; stage++) begin : g_bm
    stk_ecc_bm_stage #(
        .FIRST_SLOT(stage * SLOTS_PER_STAGE)
    ) u_bm_stage (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[INIT_STAGE+stage]),
        .state_i(bm_state[stage]),
        .state_o(bm_state[stage+1])
    );
  end

  // ---- Chien search and Forney terms ---------------------------------------

  stk_ecc_chien u_chien (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (valid_q[CHIEN_STAGE-1]),
      .sigma_i      (bm_state[BM_STAGES].sigma),
      .omega_i      (bm_state[BM_STAGES].delta),
      .control_i    (bm_state[BM_STAGES].control),
      .erasures_i   (bm_state[BM_STAGES].erasures),
      .root_o       (root),
      .numerator_o  (numerator),
      .denominator_o(denominator),
      .degree_o     (degree),
      .length_o     (length),
      .length_ok_o  (length_ok),
      .erasures_o   (erasures)
  );

  // ---- Correction and status -----------------------------------------------

  stk_ecc_correct u_correct (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (valid_q[CHIEN_STAGE]),
      .data_i       (data_q[CHIEN_STAGE-1]),
      .zero_i       (zero_q[CHIEN_STAGE]),
      .poison_i     (poison_q[CHIEN_STAGE]),
      .root_i       (root),
      .numerator_i  (numerator),
      .denominator_i(denominator),
      .degree_i     (degree),
      .length_i     (length),
      .length_ok_i  (length_ok),
      .erasures_i   (erasures),
      .data_o       (data_o),
      .status_o     (status_o)
  );

  assign valid_o = valid_q[DEC_LATENCY];
  assign tag_o   = tag_q[DEC_LATENCY-1];

  // ---- Assertions ----------------------------------------------------------
`ifndef SYNTHESIS
  erasure_bank_t entry_bank;

  assign entry_bank = bank[active];

  a_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##DEC_LATENCY valid_o);
  a_no_spurious :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_i |-> ##DEC_LATENCY !valid_o);
  a_entry_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |=> bank[select_q] == $past(
      entry_bank
  ));
  a_status_erasures :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && status_o.ecc_class == stk_pkg::ECC_CORRECTED |->
      2 * 32'(status_o.errors) + 32'(status_o.erasures) <= CHECK_LANES);
  a_poison_needs_redundancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && status_o.ecc_class == stk_pkg::ECC_POISON |->
      status_o.erasures < erasure_count_t'(MAX_ERASURES));
`endif

endmodule
