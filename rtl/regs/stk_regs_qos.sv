// ============================================================================
// stk_regs_qos.sv
// QoS shadow registers and committed copy
// ============================================================================

module stk_regs_qos (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 write_i,
    input  logic                  [stk_regs_pkg::REG_WORD_W-1:0] word_i,
    input  logic                  [     stk_pkg::APB_DATA_W-1:0] wdata_i,
    input  logic                                                 commit_i,
    output logic                                                 hit_o,
    output logic                                                 value_ok_o,
    output logic                                                 commit_ok_o,
    output logic                  [     stk_pkg::APB_DATA_W-1:0] rdata_o,
    output stk_pkg::stk_qos_cfg_t                                qos_cfg_o
);

  import stk_pkg::*;
  import stk_regs_pkg::*;

  localparam int unsigned RD_SLOTS_W = RSP_SLOT_W + 1;
  localparam int unsigned WR_LINES_W = WBUF_IDX_W + 1;

  // ---- Decode ----------------------------------------------------------------

  stk_qos_group_e                 group;
  logic            [TENANT_W-1:0] index;
  stk_qos_scalar_e                scalar;

  assign group  = stk_qos_group_e'(word_i[3+:QOS_GROUP_W]);
  assign index  = word_i[2:0];
  assign scalar = stk_qos_scalar_e'(word_i[2:0]);

  always_comb begin
    case (group)
      QOS_QUANTUM, QOS_TOKEN_RATE, QOS_TOKEN_DEPTH, QOS_TENANT, QOS_PORT_CAP: hit_o = 1'b1;
      QOS_SCALAR: hit_o = (scalar <= QOS_LC_POLICY);
      default: hit_o = 1'b0;
    endcase
  end

  // ---- Write fields ----------------------------------------------------------

  logic [    QUANTUM_W-1:0] quantum;
  logic [ TOKEN_RATE_W-1:0] token_rate;
  logic [TOKEN_DEPTH_W-1:0] token_depth;
  logic [ENTRY_COUNT_W-1:0] entry_cap;
  logic [     STARVE_W-1:0] starve_cap;
  logic [ENTRY_COUNT_W-1:0] lc_reserve;
  logic [    AGE_CAP_W-1:0] age_cap;
  logic [ENTRY_COUNT_W-1:0] wr_high;
  logic [ENTRY_COUNT_W-1:0] wr_low;
  logic [ENTRY_COUNT_W-1:0] wr_min_batch;
  logic [    AGE_CAP_W-1:0] lc_wait;
  logic [   RD_SLOTS_W-1:0] rd_slots;
  logic [   WR_LINES_W-1:0] wr_lines;

  assign quantum      = wdata_i[QUANTUM_W-1:0];
  assign token_rate   = wdata_i[TOKEN_RATE_W-1:0];
  assign token_depth  = wdata_i[TOKEN_DEPTH_W-1:0];
  assign entry_cap    = wdata_i[TENANT_QOS_CAP+:ENTRY_COUNT_W];
  assign starve_cap   = wdata_i[STARVE_W-1:0];
  assign lc_reserve   = wdata_i[ENTRY_COUNT_W-1:0];
  assign age_cap      = wdata_i[AGE_CAP_W-1:0];
  assign wr_high      = wdata_i[WR_BATCH_HIGH+:ENTRY_COUNT_W];
  assign wr_low       = wdata_i[WR_BATCH_LOW+:ENTRY_COUNT_W];
  assign wr_min_batch = wdata_i[WR_BATCH_MIN+:ENTRY_COUNT_W];
  assign lc_wait      = wdata_i[AGE_CAP_W-1:0];
  assign rd_slots     = wdata_i[RD_SLOTS_W-1:0];
  assign wr_lines     = wdata_i[PORT_CAP_WR+:WR_LINES_W];

  // ---- Legality --------------------------------------------------------------

  always_comb begin
    value_ok_o = 1'b1;
    case (group)
      QOS_QUANTUM:     value_ok_o = quantum != '0;
      QOS_TOKEN_DEPTH: value_ok_o = token_depth != '0;
      QOS_TENANT:      value_ok_o = (entry_cap != '0) && (32'(entry_cap) <= QUEUE_ENTRIES);
      QOS_PORT_CAP: begin
        value_ok_o = (rd_slots != '0) && (32'(rd_slots) <= RD_SLOTS_MAX) && (wr_lines != '0) &&
            (32'(wr_lines) <= WR_LINES_MAX);
      end
      QOS_SCALAR: begin
        case (scalar)
          QOS_STARVE_CAP: value_ok_o = starve_cap != '0;
          QOS_LC_RESERVE: value_ok_o = 32'(lc_reserve) <= LC_RESERVE_MAX;
          QOS_AGE_CAP_LC, QOS_AGE_CAP_RD, QOS_AGE_CAP_WR: value_ok_o = age_cap != '0;
          QOS_WR_BATCH: begin
            value_ok_o = (wr_low < wr_high) && (32'(wr_high) <= QUEUE_ENTRIES) &&
                (wr_min_batch != '0) && (32'(wr_min_batch) <= QUEUE_ENTRIES);
          end
          QOS_LC_POLICY: value_ok_o = lc_wait != '0;
          default: value_ok_o = 1'b1;
        endcase
      end
      default:         value_ok_o = 1'b1;
    endcase
  end

  // ---- Shadow ----------------------------------------------------------------

  stk_qos_cfg_t shadow_q;
  stk_qos_cfg_t active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= STK_QOS_CFG_RESET;
    end else if (write_i) begin
      case (group)
        QOS_QUANTUM:     shadow_q.quantum[index] <= quantum;
        QOS_TOKEN_RATE:  shadow_q.token_rate[index] <= token_rate;
        QOS_TOKEN_DEPTH: shadow_q.token_depth[index] <= token_depth;
        QOS_TENANT: begin
          shadow_q.work_conserving[index] <= wdata_i[TENANT_QOS_WC];
          shadow_q.latency_class[index]   <= wdata_i[TENANT_QOS_LC];
          shadow_q.entry_cap[index]       <= entry_cap;
        end
        QOS_PORT_CAP: begin
          shadow_q.rd_slot_cap[index] <= rd_slots;
          shadow_q.wr_line_cap[index] <= wr_lines;
        end
        QOS_SCALAR: begin
          case (scalar)
            QOS_STARVE_CAP: shadow_q.starve_cap <= starve_cap;
            QOS_LC_RESERVE: shadow_q.lc_reserve <= lc_reserve;
            QOS_AGE_CAP_LC: shadow_q.sched.age_cap_lc <= age_cap;
            QOS_AGE_CAP_RD: shadow_q.sched.age_cap_rd <= age_cap;
            QOS_AGE_CAP_WR: shadow_q.sched.age_cap_wr <= age_cap;
            QOS_WR_BATCH: begin
              shadow_q.sched.wr_high      <= wr_high;
              shadow_q.sched.wr_low       <= wr_low;
              shadow_q.sched.wr_min_batch <= wr_min_batch;
            end
            QOS_LC_POLICY: begin
              shadow_q.sched.lc_wait     <= lc_wait;
              shadow_q.sched.lc_pass_max <= wdata_i[LC_POLICY_PASS+:LC_PASS_W];
            end
            default:        ;
          endcase
        end
        default:         ;
      endcase
    end
  end

  // ---- Admission rule --------------------------------------------------------
  // A tenant with TOKEN_RATE 0 and WORK_CONSERVING clear is never admitted
  // once its bucket is empty, so such a shadow set cannot be committed. The
  // flag is judged one cycle after the shadow changes, like the other commit
  // rules, and has caught up by the access phase of the next transfer.

  typedef logic [NUM_TENANTS-1:0][TOKEN_RATE_W-1:0] rate_vec_t;

  function automatic logic every_tenant_admissible(input rate_vec_t rates,
                                                   input logic [NUM_TENANTS-1:0] conserving);
    logic admissible;
    admissible = 1'b1;
    for (int unsigned t = 0; t < NUM_TENANTS; t++) begin
      admissible = admissible && ((rates[t] != '0) || conserving[t]);
    end
    return admissible;
  endfunction

  localparam logic ADMISSIBLE_RESET = every_tenant_admissible(
      STK_QOS_CFG_RESET.token_rate, STK_QOS_CFG_RESET.work_conserving
  );

  logic admissible_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admissible_q <= ADMISSIBLE_RESET;
    end else begin
      admissible_q <= every_tenant_admissible(shadow_q.token_rate, shadow_q.work_conserving);
    end
  end

  assign commit_ok_o = admissible_q;

  // ---- Commit ----------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= STK_QOS_CFG_RESET;
    end else if (commit_i) begin
      active_q <= shadow_q;
    end
  end

  assign qos_cfg_o = active_q;

  // ---- Read data -------------------------------------------------------------

  logic [APB_DATA_W-1:0] scalar_rdata;

  always_comb begin
    case (scalar)
      QOS_STARVE_CAP: scalar_rdata = APB_DATA_W'(shadow_q.starve_cap);
      QOS_LC_RESERVE: scalar_rdata = APB_DATA_W'(shadow_q.lc_reserve);
      QOS_AGE_CAP_LC: scalar_rdata = APB_DATA_W'(shadow_q.sched.age_cap_lc);
      QOS_AGE_CAP_RD: scalar_rdata = APB_DATA_W'(shadow_q.sched.age_cap_rd);
      QOS_AGE_CAP_WR: scalar_rdata = APB_DATA_W'(shadow_q.sched.age_cap_wr);
      QOS_WR_BATCH: begin
        scalar_rdata = '0;
        scalar_rdata[WR_BATCH_HIGH+:ENTRY_COUNT_W] = shadow_q.sched.wr_high;
        scalar_rdata[WR_BATCH_LOW+:ENTRY_COUNT_W] = shadow_q.sched.wr_low;
        scalar_rdata[WR_BATCH_MIN+:ENTRY_COUNT_W] = shadow_q.sched.wr_min_batch;
      end
      QOS_LC_POLICY: begin
        scalar_rdata = '0;
        scalar_rdata[AGE_CAP_W-1:0] = shadow_q.sched.lc_wait;
        scalar_rdata[LC_POLICY_PASS+:LC_PASS_W] = shadow_q.sched.lc_pass_max;
      end
      default:        scalar_rdata = '0;
    endcase
  end

  always_comb begin
    rdata_o = '0;
    case (group)
      QOS_QUANTUM:     rdata_o[QUANTUM_W-1:0] = shadow_q.quantum[index];
      QOS_TOKEN_RATE:  rdata_o[TOKEN_RATE_W-1:0] = shadow_q.token_rate[index];
      QOS_TOKEN_DEPTH: rdata_o[TOKEN_DEPTH_W-1:0] = shadow_q.token_depth[index];
      QOS_TENANT: begin
        rdata_o[TENANT_QOS_WC] = shadow_q.work_conserving[index];
        rdata_o[TENANT_QOS_LC] = shadow_q.latency_class[index];
        rdata_o[TENANT_QOS_CAP+:ENTRY_COUNT_W] = shadow_q.entry_cap[index];
      end
      QOS_SCALAR:      rdata_o = scalar_rdata;
      QOS_PORT_CAP: begin
        rdata_o[RD_SLOTS_W-1:0] = shadow_q.rd_slot_cap[index];
        rdata_o[PORT_CAP_WR+:WR_LINES_W] = shadow_q.wr_line_cap[index];
      end
      default:         rdata_o = '0;
    endcase
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_write_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> hit_o && value_ok_o);
  a_no_write_and_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_i && commit_i));
  a_active_batch_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   active_q.sched.wr_low < active_q.sched.wr_high &&
                   active_q.sched.wr_min_batch != '0);
  a_active_starve_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q.starve_cap != '0);
  a_commit_admissible :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_i |-> every_tenant_admissible(
      shadow_q.token_rate, shadow_q.work_conserving
  ));
  a_admissible_flag_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_i |-> admissible_q == every_tenant_admissible(
      shadow_q.token_rate, shadow_q.work_conserving
  ));
  a_reference_admissible :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ADMISSIBLE_RESET);
  for (genvar t = 0; t < NUM_TENANTS; t++) begin : g_check
    a_active_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     active_q.quantum[t] != '0 && active_q.token_depth[t] != '0 &&
                     active_q.entry_cap[t] != '0 && 32'(active_q.entry_cap[t]) <= QUEUE_ENTRIES &&
                     active_q.rd_slot_cap[t] != '0 && active_q.wr_line_cap[t] != '0);
    a_active_admissible :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     active_q.token_rate[t] != '0 || active_q.work_conserving[t]);
  end
`endif

endmodule
