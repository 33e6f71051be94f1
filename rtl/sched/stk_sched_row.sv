// ============================================================================
// stk_sched_row.sv
// Row command picker with one-cycle lookahead
// ============================================================================

module stk_sched_row
  import stk_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            issue_enable_i,
    // bank state and readiness
    input  stk_bank_state_t                 bank_state_i   [NUM_BANKS],
    input  stk_bank_ready_t                 ready_now_i    [NUM_BANKS],
    input  stk_bank_ready_t                 ready_next_i   [NUM_BANKS],
    input  stk_chan_ready_t                 chan_now_i,
    input  stk_chan_ready_t                 chan_next_i,
    input  stk_ref_req_t                    ref_req_i,
    input  logic            [          7:0] idle_close_i,
    // queue summary
    input  logic                            queue_pending_i,
    input  logic            [NUM_BANKS-1:0] bank_pending_i,
    input  logic            [NUM_BANKS-1:0] bank_hit_i,
    // oldest entry that needs a row command
    input  logic                            entry_valid_i,
    input  logic            [BANK_ID_W-1:0] entry_bank_i,
    input  logic            [    ROW_W-1:0] entry_row_i,
    input  logic                            entry_pass_i,
    // issued command and its effect
    output stk_row_cmd_t                    row_cmd_o,
    output logic                            act_fire_o,
    output logic            [BANK_ID_W-1:0] act_bank_o,
    output logic            [    ROW_W-1:0] act_row_o,
    output logic            [NUM_BANKS-1:0] close_o,
    output logic                            pass_fire_o,
    output logic                            act_chosen_o,
    // bank masks for the pickers
    output logic            [NUM_BANKS-1:0] col_block_o,
    output logic            [NUM_BANKS-1:0] pick_block_o
);

  localparam int unsigned IDLE_W = 8;

  typedef struct packed {
    logic                 valid;
    stk_row_op_e          op;
    logic [BANK_ID_W-1:0] bank;
    logic [ROW_W-1:0]     row;
    logic                 pass;
  } row_choice_t;

  row_choice_t                 cmd_q;
  logic                        unused_power_ready;
  row_choice_t                 cmd_next;

  logic        [NUM_BANKS-1:0] bank_open;
  logic                        any_open;
  logic                        cmd_all_bank;
  logic        [NUM_BANKS-1:0] cmd_bank_mask;
  logic        [NUM_BANKS-1:0] ref_banks;
  logic        [NUM_BANKS-1:0] urgent_banks;

  // ---- Bank views ------------------------------------------------------------

  // Mode-register and power commands are not issued here.
  assign unused_power_ready = ^{chan_now_i.mrs, chan_now_i.pde, chan_now_i.pdx, chan_now_i.sre,
                                chan_now_i.srx, chan_next_i.mrs, chan_next_i.pde,
                                chan_next_i.pdx, chan_next_i.sre, chan_next_i.srx,
                                chan_next_i.prea.slot, chan_next_i.refab.slot};

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      bank_open[b] = bank_state_i[b].open;
    end
  end

  assign any_open = |bank_open;

  assign cmd_all_bank = cmd_q.valid && (cmd_q.op == ROW_PREA || cmd_q.op == ROW_REFAB);

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      cmd_bank_mask[b] = cmd_all_bank || (cmd_q.valid && (32'(cmd_q.bank) == b));
      ref_banks[b]     = ref_req_i.valid && (!ref_req_i.per_bank || (32'(ref_req_i.bank) == b));
      urgent_banks[b]  = ref_banks[b] && ref_req_i.urgent;
    end
  end

  // The column picker skips every bank that this cycle's row command closes
  // or refreshes, whether or not the command turns out to be legal. Its
  // urgent-refresh mask is registered to keep the refresh request off the
  // column path, so a column command can still issue in the first urgent cycle.
  logic [NUM_BANKS-1:0] urgent_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_col_q <= '0;
    end else begin
      urgent_col_q <= urgent_banks;
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      col_block_o[b] = urgent_col_q[b] || cmd_all_bank ||
          (cmd_q.valid && (cmd_q.op == ROW_PRE || cmd_q.op == ROW_REFPB) &&
           (32'(cmd_q.bank) == b));
    end
  end

  assign pick_block_o = cmd_bank_mask | urgent_banks;

  // ---- Issue of the registered command ---------------------------------------

  logic              legal_now;
  logic [SLOT_W-1:0] slot_now;
  logic              fire;
  logic              cmd_open;

  assign cmd_open = bank_open[cmd_q.bank];

  always_comb begin
    legal_now = 1'b0;
    slot_now  = '0;
    unique case (cmd_q.op)
      ROW_ACT: begin
        legal_now = ready_now_i[cmd_q.bank].act.ok && !cmd_open && !urgent_banks[cmd_q.bank];
        slot_now  = ready_now_i[cmd_q.bank].act.slot;
      end
      ROW_PRE: begin
        legal_now = ready_now_i[cmd_q.bank].pre.ok && cmd_open;
        slot_now  = ready_now_i[cmd_q.bank].pre.slot;
      end
      ROW_PREA: begin
        legal_now = chan_now_i.prea.ok && any_open;
        slot_now  = chan_now_i.prea.slot;
      end
      ROW_REFAB: begin
        legal_now = chan_now_i.refab.ok && !any_open && ref_req_i.valid && !ref_req_i.per_bank;
        slot_now  = chan_now_i.refab.slot;
      end
      ROW_REFPB: begin
        legal_now = ready_now_i[cmd_q.bank].refpb.ok && !cmd_open && ref_req_i.valid &&
            ref_req_i.per_bank && (ref_req_i.bank == cmd_q.bank);
        slot_now = ready_now_i[cmd_q.bank].refpb.slot;
      end
      default: begin
        legal_now = 1'b0;
        slot_now  = '0;
      end
    endcase
  end

  assign fire = cmd_q.valid && issue_enable_i && legal_now;

  always_comb begin
    row_cmd_o            = '0;
    row_cmd_o.valid      = fire;
    row_cmd_o.op         = fire ? cmd_q.op : ROW_NOP;
    row_cmd_o.bank_group = cmd_q.bank[BANK_ID_W-1:BA_W];
    row_cmd_o.bank       = cmd_q.bank[BA_W-1:0];
    row_cmd_o.addr       = CMD_ADDR_W'(cmd_q.row);
    row_cmd_o.slot       = slot_now;
  end

  assign act_fire_o = fire && (cmd_q.op == ROW_ACT);
  assign pass_fire_o = fire && cmd_q.pass;
  assign act_chosen_o = cmd_q.valid && (cmd_q.op == ROW_ACT);
  assign act_bank_o = cmd_q.bank;
  assign act_row_o = cmd_q.row;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      close_o[b] = fire && ((cmd_q.op == ROW_PREA) ||
                            ((cmd_q.op == ROW_PRE) && (32'(cmd_q.bank) == b)));
    end
  end

  // ---- Idle row timers -------------------------------------------------------

  logic [IDLE_W-1:0] idle_count_q[NUM_BANKS];
  logic [NUM_BANKS-1:0] idle_expired;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        idle_count_q[b] <= '0;
      end
    end else begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (!bank_open[b] || bank_hit_i[b]) begin
          idle_count_q[b] <= '0;
        end else if (idle_count_q[b] != '1) begin
          idle_count_q[b] <= idle_count_q[b] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      idle_expired[b] = (idle_close_i != '0) && (idle_count_q[b] >= idle_close_i) &&
          bank_open[b] && !bank_hit_i[b] && ready_next_i[b].pre.ok && !cmd_bank_mask[b] &&
          !urgent_banks[b];
    end
  end

  // ---- Refresh choice --------------------------------------------------------
  // A refresh that is not urgent goes ahead only while its banks hold no
  // queued work. An urgent one closes its banks and then refreshes.

  logic                        ref_go;
  logic                        ref_choose;
  row_choice_t                 ref_choice;
  logic        [BANK_ID_W-1:0] ref_bank;

  assign ref_bank = ref_req_i.bank;
  assign ref_go   = ref_req_i.valid && (ref_req_i.urgent ||
      (ref_req_i.per_bank ? !bank_pending_i[ref_bank] : !queue_pending_i));

  always_comb begin
    ref_choice      = '0;
    ref_choice.bank = ref_bank;
    ref_choose      = 1'b0;
    if (!ref_req_i.per_bank) begin
      if (any_open) begin
        ref_choice.op = ROW_PREA;
        ref_choose    = !cmd_q.valid && chan_next_i.prea.ok;
      end else begin
        ref_choice.op = ROW_REFAB;
        ref_choose    = !cmd_q.valid && chan_next_i.refab.ok;
      end
    end else if (bank_open[ref_bank]) begin
      ref_choice.op = ROW_PRE;
      ref_choose    = !cmd_bank_mask[ref_bank] && ready_next_i[ref_bank].pre.ok;
    end else begin
      ref_choice.op = ROW_REFPB;
      ref_choose    = !cmd_bank_mask[ref_bank] && ready_next_i[ref_bank].refpb.ok;
    end
    ref_choice.valid = ref_go && ref_choose;
  end

  // ---- Idle close choice -----------------------------------------------------

  logic                 idle_choose;
  logic [BANK_ID_W-1:0] idle_bank;

  always_comb begin
    idle_choose = 1'b0;
    idle_bank   = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (idle_expired[b]) begin
        idle_choose = 1'b1;
        idle_bank   = BANK_ID_W'(b);
      end
    end
  end

  // ---- Next command ----------------------------------------------------------
  // An all-bank refresh that is ready to go keeps every other choice out, so
  // the command register empties and the all-bank command can be chosen.

  always_comb begin
    cmd_next = '0;
    if (!issue_enable_i) begin
      cmd_next = '0;
    end else if (ref_choice.valid) begin
      cmd_next = ref_choice;
    end else if (ref_go && !ref_req_i.per_bank) begin
      cmd_next = '0;
    end else if (entry_valid_i) begin
      cmd_next.valid = 1'b1;
      cmd_next.op    = bank_open[entry_bank_i] ? ROW_PRE : ROW_ACT;
      cmd_next.bank  = entry_bank_i;
      cmd_next.row   = entry_row_i;
      cmd_next.pass  = entry_pass_i;
    end else if (idle_choose) begin
      cmd_next.valid = 1'b1;
      cmd_next.op    = ROW_PRE;
      cmd_next.bank  = idle_bank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
    end else begin
      cmd_q <= cmd_next;
    end
  end

  // ---- Assertions ------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_issue_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_cmd_o.valid |-> issue_enable_i);
  a_act_not_urgent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) act_fire_o |-> !urgent_banks[act_bank_o]);
  a_act_closed_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) act_fire_o |-> !bank_open[act_bank_o]);
  a_pre_open_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fire && (cmd_q.op == ROW_PRE)) |-> bank_open[cmd_q.bank]);
  a_refpb_closed_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fire && (cmd_q.op == ROW_REFPB)) |-> !bank_open[cmd_q.bank]);
  a_entry_not_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_i |-> !pick_block_o[entry_bank_i]);
  a_choice_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_q.valid |-> cmd_q.op inside {ROW_ACT, ROW_PRE, ROW_PREA, ROW_REFAB, ROW_REFPB});
`endif

endmodule
