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

  typedef struct packed {
    logic                 valid;
    stk_row_op_e          op;
    logic [BANK_ID_W-1:0] bank;
  } spare_choice_t;

  row_choice_t                   cmd_q;
  logic                          unused_power_ready;
  row_choice_t                   cmd_next;
  spare_choice_t                 spare_q;
  spare_choice_t                 spare_next;

  logic          [NUM_BANKS-1:0] bank_open;
  logic                          any_open;
  logic                          cmd_all_bank;
  logic          [NUM_BANKS-1:0] cmd_bank_mask;
  logic          [NUM_BANKS-1:0] spare_bank_mask;
  logic          [NUM_BANKS-1:0] lane_bank_mask;
  logic          [NUM_BANKS-1:0] ref_banks;
  logic          [NUM_BANKS-1:0] urgent_banks;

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
      cmd_bank_mask[b]   = cmd_all_bank || (cmd_q.valid && (32'(cmd_q.bank) == b));
      spare_bank_mask[b] = spare_q.valid && (32'(spare_q.bank) == b);
      ref_banks[b]       = ref_req_i.valid && (!ref_req_i.per_bank || (32'(ref_req_i.bank) == b));
      urgent_banks[b]    = ref_banks[b] && ref_req_i.urgent;
    end
  end

  assign lane_bank_mask = cmd_bank_mask | spare_bank_mask;

  // The column picker skips every bank that this cycle's row command or spare
  // refresh closes or refreshes, whether or not the command turns out to be
  // legal. The urgent-refresh mask is registered to keep the refresh request
  // off the column path, so a column command can still issue in the first
  // urgent cycle.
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
           (32'(cmd_q.bank) == b)) || spare_bank_mask[b];
    end
  end

  // A registered ACT that its readiness refuses in this cycle cannot issue,
  // so its bank is offered to the row select again. Otherwise an ACT dropped
  // for T_RRD_S, the usual case after an ACT, keeps its own bank out of the
  // next choice and can leave the row lane empty for a cycle.
  logic [NUM_BANKS-1:0] act_refused;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      act_refused[b] = cmd_q.valid && (cmd_q.op == ROW_ACT) && (32'(cmd_q.bank) == b) &&
          !ready_now_i[b].act.ok;
    end
  end

  assign pick_block_o = (lane_bank_mask & ~(act_refused & ~spare_bank_mask)) | urgent_banks;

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

  // ---- Issue of the spare-cycle refresh --------------------------------------
  // A refresh that is not urgent takes the row lane only in a cycle in which
  // the registered command does not issue, so it never displaces an ACT. Its
  // bank must still be the requested one and hold no queued work.

  logic              spare_legal;
  logic [SLOT_W-1:0] spare_slot;
  logic              spare_fire;
  logic              spare_open;
  logic              spare_wanted;

  assign spare_open = bank_open[spare_q.bank];
  assign spare_wanted = ref_req_i.valid && ref_req_i.per_bank && (ref_req_i.bank == spare_q.bank) &&
      !bank_pending_i[spare_q.bank];

  always_comb begin
    if (spare_q.op == ROW_PRE) begin
      spare_legal = ready_now_i[spare_q.bank].pre.ok && spare_open;
      spare_slot  = ready_now_i[spare_q.bank].pre.slot;
    end else begin
      spare_legal = ready_now_i[spare_q.bank].refpb.ok && !spare_open;
      spare_slot  = ready_now_i[spare_q.bank].refpb.slot;
    end
  end

  assign spare_fire = spare_q.valid && issue_enable_i && !fire && spare_wanted && spare_legal;

  always_comb begin
    row_cmd_o = '0;
    if (spare_fire) begin
      row_cmd_o.valid      = 1'b1;
      row_cmd_o.op         = spare_q.op;
      row_cmd_o.bank_group = spare_q.bank[BANK_ID_W-1:BA_W];
      row_cmd_o.bank       = spare_q.bank[BA_W-1:0];
      row_cmd_o.slot       = spare_slot;
    end else begin
      row_cmd_o.valid      = fire;
      row_cmd_o.op         = fire ? cmd_q.op : ROW_NOP;
      row_cmd_o.bank_group = cmd_q.bank[BANK_ID_W-1:BA_W];
      row_cmd_o.bank       = cmd_q.bank[BA_W-1:0];
      row_cmd_o.addr       = CMD_ADDR_W'(cmd_q.row);
      row_cmd_o.slot       = slot_now;
    end
  end

  assign act_fire_o = fire && (cmd_q.op == ROW_ACT);
  assign pass_fire_o = fire && cmd_q.pass;
  assign act_chosen_o = cmd_q.valid && (cmd_q.op == ROW_ACT);
  assign act_bank_o = cmd_q.bank;
  assign act_row_o = cmd_q.row;

  always_comb begin
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      close_o[b] = (fire && ((cmd_q.op == ROW_PREA) ||
                             ((cmd_q.op == ROW_PRE) && (32'(cmd_q.bank) == b)))) ||
          (spare_fire && (spare_q.op == ROW_PRE) && (32'(spare_q.bank) == b));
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
          bank_open[b] && !bank_hit_i[b] && ready_next_i[b].pre.ok && !lane_bank_mask[b] &&
          !urgent_banks[b];
    end
  end

  // ---- Refresh choice --------------------------------------------------------
  // An all-bank refresh that is not urgent goes ahead only while the queue is
  // empty. A per-bank one goes to the spare-cycle register below. An urgent
  // refresh closes its banks and then refreshes, ahead of every other choice.

  logic                        ref_go;
  logic                        ref_choose;
  row_choice_t                 ref_choice;
  logic        [BANK_ID_W-1:0] ref_bank;

  assign ref_bank = ref_req_i.bank;
  assign ref_go   = ref_req_i.valid && (ref_req_i.urgent ||
      (!ref_req_i.per_bank && !queue_pending_i));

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
      ref_choose    = !lane_bank_mask[ref_bank] && ready_next_i[ref_bank].pre.ok;
    end else begin
      ref_choice.op = ROW_REFPB;
      ref_choose    = !lane_bank_mask[ref_bank] && ready_next_i[ref_bank].refpb.ok;
    end
    ref_choice.valid = ref_go && ref_choose;
  end

  // ---- Spare-cycle refresh choice --------------------------------------------
  // A per-bank refresh that is not urgent and whose bank holds no queued work
  // is registered beside the row command. Its PRE or REFPB issues only in a
  // cycle that the registered command leaves empty.

  always_comb begin
    spare_next = '0;
    spare_next.bank = ref_bank;
    spare_next.op = bank_open[ref_bank] ? ROW_PRE : ROW_REFPB;
    spare_next.valid = issue_enable_i && ref_req_i.valid && ref_req_i.per_bank &&
        !ref_req_i.urgent && !bank_pending_i[ref_bank] && !lane_bank_mask[ref_bank] &&
        (bank_open[ref_bank] ? ready_next_i[ref_bank].pre.ok : ready_next_i[ref_bank].refpb.ok);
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
      cmd_q   <= '0;
      spare_q <= '0;
    end else begin
      cmd_q   <= cmd_next;
      spare_q <= spare_next;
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
  a_entry_lane_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (entry_valid_i && lane_bank_mask[entry_bank_i]) |->
      ((cmd_q.op == ROW_ACT) && !fire && !spare_bank_mask[entry_bank_i]));
  a_choice_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_q.valid |-> cmd_q.op inside {ROW_ACT, ROW_PRE, ROW_PREA, ROW_REFAB, ROW_REFPB});
  a_spare_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spare_q.valid |-> spare_q.op inside {ROW_PRE, ROW_REFPB});
  a_spare_lane_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_fire |-> !fire);
  a_spare_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spare_fire |-> (ref_req_i.valid && ref_req_i.per_bank && (ref_req_i.bank == spare_q.bank)));
  a_spare_no_work :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spare_fire |-> !bank_pending_i[spare_q.bank]);
  a_spare_refpb_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (spare_fire && (spare_q.op == ROW_REFPB)) |-> !bank_open[spare_q.bank]);
  a_spare_pre_col_skip :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (spare_fire && (spare_q.op == ROW_PRE)) |-> col_block_o[spare_q.bank]);
  a_spare_not_entry_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spare_q.valid |-> !(entry_valid_i && (entry_bank_i == spare_q.bank)));
`endif

endmodule
