// ============================================================================
// tb_rfm_standin.svh
// Stand-in channel that serves the unit's requests
// ============================================================================

class rfm_standin;
  int unsigned     chan;
  rfm_stack        stack;

  // ---- Bank state -------------------------------------------------------------

  bit              open_bank   [NUM_BK];
  longint          last_act    [NUM_BK];
  longint          last_busy   [NUM_BK];
  bit              hold_prev   [NUM_BK];
  stk_rfm_req_t    seen        [NUM_BK];
  longint          due         [NUM_BK];
  bit              closing     [NUM_BK];
  int unsigned     owed        [NUM_BK];
  bit              owing;
  int unsigned     rotate;

  // ---- Settings -----------------------------------------------------------------

  int unsigned     act_percent;
  int unsigned     short_delay;
  int unsigned     long_percent;
  int unsigned     long_min;
  int unsigned     long_max;
  int unsigned     refab_period;
  int unsigned     refpb_period;
  int unsigned     noise_percent;
  int unsigned     min_spacing;
  bit              ignore_hold;
  bit              ignore_table;
  bit              serve_blocked[NUM_BK];
  bit              act_blocked  [NUM_BK];
  int              tenant_fixed;
  int unsigned     tenant_span;

  // ---- Row pattern ------------------------------------------------------------------
  // random_percent of the ACTs go to a random bank and a row below row_span,
  // the rest to the aggressors of the hammered banks in turn.

  int unsigned     random_percent;
  int unsigned     row_span;
  int unsigned     hammer_banks[$];
  int unsigned     hammer_rows [NUM_BK] [$];
  int unsigned     hammer_next [NUM_BK];
  int unsigned     hammer_turn;

  // ---- Refresh state ----------------------------------------------------------------

  longint          next_refab;
  longint          next_refpb;
  bit              refab_pending;
  int              refpb_bank;

  // ---- Counts -----------------------------------------------------------------------

  longint unsigned served_rfm;
  longint unsigned served_drfm;
  longint unsigned issued      [16];

  function new(int unsigned chan, rfm_stack stack);
    this.chan  = chan;
    this.stack = stack;
    foreach (issued[i]) issued[i] = 0;
    ignore_hold  = 1'b0;
    ignore_table = 1'b0;
    owing       = 1'b0;
    rotate      = 0;
    served_rfm  = 0;
    served_drfm = 0;
    foreach (open_bank[b]) begin
      open_bank[b] = 1'b0;
      last_act[b]  = -100;
      last_busy[b] = -100;
      owed[b]      = 0;
    end
    defaults();
    forget_requests();
  endfunction

  function void defaults();
    act_percent    = 70;
    short_delay    = 6;
    long_percent   = 10;
    long_min       = 40;
    long_max       = 400;
    refab_period   = 0;
    refpb_period   = 0;
    noise_percent  = 2;
    min_spacing    = 3;
    tenant_fixed   = -1;
    tenant_span    = NUM_TEN;
    random_percent = 100;
    row_span       = 64;
    hammer_banks.delete();
    foreach (hammer_rows[b]) begin
      hammer_rows[b].delete();
      hammer_next[b]   = 0;
      serve_blocked[b] = 1'b0;
      act_blocked[b]   = 1'b0;
    end
    hammer_turn   = 0;
    refab_pending = 1'b0;
    refpb_bank    = -1;
    next_refab    = 0;
    next_refpb    = 0;
  endfunction

  function void forget_requests();
    foreach (seen[b]) begin
      seen[b]      = '0;
      due[b]       = 0;
      closing[b]   = 1'b0;
      hold_prev[b] = 1'b0;
    end
  endfunction

  // After a reset of the unit every bank gets
  // ceil(RAA_STACK_LIMIT / RAA_RFM_DEC) RFMs before its next ACT
  function void owe_rfms(int unsigned rfm_dec);
    foreach (owed[b]) owed[b] = (int'(RAA_STACK_LIMIT) + rfm_dec - 1) / rfm_dec;
    owing = 1'b1;
    forget_requests();
    refab_pending = 1'b0;
    refpb_bank    = -1;
  endfunction

  function void set_refresh(int unsigned refab, int unsigned refpb, longint now);
    refab_period = refab;
    refpb_period = refpb;
    next_refab   = now + ((refab > 0) ? $urandom_range(refab, 1) : 0);
    next_refpb   = now + ((refpb > 0) ? $urandom_range(refpb, 1) : 0);
  endfunction

  function void hammer(int unsigned bank, int unsigned rows[$]);
    bit listed = 1'b0;
    foreach (hammer_banks[i]) listed |= hammer_banks[i] == bank;
    if (!listed) hammer_banks.push_back(bank);
    hammer_rows[bank] = rows;
    hammer_next[bank] = 0;
  endfunction

  function int unsigned draw_delay();
    if ($urandom_range(99, 0) < long_percent) return $urandom_range(long_max, long_min);
    return $urandom_range(short_delay, 0);
  endfunction

  function stk_tenant_t draw_tenant();
    if (tenant_fixed >= 0) return stk_tenant_t'(tenant_fixed);
    return stk_tenant_t'($urandom_range(tenant_span - 1, 0));
  endfunction

  // ---- Command builders ------------------------------------------------------------

  static function stk_rfm_obs_t command(stk_row_op_e op, int unsigned bank, int unsigned addr);
    stk_rfm_obs_t obs = '0;
    obs.cmd.valid      = 1'b1;
    obs.cmd.op         = op;
    obs.cmd.bank_group = BG_W'(bank / 4);
    obs.cmd.bank       = BA_W'(bank % 4);
    obs.cmd.addr       = CMD_ADDR_W'(addr);
    obs.cmd.slot       = SLOT_W'($urandom_range(3, 0));
    return obs;
  endfunction

  function bit can_act(int unsigned b, longint now);
    if ((hold_prev[b] && !ignore_hold && !ignore_table) || owed[b] > 0 || closing[b] ||
        act_blocked[b]) begin
      return 1'b0;
    end
    if (ignore_table && stack.raa[chan*NUM_BK+b] >= stack.limit[chan*NUM_BK+b]) return 1'b0;
    if (refab_pending || refpb_bank == int'(b)) return 1'b0;
    if (now - last_act[b] < longint'(min_spacing)) return 1'b0;
    if (now - last_busy[b] < longint'(min_spacing)) return 1'b0;
    return 1'b1;
  endfunction

  // Closes the bank first, then issues the command
  function stk_rfm_obs_t closed_command(stk_row_op_e op, int unsigned b, int unsigned addr);
    if (open_bank[b]) begin
      closing[b] = 1'b1;
      return command(ROW_PRE, b, 0);
    end
    return command(op, b, addr);
  endfunction

  function stk_rfm_obs_t serve(int unsigned b, stk_rfm_req_t request);
    if (request.kind == RFM_REQ_RFM) return closed_command(ROW_RFM, b, 0);
    return closed_command(ROW_DRFM, b, request.row);
  endfunction

  // ---- One cycle ----------------------------------------------------------------------
  // req and hold are the unit's outputs in this cycle

  function stk_rfm_obs_t decide(longint now, stk_rfm_req_t req[NUM_BK], bit hold[NUM_BK]);
    stk_rfm_obs_t obs = '0;
    bit any_request = 1'b0;
    bit any_hold = 1'b0;

    // New requests get a service time
    for (int b = 0; b < NUM_BK; b++) begin
      any_request |= req[b].kind != RFM_REQ_NONE;
      any_hold |= hold[b];
      if (req[b].kind == RFM_REQ_NONE) begin
        seen[b]    = '0;
        closing[b] = 1'b0;
      end else if (req[b] != seen[b]) begin
        seen[b] = req[b];
        due[b]  = now + draw_delay();
      end
    end
    rotate = (rotate + 1) % NUM_BK;

    // 1. RFMs owed after a reset
    if (owing) begin
      for (int i = 0; i < NUM_BK; i++) begin
        int unsigned b = (rotate + i) % NUM_BK;
        if (owed[b] > 0) return closed_command(ROW_RFM, b, 0);
      end
      owing = 1'b0;
    end

    // A stand-in that ignores the unit serves nothing
    if (ignore_hold) begin
      any_hold    = 1'b0;
      any_request = 1'b0;
    end

    // A stand-in that ignores the table serves no DRFM, and keeps the
    // stack's count legal with RFMs of its own
    if (ignore_table) begin
      for (int b = 0; b < NUM_BK; b++) begin
        if (stack.raa[chan*NUM_BK+b] >= stack.limit[chan*NUM_BK+b]) return closed_command(ROW_RFM, b, 0);
      end
    end

    // 2. Held banks
    for (int i = 0; i < NUM_BK && any_hold; i++) begin
      int unsigned b = (rotate + i) % NUM_BK;
      if (ignore_table && req[b].kind == RFM_REQ_DRFM) continue;
      if (hold[b] && req[b].kind != RFM_REQ_NONE) return serve(b, req[b]);
    end

    // 3. All-bank refresh
    if (refab_period > 0 && now >= next_refab) refab_pending = 1'b1;
    if (refab_pending) begin
      bit any_open = 1'b0;
      foreach (open_bank[b]) any_open |= open_bank[b];
      if (any_open) return command(ROW_PREA, 0, 0);
      return command(ROW_REFAB, 0, 0);
    end

    // 4. Requests whose time has come
    for (int i = 0; i < NUM_BK && any_request; i++) begin
      int unsigned b = (rotate + i) % NUM_BK;
      if (ignore_table && req[b].kind == RFM_REQ_DRFM) continue;
      if (req[b].kind != RFM_REQ_NONE && now >= due[b] && !serve_blocked[b]) return serve(b, req[b]);
    end

    // 5. Per-bank refresh
    if (refpb_period > 0 && now >= next_refpb && refpb_bank < 0) refpb_bank = $urandom_range(NUM_BK - 1, 0);
    if (refpb_bank >= 0) return closed_command(ROW_REFPB, refpb_bank, 0);

    // 6. Traffic
    if ($urandom_range(99, 0) < act_percent) begin
      bit from_hammer = hammer_banks.size() > 0 && $urandom_range(99, 0) >= random_percent;
      if (from_hammer) begin
        for (int i = 0; i < hammer_banks.size(); i++) begin
          int unsigned b = hammer_banks[(hammer_turn+i)%hammer_banks.size()];
          if (can_act(b, now) && hammer_rows[b].size() > 0) begin
            int unsigned row = hammer_rows[b][hammer_next[b]];
            hammer_next[b] = (hammer_next[b] + 1) % hammer_rows[b].size();
            hammer_turn    = (hammer_turn + i + 1) % hammer_banks.size();
            obs            = command(ROW_ACT, b, row);
            obs.tenant     = draw_tenant();
            return obs;
          end
        end
      end else begin
        for (int i = 0; i < 4; i++) begin
          int unsigned b = $urandom_range(NUM_BK - 1, 0);
          if (can_act(b, now)) begin
            obs        = command(ROW_ACT, b, $urandom_range(row_span - 1, 0));
            obs.tenant = draw_tenant();
            return obs;
          end
        end
      end
    end

    // 7. Idle: close a bank now and then, or a command the unit ignores
    if ($urandom_range(99, 0) < noise_percent) begin
      stk_row_op_e ops[5] = '{ROW_MRS, ROW_PDE, ROW_PDX, ROW_SRE, ROW_SRX};
      obs = command(ops[$urandom_range(4, 0)], $urandom_range(NUM_BK - 1, 0), $urandom);
      obs.tenant = stk_tenant_t'($urandom_range(7, 0));
      return obs;
    end
    if ($urandom_range(3, 0) == 0) begin
      int unsigned b = $urandom_range(NUM_BK - 1, 0);
      if (open_bank[b]) return command(ROW_PRE, b, 0);
    end
    return obs;
  endfunction

  // ---- Bookkeeping of the issued command ------------------------------------------------

  // A bank takes no ACT in the two cycles after a refresh, RFM or DRFM of it,
  // so that table commands to one bank never come in consecutive cycles
  function void issued_command(longint now, stk_rfm_obs_t obs, stk_rfm_req_t req[NUM_BK],
                               bit hold[NUM_BK]);
    int unsigned b = int'(obs.cmd.bank_group) * 4 + int'(obs.cmd.bank);
    foreach (hold_prev[k]) hold_prev[k] = hold[k];
    if (!obs.cmd.valid) return;
    issued[obs.cmd.op]++;
    if (obs.cmd.op inside {ROW_RFM, ROW_DRFM, ROW_REFPB}) begin
      last_busy[b] = now;
      closing[b]   = 1'b0;
    end
    if (obs.cmd.op == ROW_REFAB) foreach (last_busy[k]) last_busy[k] = now;
    case (obs.cmd.op)
      ROW_ACT: begin
        open_bank[b] = 1'b1;
        last_act[b]  = now;
      end
      ROW_PRE: open_bank[b] = 1'b0;
      ROW_PREA: foreach (open_bank[k]) open_bank[k] = 1'b0;
      ROW_REFAB: begin
        refab_pending = 1'b0;
        next_refab    = now + refab_period;
      end
      ROW_REFPB: begin
        if (refpb_bank == int'(b)) begin
          refpb_bank = -1;
          next_refpb = now + refpb_period;
        end
      end
      ROW_RFM: begin
        if (owed[b] > 0) owed[b]--;
        if (req[b].kind == RFM_REQ_RFM) begin
          served_rfm++;
          seen[b]    = '0;
          closing[b] = 1'b0;
        end
      end
      ROW_DRFM: begin
        if (req[b].kind == RFM_REQ_DRFM && req[b].row == obs.cmd.addr[ROW_W-1:0]) begin
          served_drfm++;
          seen[b]    = '0;
          closing[b] = 1'b0;
        end
      end
      default: ;
    endcase
  endfunction

endclass
