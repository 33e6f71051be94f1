// ============================================================================
// tb_rfm_model.svh
// Cycle reference model of stk_rfm
// ============================================================================

// ---- Refused and accepted writes ---------------------------------------------

typedef enum int {
  WRITE_OK,
  WRITE_UNMAPPED,
  WRITE_RO,
  WRITE_IMT_ZERO,
  WRITE_MMT_ZERO,
  WRITE_THRESHOLD_ZERO,
  WRITE_IMT_ABOVE_MMT,
  WRITE_MMT_BELOW_IMT,
  WRITE_MMT_ABOVE_LIMIT,
  WRITE_RFM_DEC_ZERO,
  WRITE_RADIUS_ZERO,
  WRITE_RADIUS_THREE,
  WRITE_RADIUS_ENABLED,
  WRITE_WINDOW_ENABLED,
  WRITE_WINDOW_ROW_BITS
} write_verdict_e;

localparam int unsigned WRITE_VERDICTS = 15;

// LOG2 is four bits wide, so at 15 row bits no TRACK_WINDOW value is above
// row_bits and this refusal cannot be reached in the tested configuration
localparam bit WINDOW_ROW_BITS_REACHABLE = (1 << WINDOW_LOG2_W) - 1 > ROW_W;

function automatic string verdict_name(write_verdict_e verdict);
  case (verdict)
    WRITE_OK:             return "accepted";
    WRITE_UNMAPPED:       return "unmapped";
    WRITE_RO:             return "read-only register";
    WRITE_IMT_ZERO:       return "RAA_IMT of 0";
    WRITE_MMT_ZERO:       return "RAA_MMT of 0";
    WRITE_THRESHOLD_ZERO: return "TRACK_THRESHOLD of 0";
    WRITE_IMT_ABOVE_MMT:  return "RAA_IMT above RAA_MMT";
    WRITE_MMT_BELOW_IMT:  return "RAA_MMT below RAA_IMT";
    WRITE_MMT_ABOVE_LIMIT: return "RAA_MMT above RAA_STACK_LIMIT";
    WRITE_RFM_DEC_ZERO:   return "RAA_RFM_DEC of 0";
    WRITE_RADIUS_ZERO:    return "BLAST_RADIUS of 0";
    WRITE_RADIUS_THREE:   return "BLAST_RADIUS of 3";
    WRITE_RADIUS_ENABLED: return "BLAST_RADIUS while enabled";
    WRITE_WINDOW_ENABLED: return "TRACK_WINDOW while enabled";
    default:              return "TRACK_WINDOW above row_bits";
  endcase
endfunction

// ---- Table entry -------------------------------------------------------------

typedef struct packed {
  logic              valid;
  logic [ROW_W-1:0]  row;
  logic [EST_W-1:0]  est;
  logic [PROG_W-1:0] prog;
} entry_t;

// ---- Expected APB response of one cycle ----------------------------------------

typedef struct packed {
  logic        pready;
  logic        check_error;
  logic        error;
  logic        check_data;
  logic [31:0] data;
} apb_expect_t;

