// ============================================================================
// stk_regs_err.sv
// Power, scrub, error log and poison record registers
// ============================================================================

module stk_regs_err #(
    parameter int unsigned NUM_CH = 4
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       write_i,
    input  logic                                                       setup_write_i,
    input  logic                      [  stk_regs_pkg::REG_WORD_W-1:0] word_i,
    input  logic                      [       stk_pkg::APB_DATA_W-1:0] wdata_i,
    output logic                                                       hit_o,
    output logic                                                       read_only_o,
    output logic                                                       value_ok_o,
    output logic                      [       stk_pkg::APB_DATA_W-1:0] rdata_o,
    output stk_pkg::stk_power_cfg_t                                    power_cfg_o,
    input  stk_pkg::stk_power_state_e                                  power_state_i     [NUM_CH],
    output stk_pkg::stk_scrub_cfg_t                                    scrub_cfg_o,
    input  logic                      [                    NUM_CH-1:0] scrub_pass_i,
    input  stk_pkg::stk_elog_entry_t                                   elog_head_i,
    input  logic                      [stk_regs_pkg::ELOG_COUNT_W-1:0] elog_count_i,
    input  logic                      [       stk_pkg::APB_DATA_W-1:0] elog_drops_i,
    output logic                                                       elog_pop_o,
    output logic                                                       elog_drops_clear_o,
    input  logic                      [                    NUM_CH-1:0] record_complete_i,
    input  logic                      [                    NUM_CH-1:0] record_overflow_i,
    output logic                      [                    NUM_CH-1:0] record_complete_o
);

  import stk_pkg::*;
  import stk_regs_pkg::*;

  localparam int unsigned CH_IDX_W = stk_clog2(NUM_CH);
  localparam int unsigned PASS_COUNT_W = APB_DATA_W;

  // ---- Decode ----------------------------------------------------------------

  logic                passes_word;
  logic [CH_IDX_W-1:0] channel;

  assign passes_word = (word_i[REG_WORD_W-1:2] == WORD_SCRUB_PASSES[REG_WORD_W-1:2]);
  assign channel     = word_i[CH_IDX_W-1:0];

  always_comb begin
    hit_o       = 1'b1;
    read_only_o = 1'b0;
    case (word_i)
      WORD_POWER_CTRL, WORD_PD_IDLE, WORD_SR_IDLE: ;
      WORD_SCRUB_CTRL, WORD_SCRUB_INTERVAL, WORD_SCRUB_RANGE: ;
      WORD_ELOG_POP, WORD_ELOG_DROPS, WORD_POISON_CTRL: ;
      WORD_POWER_STATUS, WORD_ELOG_STATUS, WORD_ELOG_ADDR, WORD_ELOG_INFO, WORD_POISON_STATUS: begin
        read_only_o = 1'b1;
      end
      default: begin
        hit_o       = passes_word && (32'(word_i[1:0]) < NUM_CH);
        read_only_o = 1'b1;
      end
    endcase
  end

  // ---- Legality --------------------------------------------------------------

  always_comb begin
    case (word_i)
      WORD_PD_IDLE:        value_ok_o = wdata_i[PD_IDLE_W-1:0] != '0;
      WORD_SR_IDLE:        value_ok_o = wdata_i[SR_IDLE_W-1:0] != '0;
      WORD_SCRUB_INTERVAL: value_ok_o = wdata_i[SCRUB_INTERVAL_W-1:0] != '0;
      WORD_SCRUB_RANGE:    value_ok_o = wdata_i[ROW_W-1:0] <= wdata_i[SCRUB_LAST+:ROW_W];
      default:             value_ok_o = 1'b1;
    endcase
  end

  // ---- Power and scrub control -----------------------------------------------

  stk_power_cfg_t power_cfg_q;
  stk_scrub_cfg_t scrub_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_cfg_q <= POWER_CFG_RESET;
      scrub_cfg_q <= SCRUB_CFG_RESET;
    end else if (write_i) begin
      case (word_i)
        WORD_POWER_CTRL: begin
          power_cfg_q.pd_enable  <= wdata_i[POWER_PD_EN];
          power_cfg_q.sr_enable  <= wdata_i[POWER_SR_EN];
          power_cfg_q.sr_request <= wdata_i[POWER_SR_REQ];
        end
        WORD_PD_IDLE:        power_cfg_q.pd_idle <= wdata_i[PD_IDLE_W-1:0];
        WORD_SR_IDLE:        power_cfg_q.sr_idle <= wdata_i[SR_IDLE_W-1:0];
        WORD_SCRUB_CTRL:     scrub_cfg_q.enable <= wdata_i[0];
        WORD_SCRUB_INTERVAL: scrub_cfg_q.interval <= wdata_i[SCRUB_INTERVAL_W-1:0];
        WORD_SCRUB_RANGE: begin
          scrub_cfg_q.row_first <= wdata_i[ROW_W-1:0];
          scrub_cfg_q.row_last  <= wdata_i[SCRUB_LAST+:ROW_W];
        end
        default:             ;
      endcase
    end
  end

  assign power_cfg_o = power_cfg_q;
  assign scrub_cfg_o = scrub_cfg_q;

  // ---- Scrub passes ----------------------------------------------------------

  logic [NUM_CH-1:0][PASS_COUNT_W-1:0] passes_q;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_passes
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passes_q[c] <= '0;
      end else if (scrub_pass_i[c] && (passes_q[c] != '1)) begin
        passes_q[c] <= passes_q[c] + 1'b1;
      end
    end
  end

  // ---- Error log pulses ------------------------------------------------------
  // Both pulses are decoded in the setup phase of the write and registered, so
  // the log acts on them in its access phase and the setup phase of the next
  // transfer reads the result. Neither write can be refused.

  logic head_valid;
  logic elog_pop_q;
  logic elog_drops_clear_q;

  assign head_valid = elog_count_i != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elog_pop_q         <= 1'b0;
      elog_drops_clear_q <= 1'b0;
    end else begin
      elog_pop_q         <= setup_write_i && (word_i == WORD_ELOG_POP) && wdata_i[0] && head_valid;
      elog_drops_clear_q <= setup_write_i && (word_i == WORD_ELOG_DROPS);
    end
  end

  assign elog_pop_o         = elog_pop_q;
  assign elog_drops_clear_o = elog_drops_clear_q;

  // ---- Poison record status --------------------------------------------------

  // POISON_CTRL.CLEAN is software's statement that no line stored before the
  // last reset will be read again, so an empty record is complete. An overflow
  // withdraws it and keeps it clear until reset.
  logic [NUM_CH-1:0] record_overflow_q;
  logic [NUM_CH-1:0] record_clean_q;
  logic [NUM_CH-1:0] record_lost;

  assign record_lost = record_overflow_q | record_overflow_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_overflow_q <= '0;
      record_clean_q    <= '0;
    end else begin
      record_overflow_q <= record_overflow_q | record_overflow_i;
      if (write_i && (word_i == WORD_POISON_CTRL)) begin
        record_clean_q <= wdata_i[NUM_CH-1:0] & ~record_lost;
      end else begin
        record_clean_q <= record_clean_q & ~record_lost;
      end
    end
  end

  assign record_complete_o = record_complete_i | record_clean_q;

  // ---- Read data -------------------------------------------------------------

  logic [APB_DATA_W-1:0] power_status;
  logic [APB_DATA_W-1:0] elog_addr;
  logic [APB_DATA_W-1:0] elog_info;

  always_comb begin
    power_status = '0;
    for (int unsigned c = 0; c < NUM_CH; c++) begin
      power_status[c]   = power_state_i[c] == POWER_DOWN;
      power_status[4+c] = power_state_i[c] == POWER_SELF;
    end
  end

  always_comb begin
    elog_addr = '0;
    elog_info = '0;
    if (head_valid) begin
      elog_addr[14:0]  = elog_head_i.loc.row;
      elog_addr[18:15] = elog_head_i.loc.column;
      elog_addr[20:19] = elog_head_i.loc.bank;
      elog_addr[22:21] = elog_head_i.loc.bank_group;
      elog_addr[25:24] = elog_head_i.channel;
      elog_info[1:0]   = elog_head_i.ecc_class;
      elog_info[2]     = elog_head_i.missing;
      elog_info[3]     = elog_head_i.scrub;
      elog_info[4]     = elog_head_i.record;
      elog_info[11:8]  = elog_head_i.errors;
      elog_info[15:12] = elog_head_i.erasures;
    end
  end

  always_comb begin
    rdata_o = '0;
    case (word_i)
      WORD_POWER_CTRL: begin
        rdata_o[POWER_PD_EN]  = power_cfg_q.pd_enable;
        rdata_o[POWER_SR_EN]  = power_cfg_q.sr_enable;
        rdata_o[POWER_SR_REQ] = power_cfg_q.sr_request;
      end
      WORD_PD_IDLE:        rdata_o[PD_IDLE_W-1:0] = power_cfg_q.pd_idle;
      WORD_SR_IDLE:        rdata_o[SR_IDLE_W-1:0] = power_cfg_q.sr_idle;
      WORD_POWER_STATUS:   rdata_o = power_status;
      WORD_SCRUB_CTRL:     rdata_o[0] = scrub_cfg_q.enable;
      WORD_SCRUB_INTERVAL: rdata_o[SCRUB_INTERVAL_W-1:0] = scrub_cfg_q.interval;
      WORD_SCRUB_RANGE: begin
        rdata_o[ROW_W-1:0]         = scrub_cfg_q.row_first;
        rdata_o[SCRUB_LAST+:ROW_W] = scrub_cfg_q.row_last;
      end
      WORD_ELOG_STATUS: begin
        rdata_o[ELOG_COUNT_W-1:0] = elog_count_i;
        rdata_o[ELOG_HEAD_VALID]  = head_valid;
      end
      WORD_ELOG_ADDR:      rdata_o = elog_addr;
      WORD_ELOG_INFO:      rdata_o = elog_info;
      WORD_ELOG_DROPS:     rdata_o = elog_drops_i;
      WORD_POISON_STATUS: begin
        rdata_o[NUM_CH-1:0] = record_complete_o;
        rdata_o[4+:NUM_CH]  = record_lost;
      end
      WORD_POISON_CTRL:    rdata_o[NUM_CH-1:0] = record_clean_q;
      default:             rdata_o = passes_word ? passes_q[channel] : '0;
    endcase
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  initial assert (NUM_CH <= MAX_CHANNELS);

  a_pop_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) elog_pop_o |=> !elog_pop_o);
  a_clear_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   elog_drops_clear_o |=> !elog_drops_clear_o);
  a_elog_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(elog_count_i) <= ELOG_DEPTH);
  a_scrub_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   scrub_cfg_q.row_first <= scrub_cfg_q.row_last);
  a_idle_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   power_cfg_q.pd_idle != '0 && power_cfg_q.sr_idle != '0 &&
                   scrub_cfg_q.interval != '0);
  a_write_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_i |-> hit_o && !read_only_o && value_ok_o);
`endif

endmodule