class rfm_model;

  // ---- Registers -------------------------------------------------------------

  bit                               enable;
  int unsigned                      imt;
  int unsigned                      mmt;
  int unsigned                      ref_dec;
  int unsigned                      rfm_dec;
  int unsigned                      threshold;
  int unsigned                      slack;
  int unsigned                      window_log2;
  int unsigned                      radius;
  bit              [  IRQ_BITS-1:0] irq_status;
  bit              [  IRQ_BITS-1:0] irq_enable;
  bit              [           7:0] sat_status;
  bit              [ NUM_TEN-1:0]   tenant_status;
  longint unsigned                  drfm_limit    [NUM_TEN];

  // ---- Counts and tables -------------------------------------------------------

  int unsigned                      raa           [ NUM_CH] [NUM_BK];
  entry_t                           entries       [ NUM_CH] [NUM_BK] [NUM_ENTRIES];
  int unsigned                      ref_count     [ NUM_CH] [NUM_BK];
  int unsigned                      sum_prog      [ NUM_CH] [NUM_BK];
  int unsigned                      sum_row       [ NUM_CH] [NUM_BK];

  // Table command of the previous cycle, applied in this one
  bit                               pend_valid    [ NUM_CH];
  stk_rfm_obs_t                     pend_obs      [ NUM_CH];

  // Accepted TRACK_WINDOW write, restarting every window in the next cycle
  bit                               restart_pending;

  // ---- Outputs of the current cycle ------------------------------------------------

  stk_rfm_req_t                     out_req       [ NUM_CH] [NUM_BK];
  bit                               out_hold      [ NUM_CH] [NUM_BK];

  // ---- Tenant counts -------------------------------------------------------------

  longint unsigned                  live_act      [NUM_TEN];
  longint unsigned                  live_rfm      [NUM_TEN];
  longint unsigned                  live_drfm     [NUM_TEN];
  longint unsigned                  snap_act      [NUM_TEN];
  longint unsigned                  snap_rfm      [NUM_TEN];
  longint unsigned                  snap_drfm     [NUM_TEN];

  // ---- APB and reset -------------------------------------------------------------

  bit                               in_reset;
  bit                               fresh;
  logic            [          31:0] read_latch;

  // ---- Events of the last step, for the stack model and coverage -------------------

  bit                               clear_now     [ NUM_CH] [NUM_BK];
  bit                               hold_by_count [ NUM_CH] [NUM_BK];
  bit                               hold_by_table [ NUM_CH] [NUM_BK];
  bit                               any_clear;
  bit                               restart_now;
  write_verdict_e                   last_verdict;
  bit                               last_write_done;
  logic            [          11:0] last_write_addr;

  // ---- Coverage counts -------------------------------------------------------------

  longint unsigned                  cov_clears;
  longint unsigned                  cov_clears_loaded;
  longint unsigned                  cov_evictions;
  longint unsigned                  cov_forwards;
  longint unsigned                  cov_raa_saturated;
  longint unsigned                  cov_est_saturated;
  longint unsigned                  cov_hold_count;
  longint unsigned                  cov_hold_table;
  longint unsigned                  cov_rfm_triggers;
  longint unsigned                  cov_drfm_triggers;
  longint unsigned                  cov_tenant_limit;
  longint unsigned                  cov_restarts_loaded;
  longint unsigned                  cov_drfm_withdrawn;
  longint unsigned                  cov_hold_disabled;
  longint unsigned                  cov_held_none_after_drfm;
  longint unsigned                  cov_takeover_triggers;
  longint unsigned                  cov_verdict   [WRITE_VERDICTS];

  function new();
    foreach (cov_verdict[v]) cov_verdict[v] = 0;
    cov_clears        = 0;
    cov_clears_loaded = 0;
    cov_evictions     = 0;
    cov_forwards      = 0;
    cov_raa_saturated = 0;
    cov_est_saturated = 0;
    cov_hold_count    = 0;
    cov_hold_table    = 0;
    cov_rfm_triggers  = 0;
    cov_drfm_triggers = 0;
    cov_tenant_limit  = 0;
    cov_restarts_loaded      = 0;
    cov_drfm_withdrawn       = 0;
    cov_hold_disabled        = 0;
    cov_held_none_after_drfm = 0;
    cov_takeover_triggers    = 0;
    reset();
  endfunction

  // ---- Reset -----------------------------------------------------------------------

  function void reset();
    enable        = 1'b1;
    imt           = 64;
    mmt           = 192;
    ref_dec       = 32;
    rfm_dec       = 64;
    threshold     = 1024;
    slack         = 64;
    window_log2   = 13;
    radius        = 1;
    irq_status    = '0;
    irq_enable    = '0;
    sat_status    = '0;
    tenant_status = '0;
    foreach (drfm_limit[i]) drfm_limit[i] = 64'hFFFF_FFFF;
    foreach (raa[c, b]) begin
      raa[c][b]           = 0;
      ref_count[c][b]     = 0;
      sum_prog[c][b]      = 0;
      sum_row[c][b]       = 0;
      out_req[c][b]       = '0;
      out_hold[c][b]      = 1'b0;
      clear_now[c][b]     = 1'b0;
      hold_by_count[c][b] = 1'b0;
      hold_by_table[c][b] = 1'b0;
      for (int e = 0; e < NUM_ENTRIES; e++) entries[c][b][e] = '0;
    end
    foreach (pend_valid[c]) begin
      pend_valid[c] = 1'b0;
      pend_obs[c]   = '0;
    end
    foreach (live_act[i]) begin
      live_act[i]  = 0;
      live_rfm[i]  = 0;
      live_drfm[i] = 0;
      snap_act[i]  = 0;
      snap_rfm[i]  = 0;
      snap_drfm[i] = 0;
    end
    read_latch      = '0;
    in_reset        = 1'b1;
    fresh           = 1'b0;
    any_clear       = 1'b0;
    restart_now     = 1'b0;
    restart_pending = 1'b0;
    last_write_done = 1'b0;
  endfunction

  // rst_ni has risen: the next cycle has PREADY low and ignores obs_i
  function void release_reset();
    in_reset = 1'b0;
    fresh    = 1'b1;
  endfunction

  // ---- Helpers -----------------------------------------------------------------------

  static function int unsigned bank_of(stk_row_cmd_t cmd);
    return int'(cmd.bank_group) * 4 + int'(cmd.bank);
  endfunction

  static function longint unsigned add_sat32(longint unsigned value, longint unsigned add);
    longint unsigned sum = value + add;
    return (sum > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : sum;
  endfunction

  function int unsigned window_size();
    return 1 << window_log2;
  endfunction

  function void summarize(int unsigned c, int unsigned b);
    int unsigned best = 0;
    int unsigned best_row = 0;
    bit found = 1'b0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (entries[c][b][e].valid && (!found || int'(entries[c][b][e].prog) > best)) begin
        best     = entries[c][b][e].prog;
        best_row = entries[c][b][e].row;
        found    = 1'b1;
      end
    end
    sum_prog[c][b] = best;
    sum_row[c][b]  = best_row;
  endfunction

  // ---- Register reads --------------------------------------------------------------
  // Value of a register as it stands in the current cycle. Returns 0 for an
  // unmapped offset.

  function bit mapped(logic [11:0] addr);
    int unsigned offset = addr;
    if (addr[1:0] != 2'b00) return 1'b0;
    if (offset <= 12'h040) return 1'b1;
    if (offset >= 12'h080 && offset < 12'h080 + 4 * NUM_TEN) return 1'b1;
    if (offset >= 12'h100 && offset < 12'h100 + 16 * NUM_TEN) return (offset & 12'h00C) != 12'h00C;
    if (offset >= 12'h200 && offset < 12'h200 + 64 * NUM_CH) return 1'b1;
    if (offset >= 12'h300 && offset < 12'h300 + 4 * NUM_CH) return 1'b1;
    return 1'b0;
  endfunction

  function logic [31:0] read_value(logic [11:0] addr);
    int unsigned offset = addr;
    logic [31:0] value = '0;
    if (!mapped(addr)) return '0;
    case (offset)
      12'h000: value = RFM_ID_VALUE;
      12'h004: value = 32'(NUM_CH) | (32'(NUM_ENTRIES) << 4) | (32'(NUM_TEN - 1) << 12);
      12'h008: value = 32'(enable);
      12'h00C: begin
        for (int c = 0; c < NUM_CH; c++) begin
          for (int b = 0; b < NUM_BK; b++) value[c] |= out_hold[c][b];
        end
      end
      12'h010: value = 32'(irq_status);
      12'h014: value = 32'(irq_enable);
      12'h018: value = 32'(sat_status);
      12'h01C: value = 32'(tenant_status);
      12'h020: value = imt;
      12'h024: value = mmt;
      12'h028: value = ref_dec;
      12'h02C: value = rfm_dec;
      12'h030: value = threshold;
      12'h034: value = slack;
      12'h038: value = window_log2;
      12'h03C: value = radius;
      12'h040: value = '0;
      default: begin
        if (offset >= 12'h300) begin
          int unsigned c = (offset - 12'h300) / 4;
          for (int b = 0; b < NUM_BK; b++) value[b] = out_hold[c][b];
        end else if (offset >= 12'h200) begin
          int unsigned c = (offset - 12'h200) / 64;
          int unsigned b = ((offset - 12'h200) % 64) / 4;
          value = raa[c][b];
        end else if (offset >= 12'h100) begin
          int unsigned i = (offset - 12'h100) / 16;
          case ((offset - 12'h100) % 16)
            0: value = 32'(snap_act[i]);
            4: value = 32'(snap_rfm[i]);
            default: value = 32'(snap_drfm[i]);
          endcase
        end else begin
          value = 32'(drfm_limit[(offset-12'h080)/4]);
        end
      end
    endcase
    return value;
  endfunction

  // ---- Register writes -------------------------------------------------------------
  // Legality is judged on the written field and the registers as they stand

  function write_verdict_e judge_write(logic [11:0] addr, logic [31:0] data);
    int unsigned offset = addr;
    if (!mapped(addr)) return WRITE_UNMAPPED;
    case (offset)
      12'h000, 12'h004, 12'h00C: return WRITE_RO;
      12'h020: begin
        if (data[15:0] == 0) return WRITE_IMT_ZERO;
        if (int'(data[15:0]) > mmt) return WRITE_IMT_ABOVE_MMT;
      end
      12'h024: begin
        if (data[15:0] == 0) return WRITE_MMT_ZERO;
        if (int'(data[15:0]) < imt) return WRITE_MMT_BELOW_IMT;
        if (int'(data[15:0]) > int'(RAA_STACK_LIMIT)) return WRITE_MMT_ABOVE_LIMIT;
      end
      12'h02C: if (data[15:0] == 0) return WRITE_RFM_DEC_ZERO;
      12'h030: if (data[15:0] == 0) return WRITE_THRESHOLD_ZERO;
      12'h038: begin
        if (enable) return WRITE_WINDOW_ENABLED;
        if (int'(data[3:0]) > ROW_W) return WRITE_WINDOW_ROW_BITS;
      end
      12'h03C: begin
        if (enable) return WRITE_RADIUS_ENABLED;
        if (data[1:0] == 0) return WRITE_RADIUS_ZERO;
        if (data[1:0] == 3) return WRITE_RADIUS_THREE;
      end
      default: begin
        if (offset >= 12'h100) return WRITE_RO;
      end
    endcase
    return WRITE_OK;
  endfunction

  // ---- APB response of the current cycle ---------------------------------------------

  function apb_expect_t respond(stk_apb_req_t apb);
    apb_expect_t expect_rsp;
    bit access = apb.psel && apb.penable;
    expect_rsp             = '0;
    expect_rsp.pready      = !in_reset && !fresh;
    expect_rsp.check_error = 1'b1;
    if (access) begin
      if (!expect_rsp.pready) begin
        expect_rsp.check_error = 1'b0;
      end else if (apb.pwrite) begin
        expect_rsp.error = judge_write(apb.paddr[11:0], apb.pwdata) != WRITE_OK;
      end else begin
        expect_rsp.error      = !mapped(apb.paddr[11:0]);
        expect_rsp.check_data = !expect_rsp.error;
        expect_rsp.data       = read_latch;
      end
    end
    return expect_rsp;
  endfunction

  // irq_o has no stage of its own after the registers
  function bit irq();
    return |(irq_status & irq_enable);
  endfunction

  // ---- Table update of one command ---------------------------------------------------
  // Returns the DRFM trigger and the estimate saturation of an ACT

  function void table_update(int unsigned c, stk_rfm_obs_t obs, output bit drfm_trigger,
                             output bit est_saturated);
    int unsigned b = bank_of(obs.cmd);
    int unsigned row = obs.cmd.addr[ROW_W-1:0];
    int hit = -1;
    int free_entry = -1;
    int smallest = 0;
    int unsigned old_prog = 0;
    int unsigned new_prog;
    int unsigned old_est;
    int unsigned new_est;

    drfm_trigger  = 1'b0;
    est_saturated = 1'b0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      if (entries[c][b][e].valid && int'(entries[c][b][e].row) == row) hit = e;
    end

    if (obs.cmd.op == ROW_DRFM) begin
      if (hit >= 0) entries[c][b][hit].prog = '0;
      summarize(c, b);
      return;
    end

    // 1. Hit
    if (hit >= 0) begin
      old_prog = entries[c][b][hit].prog;
      old_est  = entries[c][b][hit].est;
      new_est  = (old_est == EST_LIMIT) ? old_est : old_est + 1;
      new_prog = (old_prog == PROG_LIMIT) ? old_prog : old_prog + 1;
      entries[c][b][hit].est  = EST_W'(new_est);
      entries[c][b][hit].prog = PROG_W'(new_prog);
    end else begin
      for (int e = NUM_ENTRIES - 1; e >= 0; e--) begin
        if (!entries[c][b][e].valid) free_entry = e;
      end

      // 2. Free entry
      if (free_entry >= 0) begin
        old_est  = 0;
        new_est  = 1;
        new_prog = 1;
        entries[c][b][free_entry] = '{valid: 1'b1, row: ROW_W'(row), est: EST_W'(1), prog: PROG_W'(1)};

      // 3. Replace the smallest estimate
      end else begin
        for (int e = 1; e < NUM_ENTRIES; e++) begin
          if (entries[c][b][e].est < entries[c][b][smallest].est) smallest = e;
        end
        old_est  = entries[c][b][smallest].est;
        new_est  = (old_est == EST_LIMIT) ? old_est : old_est + 1;
        new_prog = 1;
        entries[c][b][smallest] = '{
            valid: 1'b1,
            row: ROW_W'(row),
            est: EST_W'(new_est),
            prog: PROG_W'(1)
        };
        cov_evictions++;
      end
    end

    // A row that enters the table starts from no progress
    drfm_trigger  = (old_prog < threshold) && (new_prog >= threshold);
    if (drfm_trigger && hit < 0 && free_entry < 0) cov_takeover_triggers++;
    est_saturated = (old_est < EST_LIMIT) && (new_est == EST_LIMIT);
    summarize(c, b);
  endfunction

  // A refresh that finds the count at W - 1 completes the window
  function void count_refresh(int unsigned c, int unsigned b);
    if (ref_count[c][b] == window_size() - 1) begin
      ref_count[c][b] = 0;
      clear_table(c, b);
    end else begin
      ref_count[c][b]++;
    end
  endfunction

  function void clear_table(int unsigned c, int unsigned b);
    bit loaded = 1'b0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      loaded |= entries[c][b][e].valid;
      entries[c][b][e] = '0;
    end
    sum_prog[c][b]  = 0;
    sum_row[c][b]   = 0;
    clear_now[c][b] = 1'b1;
    any_clear       = 1'b1;
    cov_clears++;
    if (loaded) cov_clears_loaded++;
  endfunction

  // ---- One clock edge ------------------------------------------------------------------
  // Moves the model from the cycle whose inputs are given to the next one

  function void step(stk_rfm_obs_t obs_in[NUM_CH], stk_apb_req_t apb);
    stk_rfm_obs_t    obs            [NUM_CH];
    bit              act            [NUM_CH];
    bit              rfm_trigger    [NUM_CH];
    bit              drfm_trigger   [NUM_CH];
    bit              raa_saturated  [NUM_CH];
    bit              est_saturated  [NUM_CH];
    stk_tenant_t     act_tenant     [NUM_CH];
    stk_tenant_t     drfm_tenant    [NUM_CH];
    int unsigned     prev_prog      [NUM_CH] [NUM_BK];
    int unsigned     prev_row       [NUM_CH] [NUM_BK];
    stk_rfm_req_t    next_req       [NUM_CH] [NUM_BK];
    bit              next_hold      [NUM_CH] [NUM_BK];
    longint unsigned events_act     [NUM_TEN];
    longint unsigned events_rfm     [NUM_TEN];
    longint unsigned events_drfm    [NUM_TEN];
    bit              access;
    bit              write_done;
    bit              count_clear;
    bit              count_snapshot;
    bit [IRQ_BITS-1:0] irq_set;
    bit [7:0]        sat_set;
    bit [NUM_TEN-1:0] tenant_set;
    int unsigned     threshold_slack = threshold + slack;
    write_verdict_e  verdict = WRITE_OK;
    logic [11:0]     offset;

    // Setup phase: the value as it stands in this cycle, before its commands
    if (apb.psel && !apb.penable) read_latch = read_value(apb.paddr[11:0]);
    foreach (clear_now[c, b]) clear_now[c][b] = 1'b0;
    any_clear       = 1'b0;
    last_write_done = 1'b0;
    restart_now     = restart_pending;
    restart_pending = 1'b0;

    for (int c = 0; c < NUM_CH; c++) begin
      obs[c] = fresh ? stk_rfm_obs_t'('0) : obs_in[c];
      if (!obs[c].cmd.valid) obs[c] = '0;
      act[c]           = 1'b0;
      rfm_trigger[c]   = 1'b0;
      drfm_trigger[c]  = 1'b0;
      raa_saturated[c] = 1'b0;
      est_saturated[c] = 1'b0;
      act_tenant[c]    = obs[c].tenant;
      drfm_tenant[c]   = pend_obs[c].tenant;
    end

    // 1. Table update of the previous cycle's command
    for (int c = 0; c < NUM_CH; c++) begin
      if (pend_valid[c]) begin
        table_update(c, pend_obs[c], drfm_trigger[c], est_saturated[c]);
        if (obs[c].cmd.valid && (obs[c].cmd.op inside {ROW_ACT, ROW_DRFM}) &&
            bank_of(obs[c].cmd) == bank_of(pend_obs[c].cmd)) begin
          cov_forwards++;
        end
      end
    end
    foreach (prev_prog[c, b]) begin
      prev_prog[c][b] = sum_prog[c][b];
      prev_row[c][b]  = sum_row[c][b];
    end

    // 2. Counts of this cycle's command
    for (int c = 0; c < NUM_CH; c++) begin
      if (obs[c].cmd.valid) begin
        int unsigned b = bank_of(obs[c].cmd);
        case (obs[c].cmd.op)
          ROW_ACT: begin
            int unsigned old = raa[c][b];
            raa[c][b]        = (old == RAA_LIMIT) ? old : old + 1;
            act[c]           = 1'b1;
            rfm_trigger[c]   = (old < imt) && (raa[c][b] >= imt);
            raa_saturated[c] = (old < RAA_LIMIT) && (raa[c][b] == RAA_LIMIT);
          end
          ROW_REFAB: begin
            for (int k = 0; k < NUM_BK; k++) raa[c][k] = (raa[c][k] > ref_dec) ? raa[c][k] - ref_dec : 0;
          end
          ROW_REFPB: raa[c][b] = (raa[c][b] > ref_dec) ? raa[c][b] - ref_dec : 0;
          ROW_RFM: raa[c][b] = (raa[c][b] > rfm_dec) ? raa[c][b] - rfm_dec : 0;
          default: ;
        endcase
      end
    end

    // 3. Candidates, requests and holds
    for (int c = 0; c < NUM_CH; c++) begin
      for (int b = 0; b < NUM_BK; b++) begin
        stk_rfm_req_t candidate = '0;
        bit drfm_here = obs[c].cmd.valid && obs[c].cmd.op == ROW_DRFM && bank_of(obs[c].cmd) == b;
        bit named = 1'b0;
        bit withdrawn;
        if (drfm_here) begin
          candidate = '0;
        end else if (raa[c][b] >= mmt) begin
          candidate.kind = RFM_REQ_RFM;
        end else if (enable && prev_prog[c][b] >= threshold_slack) begin
          candidate.kind = RFM_REQ_DRFM;
          candidate.row  = ROW_W'(prev_row[c][b]);
        end else if (raa[c][b] >= imt) begin
          candidate.kind = RFM_REQ_RFM;
        end else if (enable && prev_prog[c][b] >= threshold) begin
          candidate.kind = RFM_REQ_DRFM;
          candidate.row  = ROW_W'(prev_row[c][b]);
        end
        if (obs[c].cmd.valid && bank_of(obs[c].cmd) == b) begin
          named = (out_req[c][b].kind == RFM_REQ_RFM && obs[c].cmd.op == ROW_RFM) ||
              (out_req[c][b].kind == RFM_REQ_DRFM && obs[c].cmd.op == ROW_DRFM &&
               obs[c].cmd.addr[ROW_W-1:0] == out_req[c][b].row);
        end
        withdrawn = out_req[c][b].kind == RFM_REQ_DRFM && !enable;
        hold_by_count[c][b] = raa[c][b] >= mmt;
        hold_by_table[c][b] = enable && prev_prog[c][b] >= threshold_slack;
        next_hold[c][b]     = hold_by_count[c][b] || hold_by_table[c][b];
        if (out_req[c][b].kind != RFM_REQ_NONE && !named && !withdrawn) begin
          next_req[c][b] = out_req[c][b];
        end else begin
          next_req[c][b] = candidate;
        end

        // Coverage
        if (hold_by_count[c][b]) cov_hold_count++;
        if (hold_by_table[c][b]) cov_hold_table++;
        if (withdrawn && !named) cov_drfm_withdrawn++;
        if (next_hold[c][b] && !enable) cov_hold_disabled++;
        if (drfm_here && next_hold[c][b] && next_req[c][b].kind == RFM_REQ_NONE) begin
          cov_held_none_after_drfm++;
        end
      end
    end

    // 4. Window restart, then the refresh counts and clears of this cycle's
    // command, table command kept
    if (restart_now) begin
      foreach (ref_count[c, k]) begin
        bit loaded = 1'b0;
        for (int e = 0; e < NUM_ENTRIES; e++) loaded |= entries[c][k][e].valid;
        if (loaded) cov_restarts_loaded++;
        ref_count[c][k] = 0;
        clear_table(c, k);
      end
    end
    for (int c = 0; c < NUM_CH; c++) begin
      pend_valid[c] = 1'b0;
      if (obs[c].cmd.valid) begin
        int unsigned b = bank_of(obs[c].cmd);
        case (obs[c].cmd.op)
          ROW_REFAB: for (int k = 0; k < NUM_BK; k++) count_refresh(c, k);
          ROW_REFPB: count_refresh(c, b);
          ROW_ACT, ROW_DRFM: begin
            pend_valid[c] = 1'b1;
            pend_obs[c]   = obs[c];
          end
          default: ;
        endcase
      end
    end

    // 5. Tenant events of this cycle
    foreach (events_act[i]) begin
      events_act[i]  = 0;
      events_rfm[i]  = 0;
      events_drfm[i] = 0;
    end
    irq_set    = '0;
    sat_set    = '0;
    tenant_set = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (act[c]) events_act[act_tenant[c]]++;
      if (rfm_trigger[c]) begin
        events_rfm[act_tenant[c]]++;
        cov_rfm_triggers++;
      end
      if (drfm_trigger[c]) begin
        events_drfm[drfm_tenant[c]]++;
        cov_drfm_triggers++;
      end
      if (raa_saturated[c]) begin
        sat_set[c] = 1'b1;
        irq_set[IRQ_RAA_SATURATED] = 1'b1;
        cov_raa_saturated++;
      end
      if (est_saturated[c]) begin
        sat_set[4+c] = 1'b1;
        irq_set[IRQ_TRACK_SATURATED] = 1'b1;
        cov_est_saturated++;
      end
    end

    // 6. APB transfer of this cycle
    access     = apb.psel && apb.penable && !in_reset && !fresh;
    offset     = apb.paddr[11:0];
    write_done = 1'b0;
    if (access && apb.pwrite) begin
      verdict         = judge_write(offset, apb.pwdata);
      write_done      = verdict == WRITE_OK;
      last_verdict    = verdict;
      last_write_done = 1'b1;
      last_write_addr = offset;
      cov_verdict[verdict]++;
    end
    count_snapshot = write_done && offset == RFM_CNT_CTRL && apb.pwdata[0];
    count_clear    = count_snapshot && apb.pwdata[1];

    // DRFM limits, judged on the count with this cycle's triggers
    for (int i = 0; i < NUM_TEN; i++) begin
      longint unsigned base = count_clear ? 0 : live_drfm[i];
      if (events_drfm[i] > 0 && add_sat32(base, events_drfm[i]) > drfm_limit[i]) begin
        tenant_set[i] = 1'b1;
        irq_set[IRQ_TENANT_LIMIT] = 1'b1;
        cov_tenant_limit++;
      end
    end

    // Counts, snapshot and clear
    for (int i = 0; i < NUM_TEN; i++) begin
      if (count_snapshot) begin
        snap_act[i]  = live_act[i];
        snap_rfm[i]  = live_rfm[i];
        snap_drfm[i] = live_drfm[i];
      end
      if (count_clear) begin
        live_act[i]  = 0;
        live_rfm[i]  = 0;
        live_drfm[i] = 0;
      end
      live_act[i]  = add_sat32(live_act[i], events_act[i]);
      live_rfm[i]  = add_sat32(live_rfm[i], events_rfm[i]);
      live_drfm[i] = add_sat32(live_drfm[i], events_drfm[i]);
    end

    // Status bits: an event in the cycle of a clearing write wins
    if (write_done && offset == RFM_IRQ_STATUS) irq_status &= ~apb.pwdata[IRQ_BITS-1:0];
    if (write_done && offset == RFM_SAT_STATUS) sat_status &= ~apb.pwdata[7:0];
    if (write_done && offset == RFM_TENANT_STATUS) tenant_status &= ~apb.pwdata[NUM_TEN-1:0];
    irq_status |= irq_set;
    sat_status |= sat_set;
    tenant_status |= tenant_set;

    // Register writes
    if (write_done) begin
      case (offset)
        RFM_CTRL:            enable = apb.pwdata[0];
        RFM_IRQ_ENABLE:      irq_enable = apb.pwdata[IRQ_BITS-1:0];
        RFM_RAA_IMT:         imt = apb.pwdata[15:0];
        RFM_RAA_MMT:         mmt = apb.pwdata[15:0];
        RFM_RAA_REF_DEC:     ref_dec = apb.pwdata[15:0];
        RFM_RAA_RFM_DEC:     rfm_dec = apb.pwdata[15:0];
        RFM_TRACK_THRESHOLD: threshold = apb.pwdata[15:0];
        RFM_TRACK_SLACK:     slack = apb.pwdata[7:0];
        RFM_TRACK_WINDOW: begin
          window_log2     = apb.pwdata[3:0];
          restart_pending = 1'b1;
        end
        RFM_BLAST_RADIUS:    radius = apb.pwdata[1:0];
        default: begin
          if (offset >= RFM_DRFM_LIMIT && offset < RFM_DRFM_LIMIT + 4 * NUM_TEN) begin
            drfm_limit[(offset-RFM_DRFM_LIMIT)/4] = apb.pwdata;
          end
        end
      endcase
    end

    // 7. Registered outputs
    foreach (out_req[c, b]) begin
      out_req[c][b]  = next_req[c][b];
      out_hold[c][b] = next_hold[c][b];
    end
    fresh = 1'b0;
  endfunction

endclass
