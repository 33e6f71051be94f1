// ============================================================================
// stk_tb_phy.svh
// PHY and stack model with its own timing checker
// ============================================================================

typedef enum int {
  K_NONE,
  K_ACT,
  K_PRE,
  K_PREA,
  K_REFAB,
  K_REFPB,
  K_MRS,
  K_PDE,
  K_PDX,
  K_SRE,
  K_SRX,
  K_RD,
  K_RDA,
  K_WR,
  K_WRA
} stk_tb_kind_e;

typedef struct {
  bit           valid;
  stk_tb_kind_e kind;
  longint       t;
  longint       cycle;
  int unsigned  slot;
  int unsigned  bank;
  int unsigned  addr;
  bit           automatic_pre;
} stk_tb_cmd_t;

function automatic stk_tb_cmd_t stk_tb_no_cmd();
  stk_tb_cmd_t cmd;
  cmd.valid = 0;
  cmd.kind = K_NONE;
  cmd.t = 0;
  cmd.cycle = 0;
  cmd.slot = 0;
  cmd.bank = 0;
  cmd.addr = 0;
  cmd.automatic_pre = 0;
  return cmd;
endfunction

function automatic bit stk_tb_is_column(stk_tb_kind_e kind);
  return kind inside {K_RD, K_RDA, K_WR, K_WRA};
endfunction

function automatic string stk_tb_cmd_text(stk_tb_cmd_t cmd);
  string name;
  if (!cmd.valid) return "(none)";
  name = cmd.kind.name();
  name = name.substr(2, name.len() - 1);
  if (cmd.automatic_pre) name = {"auto-PRE of ", name};
  case (cmd.kind)
    K_ACT:
    return $sformatf(
        "%s bg%0d ba%0d row 0x%0h at cycle %0d slot %0d",
        name,
        cmd.bank / 4,
        cmd.bank % 4,
        cmd.addr,
        cmd.cycle,
        cmd.slot
    );
    K_RD, K_RDA, K_WR, K_WRA:
    return $sformatf(
        "%s bg%0d ba%0d col %0d at cycle %0d slot %0d",
        name,
        cmd.bank / 4,
        cmd.bank % 4,
        cmd.addr,
        cmd.cycle,
        cmd.slot
    );
    K_PRE, K_REFPB:
    return $sformatf(
        "%s bg%0d ba%0d at cycle %0d slot %0d",
        name,
        cmd.bank / 4,
        cmd.bank % 4,
        cmd.cycle,
        cmd.slot
    );
    K_MRS: return $sformatf("%s 0x%04h at cycle %0d slot %0d", name, cmd.addr, cmd.cycle, cmd.slot);
    default: return $sformatf("%s at cycle %0d slot %0d", name, cmd.cycle, cmd.slot);
  endcase
endfunction

// ---- Pending write data ----------------------------------------------------

class stk_tb_phy_write;
  longint      cycle;
  int unsigned key;
  stk_word_t   word;
  bit          arrived;
endclass

class stk_tb_phy_read;
  longint          cycle;
  int unsigned     key;
  stk_word_t       word;
  stk_tb_phy_write source;
endclass

typedef struct {
  int unsigned channel;
  int unsigned key;
  longint      cycle;
} stk_tb_phy_event_t;

// Column command or write data seen on a watched cell
typedef struct {
  longint       cycle;
  stk_tb_kind_e kind;
  int unsigned  key;
  stk_word_t    word;
} stk_tb_phy_seen_t;

// Reopen window of an explicit PRE, in cycles
localparam int unsigned PRE_REOPEN_CYCLES = 64;

// Refreshes kept for the start of the refresh interval, in cycles
localparam int unsigned REFRESH_HISTORY = 64;

// ---- One pseudo-channel ----------------------------------------------------

typedef enum int {
  LANE_ACT,
  LANE_PRE,
  LANE_REFRESH,
  LANE_RRD_S,
  LANE_RRD_L,
  LANE_FAW,
  LANE_DROPPED,
  LANE_NO_MISS,
  LANE_CATEGORIES
} stk_tb_lane_e;

// Why a cycle of LANE_NO_MISS holds no ACT, judged in the cycle of the row
// choice. The first reason in this order that some queued miss shows is
// taken, and the queue-short reasons apply only when no settled miss is
// queued.
typedef enum int {
  NOACT_ROW_CMD,
  NOACT_LANE_BANK,
  NOACT_SPARE_BANK,
  NOACT_REFRESH,
  NOACT_DIRECTION,
  NOACT_POLICY,
  NOACT_PRE_TIMING,
  NOACT_ACT_TIMING,
  NOACT_KEPT,
  NOACT_DEPENDENCY,
  NOACT_STAGED,
  NOACT_ADMISSION,
  NOACT_NO_REQUEST,
  NOACT_REASONS
} stk_tb_noact_e;

class stk_tb_phy_chan;
  typedef enum int {
    PH_OFF,
    PH_MRS,
    PH_RUN
  } phase_e;
  typedef enum int {
    PW_ACTIVE,
    PW_DOWN,
    PW_SELF
  } power_e;

  int unsigned       channel;
  stk_tb_rng         rng;
  stk_tb_setup       setup;

  // ---- Timing sets -----------------------------------------------------------
  // Set 0 is in force. During a commit window sets 1 and 2 hold the sets of
  // the accepted commits in commit order, and set_floor is the lowest set the
  // channel can still be in.
  localparam int unsigned MAX_SETS = 3;
  int unsigned       timing                      [       MAX_SETS] [NUM_TIMING];
  int unsigned       num_sets;
  int unsigned       set_floor;
  longint            set_seen_cycle              [       MAX_SETS];
  bit                commit_open;
  longint            older_only_cycle;
  string             older_only_problem;

  int unsigned       read_latency;
  int unsigned       write_latency;

  // ---- Init phase ------------------------------------------------------------
  phase_e            phase;
  int unsigned       mrs_index;
  stk_tb_cmd_t       last_mrs_cmd;
  longint            run_from_cycle;

  // ---- Storage ---------------------------------------------------------------
  stk_word_t         memory[int unsigned];
  bit                stored_poison[int unsigned];

  // ---- Bank and channel history ----------------------------------------------
  bit                open                        [      NUM_BANKS];
  int unsigned       open_row                    [      NUM_BANKS];
  bit                auto_pending                [      NUM_BANKS];
  stk_tb_cmd_t       auto_cmd                    [      NUM_BANKS];
  stk_tb_cmd_t       last_act                    [      NUM_BANKS];
  stk_tb_cmd_t       last_pre                    [      NUM_BANKS];
  stk_tb_cmd_t       last_rd                     [      NUM_BANKS];
  stk_tb_cmd_t       last_wr                     [      NUM_BANKS];
  stk_tb_cmd_t       last_refpb                  [      NUM_BANKS];
  stk_tb_cmd_t       last_col_group              [              4];
  stk_tb_cmd_t       last_wr_group               [              4];
  stk_tb_cmd_t       last_rd_any;
  stk_tb_cmd_t       last_refab;
  stk_tb_cmd_t       last_prea;
  stk_tb_cmd_t       last_pdx;
  stk_tb_cmd_t       last_pde;
  stk_tb_cmd_t       last_sre;
  stk_tb_cmd_t       last_srx;
  stk_tb_cmd_t       act_window                  [              $];
  power_e            power;

  // ---- Refresh accounting ----------------------------------------------------
  bit                refresh_on;
  longint            refresh_start_early;
  longint            refresh_start_late;
  longint            refresh_count               [      NUM_BANKS];
  int unsigned       owed_peak;
  longint            refpb_issued;
  int unsigned       owed_refpb_peak;
  bit                overrun_expected;
  longint            owed_floor;
  longint            pullin_phase;
  longint            pullin_credits;
  longint            pullin_cycle;
  longint            ahead_peak;
  stk_tb_cmd_t       recent_refresh              [              $];

  // ---- Data pipelines --------------------------------------------------------
  stk_tb_phy_read    read_queue                  [              $];
  stk_tb_phy_write   write_queue                 [              $];

  // ---- Fault injection -------------------------------------------------------
  stk_lane_mask_t    garbage_lanes;
  int unsigned       error_percent;
  int unsigned       error_max;
  int unsigned       drop_next;
  int unsigned       spurious_next;
  stk_tb_phy_event_t dropped                     [              $];
  bit                watch[int unsigned];
  stk_tb_phy_seen_t  seen                        [              $];
  stk_tb_phy_seen_t  watch_columns               [              $];

  // ---- Counters --------------------------------------------------------------
  longint            count_act;
  longint            count_rd;
  longint            count_wr;
  longint            count_refab;
  longint            count_refpb;
  longint            count_corrupted;
  longint            count_spurious;
  longint            count_outside;
  longint            busy_cycles;
  longint            window_start;
  longint            count_pre;
  longint            count_pre_reopen;
  longint            count_pre_refresh;
  bit                pre_pending                 [      NUM_BANKS];
  int unsigned       pre_row                     [      NUM_BANKS];
  longint            pre_cycle                   [      NUM_BANKS];
  longint            count_pde;
  longint            count_pdx;
  longint            count_sre;
  longint            count_srx;
  longint            busy_tenant                 [NUM_TENANTS + 1];
  longint            rd_tenant                   [NUM_TENANTS + 1];
  longint            wr_tenant                   [NUM_TENANTS + 1];
  longint            cmd_rd_tenant               [NUM_TENANTS + 1];
  longint            sre_cycle;

  // ---- Row-lane breakdown ----------------------------------------------------
  // Each cycle of the window in one category, from the scheduler's own row
  // lane (issued command and the ACT held in its row command register)
  longint            lane_count                  [LANE_CATEGORIES];
  longint            lane_last_act_t;
  int unsigned       lane_last_act_group;
  longint            lane_last_refpb_t;
  longint            lane_act_t                  [              $];
  longint            noact_count                 [NOACT_REASONS];
  longint            noact_pending_sum;

  function new(int unsigned channel, longint unsigned seed, stk_tb_setup setup);
    this.channel = channel;
    this.setup = setup;
    rng = new(seed);
    configure();
    phase = PH_OFF;
    clear_history();

    // Members start random under +verilator+rand+reset
    garbage_lanes    = '0;
    error_percent    = 0;
    error_max        = 0;
    drop_next        = 0;
    spurious_next    = 0;
    count_act        = 0;
    count_rd         = 0;
    count_wr         = 0;
    count_refab      = 0;
    count_refpb      = 0;
    count_corrupted  = 0;
    count_spurious   = 0;
    count_outside    = 0;
    busy_cycles      = 0;
    window_start     = 0;
    sre_cycle        = 0;
    owed_peak        = 0;
    refpb_issued     = 0;
    owed_refpb_peak  = 0;
    overrun_expected = 0;
    owed_floor       = 0;
    ahead_peak       = 0;
    start_pullin(0);
    lane_last_act_t  = -1000;
    lane_last_act_group = 0;
    lane_last_refpb_t = -1000;
    clear_counts();
  endfunction

  function void clear_counts();
    count_pre = 0;
    count_pre_reopen = 0;
    count_pre_refresh = 0;
    foreach (pre_pending[b]) begin
      pre_pending[b] = 0;
      pre_row[b]     = 0;
      pre_cycle[b]   = 0;
    end
    count_pde = 0;
    count_pdx = 0;
    count_sre = 0;
    count_srx = 0;
    foreach (busy_tenant[t]) begin
      busy_tenant[t] = 0;
      rd_tenant[t]   = 0;
      wr_tenant[t]   = 0;
    end
    foreach (cmd_rd_tenant[t]) cmd_rd_tenant[t] = 0;
    foreach (lane_count[k]) lane_count[k] = 0;
    foreach (noact_count[k]) noact_count[k] = 0;
    noact_pending_sum = 0;
  endfunction

  // ---- Owner of a cell -----------------------------------------------------------
  // The tenant whose rows hold the cell, from the window setup. Tenants own
  // disjoint rows in every shared cell, so the first match is the owner.
  // NUM_TENANTS stands for a cell outside every tenant.

  function int unsigned owner(int unsigned key);
    int unsigned bank_id;
    int unsigned row;
    bank_id = key >> 19;
    row = (key >> 4) & ((1 << ROW_W) - 1);
    foreach (setup.tenant[t]) begin
      stk_tb_tenant window;
      int unsigned  free_bits;
      longint       rows;
      window = setup.tenant[t];
      if (!window.enable) continue;
      if (((channel ^ window.channel_value) & window.channel_mask) != 0) continue;
      if (((bank_id ^ window.bank_value) & window.bank_mask) != 0) continue;
      free_bits = 4;
      for (int k = 0; k < CH_W; k++) if (!window.channel_mask[k]) free_bits++;
      for (int k = 0; k < 4; k++) if (!window.bank_mask[k]) free_bits++;
      rows = (window.log2 <= free_bits) ? 1 : longint'(1) << (window.log2 - free_bits);
      if (row >= window.row_base && longint'(row) < longint'(window.row_base) + rows) return t;
    end
    return NUM_TENANTS;
  endfunction

  function void configure();
    foreach (timing[s, i]) timing[s][i] = setup.timing[i];
    num_sets = 1;
    set_floor = 0;
    read_latency  = setup.read_latency;
    write_latency = setup.write_latency;
  endfunction

  function void clear_history();
    stk_tb_cmd_t none;
    none = stk_tb_no_cmd();
    foreach (open[b]) begin
      open[b] = 0;
      auto_pending[b] = 0;
      last_act[b] = none;
      last_pre[b] = none;
      last_rd[b] = none;
      last_wr[b] = none;
      last_refpb[b] = none;
      refresh_count[b] = 0;
    end
    foreach (last_col_group[g]) begin
      last_col_group[g] = none;
      last_wr_group[g]  = none;
    end
    last_rd_any = none;
    last_refab  = none;
    last_prea   = none;
    last_pdx    = none;
    last_pde    = none;
    last_sre    = none;
    last_srx    = none;
    last_mrs_cmd = none;
    act_window.delete();
    recent_refresh.delete();
    power = PW_ACTIVE;
    refresh_on = 0;
    commit_open = 0;
  endfunction

  // ---- Reset and training ----------------------------------------------------

  // Host reset: pipelines are cut. A write whose data never came leaves
  // garbage in its cell, as a real device would.
  function void host_reset();
    foreach (write_queue[i]) begin
      memory[write_queue[i].key] = rng.word();
      stored_poison.delete(write_queue[i].key);
    end
    write_queue.delete();
    read_queue.delete();
    phase = PH_OFF;
    refresh_on = 0;
    commit_open = 0;
  endfunction

  // Training resets the device state but keeps its contents.
  function void trained();
    clear_history();
    configure();
    mrs_index = 0;
    run_from_cycle = stk_tb_log::cycle;
    phase = (setup.init_len == 0) ? PH_RUN : PH_MRS;
  endfunction

  // The poll that shows INIT_DONE completes after the cycle it sampled, so a
  // refresh can issue before the interval is started here. Every refresh
  // after the early end belongs to the new interval and is counted again.
  function void start_refresh(longint early_cycle, longint late_cycle);
    refresh_on = 1;
    refresh_start_early = early_cycle;
    refresh_start_late = late_cycle;
    foreach (refresh_count[b]) refresh_count[b] = 0;
    owed_peak = 0;
    refpb_issued = 0;
    owed_refpb_peak = 0;
    start_pullin(early_cycle);
    ahead_peak = 0;
    foreach (recent_refresh[i]) begin
      if (recent_refresh[i].cycle <= early_cycle) continue;
      if (recent_refresh[i].kind == K_REFAB) begin
        foreach (refresh_count[b]) refresh_count[b]++;
      end else begin
        refresh_count[recent_refresh[i].bank]++;
        refpb_issued++;
      end
    end
  endfunction

  // Refreshes of the last REFRESH_HISTORY cycles, for start_refresh
  function void note_refresh(stk_tb_cmd_t cmd);
    recent_refresh.push_back(cmd);
    while (recent_refresh[0].cycle + REFRESH_HISTORY < cmd.cycle) void'(recent_refresh.pop_front());
  endfunction

  // The pull-in phase runs from the early end of the start window
  function void start_pullin(longint early_cycle);
    pullin_phase   = 0;
    pullin_credits = 0;
    pullin_cycle   = early_cycle - 1;
  endfunction

  // ---- Timing commit window --------------------------------------------------

  // A second commit accepted while the first is pending adds a third set.
  // The channel may skip the middle set but never goes back to an older one.
  function void open_commit(stk_tb_timing_t new_timing);
    if (!commit_open) begin
      num_sets  = 1;
      set_floor = 0;
      set_seen_cycle[0] = stk_tb_log::cycle;
      older_only_cycle = -1;
    end
    if (num_sets == MAX_SETS) begin
      fail("testbench: more than two timing commits pending");
      return;
    end
    for (int i = 0; i < NUM_TIMING; i++) timing[num_sets][i] = new_timing[i];
    set_seen_cycle[num_sets] = -1;
    num_sets++;
    commit_open = 1;
  endfunction

  // The newest set is in force from the cycle after the setup phase of the
  // read that saw STATUS.TIMING_PENDING clear. The window closes only when
  // that read completes, so the commands in between are checked here.
  function void close_commit(longint clear_cycle);
    if (!commit_open) return;
    if (older_only_cycle > clear_cycle)
      fail($sformatf(
           "command at cycle %0d, after TIMING_PENDING read clear at cycle %0d, misses the last set: %s",
           older_only_cycle,
           clear_cycle,
           older_only_problem
           ));
    for (int i = 0; i < NUM_TIMING; i++) timing[0][i] = timing[num_sets-1][i];
    num_sets    = 1;
    set_floor   = 0;
    commit_open = 0;
  endfunction

  // A refused commit adds no set
  function void cancel_commit();
    if (!commit_open) return;
    num_sets--;
    if (set_floor >= num_sets) set_floor = num_sets - 1;
    if (num_sets == 1) commit_open = 0;
  endfunction

  // Shortest T_REFI the channel can be counting with, for the pull-in count
  function int unsigned refi_lenient();
    int unsigned value;
    if (!commit_open) return timing[0][T_REFI];
    value = timing[set_floor][T_REFI];
    for (int s = set_floor + 1; s < int'(num_sets); s++)
      if (timing[s][T_REFI] < value) value = timing[s][T_REFI];
    return value;
  endfunction

  // ---- Helpers ---------------------------------------------------------------

  function void fail(string text);
    stk_tb_log::error($sformatf("PHY ch%0d: %s", channel, text));
  endfunction

  function longint auto_time(int unsigned bank, int unsigned set);
    longint value;
    value = last_act[bank].t + timing[set][T_RAS];
    if (last_rd[bank].valid && last_rd[bank].t + timing[set][T_RD2PRE] > value) begin
      value = last_rd[bank].t + timing[set][T_RD2PRE];
    end
    if (last_wr[bank].valid && last_wr[bank].t + timing[set][T_WR2PRE] > value) begin
      value = last_wr[bank].t + timing[set][T_WR2PRE];
    end
    return value;
  endfunction

  // Latest precharge of a bank, explicit or automatic
  function stk_tb_cmd_t precharge_of(int unsigned bank, int unsigned set);
    stk_tb_cmd_t result;
    result = last_pre[bank];
    if (auto_pending[bank]) begin
      longint when;
      when = auto_time(bank, set);
      if (!result.valid || when > result.t) begin
        result = auto_cmd[bank];
        result.t = when;
        result.automatic_pre = 1;
      end
    end
    return result;
  endfunction

  function bit bank_idle(int unsigned bank, longint t, int unsigned set);
    if (open[bank]) return 0;
    if (auto_pending[bank] && auto_time(bank, set) > t) return 0;
    return 1;
  endfunction

  function void need(ref string problems[$], input string rule, input stk_tb_cmd_t earlier,
                     input stk_tb_cmd_t now, input int unsigned spacing);
    if (earlier.valid && now.t - earlier.t < longint'(spacing)) begin
      problems.push_back($sformatf(
                         "%s (%0d clocks) violated: %s then %s, %0d apart",
                         rule,
                         spacing,
                         stk_tb_cmd_text(
                             earlier
                         ),
                         stk_tb_cmd_text(
                             now
                         ),
                         now.t - earlier.t
                         ));
    end
  endfunction

  // ---- Rule check --------------------------------------------------------------
  // Collects every rule that the command breaks under timing set 'set'.

  function void check(stk_tb_cmd_t cmd, int unsigned set, ref string problems[$]);
    int unsigned group;
    group = cmd.bank / 4;

    // any command
    need(problems, "T_RFC_AB REFAB to any command", last_refab, cmd, timing[set][T_RFC_AB]);
    if (cmd.kind != K_MRS) begin
      need(problems, "T_MOD MRS to non-MRS", last_mrs_cmd, cmd, timing[set][T_MOD]);
    end
    need(problems, "T_XP PDX to any command", last_pdx, cmd, timing[set][T_XP]);
    need(problems, "T_XS SRX to any command", last_srx, cmd, timing[set][T_XS]);
    if (power == PW_DOWN && cmd.kind != K_PDX) begin
      problems.push_back($sformatf("%s while in power-down", stk_tb_cmd_text(cmd)));
    end
    if (power == PW_SELF && cmd.kind != K_SRX) begin
      problems.push_back($sformatf("%s while in self-refresh", stk_tb_cmd_text(cmd)));
    end

    case (cmd.kind)
      K_ACT: begin
        if (open[cmd.bank]) begin
          problems.push_back($sformatf(
                             "ACT to an open bank: %s after %s",
                             stk_tb_cmd_text(
                                 cmd
                             ),
                             stk_tb_cmd_text(
                                 last_act[cmd.bank]
                             )
                             ));
        end
        need(problems, "T_RC ACT to ACT same bank", last_act[cmd.bank], cmd, timing[set][T_RC]);
        need(problems, "T_RP PRE to ACT same bank", precharge_of(cmd.bank, set), cmd,
             timing[set][T_RP]);
        need(problems, "T_RP PREA to ACT", last_prea, cmd, timing[set][T_RP]);
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (b == cmd.bank) begin
            need(problems, "T_RFC_PB REFPB to ACT same bank", last_refpb[b], cmd,
                 timing[set][T_RFC_PB]);
          end else begin
            need(problems, "T_RREFD REFPB to ACT different bank", last_refpb[b], cmd,
                 timing[set][T_RREFD]);
            if (b / 4 == group) begin
              need(problems, "T_RRD_L ACT to ACT same bank group", last_act[b], cmd,
                   timing[set][T_RRD_L]);
            end else begin
              need(problems, "T_RRD_S ACT to ACT different bank group", last_act[b], cmd,
                   timing[set][T_RRD_S]);
            end
          end
        end
        if (act_window.size() >= 4) begin
          need(problems, "T_FAW fifth ACT in the window", act_window[act_window.size()-4], cmd,
               timing[set][T_FAW]);
        end
      end

      K_PRE: begin
        if (!open[cmd.bank]) begin
          problems.push_back($sformatf("%s to a precharged bank", stk_tb_cmd_text(cmd)));
        end
        need(problems, "T_RAS ACT to PRE", last_act[cmd.bank], cmd, timing[set][T_RAS]);
        need(problems, "T_RD2PRE RD to PRE", last_rd[cmd.bank], cmd, timing[set][T_RD2PRE]);
        need(problems, "T_WR2PRE WR to PRE", last_wr[cmd.bank], cmd, timing[set][T_WR2PRE]);
      end

      K_PREA: begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (open[b]) begin
            need(problems, "T_RAS ACT to PREA", last_act[b], cmd, timing[set][T_RAS]);
            need(problems, "T_RD2PRE RD to PREA", last_rd[b], cmd, timing[set][T_RD2PRE]);
            need(problems, "T_WR2PRE WR to PREA", last_wr[b], cmd, timing[set][T_WR2PRE]);
          end
        end
      end

      K_REFAB, K_MRS, K_SRE, K_PDE: begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (!bank_idle(b, cmd.t, set)) begin
            problems.push_back(
                $sformatf("%s with bg%0d ba%0d not precharged", stk_tb_cmd_text(cmd), b / 4, b % 4
                ));
          end
        end
        // As the later command these count as an REFPB to every bank
        if (cmd.kind inside {K_PDE, K_SRE}) begin
          longint last_column;
          longint data_cycles;
          last_column = -1;
          foreach (last_col_group[g]) begin
            if (last_col_group[g].valid && last_col_group[g].cycle > last_column)
              last_column = last_col_group[g].cycle;
          end
          data_cycles = (read_latency > write_latency) ? read_latency : write_latency;
          if (last_column >= 0 && cmd.cycle - last_column < data_cycles + 1) begin
            problems.push_back($sformatf(
                               "%s %0d cycles after the last column command, needs %0d",
                               stk_tb_cmd_text(
                                   cmd
                               ),
                               cmd.cycle - last_column,
                               data_cycles + 1
                               ));
          end
          // Entry issues every owed refresh first. One more interval may
          // end while the entry waits for the timing of PDE or SRE.
          if (refresh_on && owed_now(cmd.cycle) > 1) begin
            problems.push_back(
                $sformatf("%s with %0d refreshes owed", stk_tb_cmd_text(cmd), owed_now(cmd.cycle)));
          end
          for (int b = 0; b < NUM_BANKS; b++) begin
            need(problems, "T_RP PRE to PDE or SRE", precharge_of(b, set), cmd, timing[set][T_RP]);
            need(problems, "T_RFC_PB REFPB to PDE or SRE", last_refpb[b], cmd,
                 timing[set][T_RFC_PB]);
          end
          need(problems, "T_RP PREA to PDE or SRE", last_prea, cmd, timing[set][T_RP]);
        end
      end

      K_REFPB: begin
        if (!bank_idle(cmd.bank, cmd.t, set)) begin
          problems.push_back($sformatf("%s to a bank that is not precharged", stk_tb_cmd_text(cmd)
                             ));
        end
        need(problems, "T_RP PRE to REFPB same bank", precharge_of(cmd.bank, set), cmd,
             timing[set][T_RP]);
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (b == cmd.bank) begin
            need(problems, "T_RFC_PB REFPB to REFPB same bank", last_refpb[b], cmd,
                 timing[set][T_RFC_PB]);
          end else begin
            need(problems, "T_RREFD REFPB to REFPB different bank", last_refpb[b], cmd,
                 timing[set][T_RREFD]);
          end
        end
      end

      K_PDX: begin
        if (power != PW_DOWN) problems.push_back({stk_tb_cmd_text(cmd), " outside power-down"});
        need(problems, "T_CKE PDE to PDX", last_pde, cmd, timing[set][T_CKE]);
      end

      K_SRX: begin
        if (power != PW_SELF) problems.push_back({stk_tb_cmd_text(cmd), " outside self-refresh"});
        need(problems, "T_CKE SRE to SRX", last_sre, cmd, timing[set][T_CKE]);
        need(problems, "T_CKESR SRE to SRX", last_sre, cmd, timing[set][T_CKESR]);
      end

      K_RD, K_RDA, K_WR, K_WRA: begin
        bit is_read;
        is_read = cmd.kind inside {K_RD, K_RDA};
        if (!open[cmd.bank]) begin
          problems.push_back($sformatf("%s to a bank with no open row", stk_tb_cmd_text(cmd)));
        end
        if (is_read) begin
          need(problems, "T_RCD_RD ACT to RD", last_act[cmd.bank], cmd, timing[set][T_RCD_RD]);
        end else begin
          need(problems, "T_RCD_WR ACT to WR", last_act[cmd.bank], cmd, timing[set][T_RCD_WR]);
          need(problems, "T_RD2WR RD to WR", last_rd_any, cmd, timing[set][T_RD2WR]);
        end
        for (int g = 0; g < 4; g++) begin
          need(problems,
               (g == group) ? "T_CCD_L column to column same bank group" :
                                        "T_CCD_S column to column different bank group",
               last_col_group[g], cmd, timing[set][(g==group)?T_CCD_L : T_CCD_S]);
          if (is_read) begin
            need(problems,
                 (g == group) ? "T_WR2RD_L WR to RD same bank group" :
                                          "T_WR2RD_S WR to RD different bank group",
                 last_wr_group[g], cmd, timing[set][(g==group)?T_WR2RD_L : T_WR2RD_S]);
          end
        end
      end

      default: ;
    endcase
  endfunction

  // ---- State update ------------------------------------------------------------

  function void apply(stk_tb_cmd_t cmd);
    int unsigned group;
    group = cmd.bank / 4;
    case (cmd.kind)
      K_ACT: begin
        // An explicit PRE whose row is opened again within PRE_REOPEN_CYCLES
        // met a row hit that waited for it or arrived with it.
        if (pre_pending[cmd.bank] && pre_row[cmd.bank] == cmd.addr &&
            cmd.cycle - pre_cycle[cmd.bank] <= PRE_REOPEN_CYCLES)
          count_pre_reopen++;
        pre_pending[cmd.bank] = 0;
        open[cmd.bank] = 1;
        open_row[cmd.bank] = cmd.addr;
        auto_pending[cmd.bank] = 0;
        last_act[cmd.bank] = cmd;
        act_window.push_back(cmd);
        if (act_window.size() > 4) void'(act_window.pop_front());
        count_act++;
      end
      K_PRE: begin
        pre_pending[cmd.bank] = 1;
        pre_row[cmd.bank] = open_row[cmd.bank];
        pre_cycle[cmd.bank] = cmd.cycle;
        open[cmd.bank] = 0;
        last_pre[cmd.bank] = cmd;
        count_pre++;
      end
      K_PREA: begin
        foreach (open[b]) begin
          open[b] = 0;
          last_pre[b] = cmd;
        end
        last_prea = cmd;
      end
      K_REFAB: begin
        foreach (pre_pending[b]) begin
          if (pre_pending[b]) count_pre_refresh++;
          pre_pending[b] = 0;
        end
        last_refab = cmd;
        foreach (refresh_count[b]) refresh_count[b]++;
        count_refab++;
        note_refresh(cmd);
      end
      K_REFPB: begin
        if (pre_pending[cmd.bank]) count_pre_refresh++;
        pre_pending[cmd.bank] = 0;
        last_refpb[cmd.bank]  = cmd;
        refresh_count[cmd.bank]++;
        refpb_issued++;
        count_refpb++;
        note_refresh(cmd);
      end
      K_MRS:   last_mrs_cmd = cmd;
      K_PDE: begin
        power = PW_DOWN;
        last_pde = cmd;
        count_pde++;
      end
      K_PDX: begin
        power = PW_ACTIVE;
        last_pdx = cmd;
        count_pdx++;
      end
      K_SRE: begin
        if (power != PW_SELF) sre_cycle = cmd.cycle;
        power = PW_SELF;
        last_sre = cmd;
        count_sre++;
      end
      K_SRX: begin
        // The device refreshes itself in self-refresh, so the owed count
        // restarts from zero with a new T_REFI interval at SRX. The channel
        // sees SRX one cycle after it issues, so the early start is set back.
        if (power == PW_SELF) begin
          refresh_start_early = cmd.cycle - 2;
          refresh_start_late  = cmd.cycle;
          foreach (refresh_count[b]) refresh_count[b] = 0;
          refpb_issued = 0;
          start_pullin(refresh_start_early);
        end
        power = PW_ACTIVE;
        last_srx = cmd;
        count_srx++;
      end
      K_RD, K_RDA, K_WR, K_WRA: begin
        if (cmd.kind inside {K_RD, K_RDA}) begin
          last_rd[cmd.bank] = cmd;
          last_rd_any = cmd;
          count_rd++;
        end else begin
          last_wr[cmd.bank] = cmd;
          last_wr_group[group] = cmd;
          count_wr++;
        end
        last_col_group[group] = cmd;
        if (cmd.kind inside {K_RDA, K_WRA}) begin
          open[cmd.bank] = 0;
          auto_pending[cmd.bank] = 1;
          auto_cmd[cmd.bank] = cmd;
        end
      end
      default: ;
    endcase
  endfunction

  // ---- One command through the init phases and the checker --------------------

  function void command(stk_tb_cmd_t cmd);
    string problems_old[$];

    if (phase == PH_OFF) begin
      fail($sformatf("%s before training completed", stk_tb_cmd_text(cmd)));
      return;
    end

    if (phase == PH_MRS) begin
      if (cmd.kind != K_MRS) begin
        fail($sformatf("%s during the mode-register sequence", stk_tb_cmd_text(cmd)));
      end else begin
        bit [31:0] entry;
        entry = setup.init_entry[mrs_index];
        if (cmd.addr != {entry[31:24], entry[23:16]}) begin
          fail($sformatf(
               "init entry %0d: expected MRS 0x%02h%02h, saw %s",
               mrs_index,
               entry[31:24],
               entry[23:16],
               stk_tb_cmd_text(
                   cmd
               )
               ));
        end
        if (mrs_index > 0) begin
          bit [31:0] previous;
          previous = setup.init_entry[mrs_index-1];
          if (cmd.cycle - last_mrs_cmd.cycle < longint'(previous[15:0])) begin
            fail($sformatf(
                 "init entry %0d issued %0d cycles after entry %0d, WAIT is %0d",
                 mrs_index,
                 cmd.cycle - last_mrs_cmd.cycle,
                 mrs_index - 1,
                 previous[15:0]
                 ));
          end
        end
        mrs_index++;
        if (mrs_index == setup.init_len) begin
          phase = PH_RUN;
          run_from_cycle = cmd.cycle + longint'(entry[15:0]);
        end
      end
    end else if (cmd.kind == K_MRS) begin
      fail($sformatf("%s after the mode-register sequence", stk_tb_cmd_text(cmd)));
    end else if (cmd.cycle < run_from_cycle) begin
      fail($sformatf(
           "%s before the WAIT of the last init entry ran out (cycle %0d)",
           stk_tb_cmd_text(
               cmd
           ),
           run_from_cycle
           ));
    end

    if (!commit_open) begin
      check(cmd, 0, problems_old);
      foreach (problems_old[i]) fail(problems_old[i]);
    end else begin
      check_window(cmd);
    end
    apply(cmd);
  endfunction

  // ---- Commit window -------------------------------------------------------------
  // Each channel copies the sets of the window in order, at points of its
  // own between the first COMMIT and the clearing of TIMING_PENDING, and may
  // skip a set that a later commit replaced before its copy. A command must
  // therefore meet the lowest set at or above the floor that it can meet, and
  // the floor then moves up to that set.

  function void check_window(stk_tb_cmd_t cmd);
    string first_problem[MAX_SETS];
    int    met;
    int    older;
    met   = -1;
    older = -1;
    for (int s = 0; s < int'(num_sets); s++) begin
      string problems[$];
      check(cmd, s, problems);
      first_problem[s] = (problems.size() != 0) ? problems[0] : "";
      if (problems.size() != 0) continue;
      if (s < int'(set_floor)) older = s;
      else if (met < 0) met = s;
    end
    if (met >= 0) begin
      if (met > int'(set_floor)) begin
        set_floor = met;
        set_seen_cycle[met] = cmd.cycle;
      end
      if (first_problem[num_sets-1] != "") begin
        older_only_cycle   = cmd.cycle;
        older_only_problem = first_problem[num_sets-1];
      end
      return;
    end
    if (older >= 0 && set_floor == num_sets - 1 && num_sets == 2)
      fail({"old timing used after new timing: ", first_problem[set_floor]});
    else if (older >= 0)
      fail($sformatf("timing set %0d used after set %0d: %s", older, set_floor,
                     first_problem[set_floor]));
    else if (num_sets == 2)
      fail({"meets neither the old nor the new timing: ", first_problem[num_sets-1]});
    else
      fail({"meets none of the timing sets of the commit window: ", first_problem[num_sets-1]});
  endfunction

  // ---- Cycle interface -----------------------------------------------------------

  function void drive(longint cycle, output stk_phy_rdata_t rdata);
    rdata.valid = 0;
    rdata.data  = '0;
    if (read_queue.size() != 0 && read_queue[0].cycle < cycle) begin
      fail($sformatf("read return for cycle %0d was never driven", read_queue[0].cycle));
      void'(read_queue.pop_front());
    end
    if (read_queue.size() != 0 && read_queue[0].cycle == cycle) begin
      stk_tb_phy_read entry;
      stk_word_t      word;
      entry = read_queue.pop_front();
      if (entry.source != null) begin
        if (!entry.source.arrived) begin
          fail($sformatf(
               "RD returning at cycle %0d needs the data of a WR that arrives at %0d",
               cycle,
               entry.source.cycle
               ));
        end
        word = entry.source.word;
      end else begin
        word = entry.word;
      end
      word = inject(word);
      busy_cycles++;
      busy_tenant[owner(entry.key)]++;
      rd_tenant[owner(entry.key)]++;
      if (drop_next > 0) begin
        drop_next--;
        dropped.push_back('{channel, entry.key, cycle});
        stk_tb_log::info(
            $sformatf(
            "PHY ch%0d: read-valid dropped at cycle %0d (key 0x%0h)", channel, cycle, entry.key));
        rdata.data = word;
      end else begin
        rdata.valid = 1;
        rdata.data  = word;
      end
    end else if (spurious_next > 0) begin
      spurious_next--;
      count_spurious++;
      rdata.valid = 1;
      rdata.data  = rng.word();
      stk_tb_log::info($sformatf("PHY ch%0d: spurious read-valid at cycle %0d", channel, cycle));
    end
  endfunction

  function stk_word_t inject(stk_word_t word);
    stk_word_t    original;
    stk_lane_mask_t hit;
    original = word;
    hit = '0;
    for (int lane = 0; lane < SYMBOLS; lane++) begin
      if (garbage_lanes[lane]) begin
        word[lane*8+:8] = word[lane*8+:8] ^ 8'(rng.range(1, 255));
        hit[lane] = 1;
      end
    end
    if (error_max > 0 && rng.chance(error_percent)) begin
      int unsigned count;
      count = rng.range(1, error_max);
      count_outside++;
      while (count > 0) begin
        int unsigned lane;
        lane = rng.below(SYMBOLS);
        if (!hit[lane] && !garbage_lanes[lane]) begin
          word[lane*8+:8] = word[lane*8+:8] ^ 8'(rng.range(1, 255));
          hit[lane] = 1;
          count--;
        end
      end
    end
    if (word != original) count_corrupted++;
    return word;
  endfunction

  function stk_word_t stored(int unsigned key);
    if (memory.exists(key)) return memory[key];
    return stk_tb_rs::encode(stk_tb_background(channel, key));
  endfunction

  function void sample (longint cycle, stk_phy_cmd_t cmd, stk_phy_wdata_t wdata);
    stk_tb_cmd_t row;
    stk_tb_cmd_t col;

    // write data of an earlier WR
    if (write_queue.size() != 0 && write_queue[0].cycle == cycle) begin
      stk_tb_phy_write entry;
      entry = write_queue.pop_front();
      busy_cycles++;
      busy_tenant[owner(entry.key)]++;
      wr_tenant[owner(entry.key)]++;
      if (!wdata.valid) begin
        fail($sformatf("no write data at cycle %0d, WL after a WR", cycle));
        entry.word = rng.word();
      end else begin
        entry.word = wdata.data;
        if (stk_tb_rs::is_poisoned(wdata.data)) begin
          stored_poison[entry.key] = 1;
        end else begin
          stored_poison.delete(entry.key);
          if (!stk_tb_rs::is_codeword(wdata.data)) begin
            fail($sformatf(
                 "write data at cycle %0d (key 0x%0h) is neither a codeword nor poisoned: %0h",
                 cycle,
                 entry.key,
                 wdata.data
                 ));
          end
        end
      end
      entry.arrived = 1;
      memory[entry.key] = entry.word;
      if (watch.exists(entry.key)) seen.push_back('{cycle, K_WR, entry.key, entry.word});
    end else if (wdata.valid) begin
      fail($sformatf("write data at cycle %0d with no WR WL cycles before", cycle));
    end

    row = stk_tb_no_cmd();
    col = stk_tb_no_cmd();
    if (cmd.row.valid && cmd.row.op != ROW_NOP) begin
      row.valid = 1;
      row.cycle = cycle;
      row.slot  = cmd.row.slot;
      row.t     = cycle * SLOTS + cmd.row.slot;
      row.bank  = {cmd.row.bank_group, cmd.row.bank};
      row.addr  = cmd.row.addr;
      case (cmd.row.op)
        ROW_ACT: begin
          row.kind = K_ACT;
          row.addr = cmd.row.addr[ROW_W-1:0];
        end
        ROW_PRE:   row.kind = K_PRE;
        ROW_PREA:  row.kind = K_PREA;
        ROW_REFAB: row.kind = K_REFAB;
        ROW_REFPB: row.kind = K_REFPB;
        ROW_MRS:   row.kind = K_MRS;
        ROW_PDE:   row.kind = K_PDE;
        ROW_PDX:   row.kind = K_PDX;
        ROW_SRE:   row.kind = K_SRE;
        ROW_SRX:   row.kind = K_SRX;
        default: begin
          fail($sformatf("unknown row opcode %0d at cycle %0d", cmd.row.op, cycle));
          row.valid = 0;
        end
      endcase
    end
    if (cmd.col.valid) begin
      col.valid = 1;
      col.cycle = cycle;
      col.slot  = cmd.col.slot;
      col.t     = cycle * SLOTS + cmd.col.slot;
      col.bank  = {cmd.col.bank_group, cmd.col.bank};
      col.addr  = cmd.col.column;
      case (cmd.col.op)
        COL_RD:  col.kind = K_RD;
        COL_RDA: col.kind = K_RDA;
        COL_WR:  col.kind = K_WR;
        default: col.kind = K_WRA;
      endcase
    end

    // same clock: row lane first
    if (row.valid && (!col.valid || row.slot <= col.slot)) command(row);
    if (col.valid) column(col);
    if (row.valid && col.valid && row.slot > col.slot) command(row);

    check_refresh(cycle);
  endfunction

  function void column(stk_tb_cmd_t col);
    int unsigned key;
    key = stk_tb_key(col.bank / 4, col.bank % 4, open[col.bank] ? open_row[col.bank] : 0, col.addr);
    command(col);
    if (watch.exists(key) && col.kind inside {K_RD, K_RDA})
      seen.push_back('{col.cycle, col.kind, key, stored(key)});

    // every column command to a watched cell at its command cycle, so a WR
    // is placed against an RD before its data arrives
    if (watch.exists(key)) watch_columns.push_back('{col.cycle, col.kind, key, stored(key)});
    if (col.kind inside {K_RD, K_RDA}) begin
      stk_tb_phy_read entry;
      cmd_rd_tenant[owner(key)]++;
      entry = new();
      entry.cycle = col.cycle + read_latency;
      entry.key = key;
      for (int i = write_queue.size() - 1; i >= 0; i--) begin
        if (write_queue[i].key == key) begin
          entry.source = write_queue[i];
          break;
        end
      end
      if (entry.source == null) entry.word = stored(key);
      read_queue.push_back(entry);
    end else begin
      stk_tb_phy_write entry;
      entry = new();
      entry.cycle = col.cycle + write_latency;
      entry.key = key;
      write_queue.push_back(entry);
    end
  endfunction

  // ---- Refresh interval --------------------------------------------------------
  // Owed refreshes are T_REFI periods since init completed minus refreshes
  // issued, per bank. The start is known to within the status poll, so the
  // upper bound uses its late end and the lower bound its early end.

  // Owed refreshes at the lenient (late) end of the start window
  function longint owed_now(longint cycle);
    longint fewest;
    fewest = refresh_count[0];
    foreach (refresh_count[b]) if (refresh_count[b] < fewest) fewest = refresh_count[b];
    return (cycle - refresh_start_late) * SLOTS / timing[0][T_REFI] - fewest;
  endfunction

  function void check_refresh(longint cycle);
    longint fewest;
    longint periods_late;
    longint owed;
    if (!refresh_on || power == PW_SELF) return;
    count_pullin(cycle);
    if (phase != PH_RUN) return;
    fewest = refresh_count[0];
    foreach (refresh_count[b]) if (refresh_count[b] < fewest) fewest = refresh_count[b];
    periods_late = (cycle - refresh_start_late) * SLOTS / timing[0][T_REFI];
    owed = periods_late - fewest;
    if (owed > longint'(owed_peak)) owed_peak = int'(owed);
    if (owed < owed_floor) owed_floor = owed;
    if (!overrun_expected && owed > longint'(setup.postpone_max) + 1) begin
      fail($sformatf(
           "refresh owed %0d exceeds POSTPONE_MAX + 1 = %0d at cycle %0d",
           owed,
           setup.postpone_max + 1,
           cycle
           ));
      refresh_on = 0;
    end
    check_pullin(cycle);
    if (setup.refresh_per_bank) check_refpb_owed(cycle);
  endfunction

  // ---- Pull-in count -------------------------------------------------------------
  // Credits as the interface specification counts them (section 8.3): a
  // phase gains 4 DRAM clocks per cycle in all-bank mode and 64 in per-bank
  // mode, and a credit is earned in the cycle the phase reaches T_REFI, the
  // remainder kept. A part of a period earns nothing. The phase starts at the
  // early end of the start window, counts one cycle ahead and uses the
  // shortest T_REFI of an open commit window, so every doubt favours the
  // design.

  function void count_pullin(longint cycle);
    longint step;
    longint refi;
    step = setup.refresh_per_bank ? SLOTS * NUM_BANKS : SLOTS;
    refi = refi_lenient();
    while (pullin_cycle < cycle) begin
      pullin_cycle++;
      pullin_phase += step;
      while (pullin_phase >= refi) begin
        pullin_phase -= refi;
        pullin_credits++;
      end
    end
  endfunction

  // Refreshes issued in the unit of the mode (REFAB, or REFPB of any bank)
  function longint refreshes_issued();
    longint most;
    if (setup.refresh_per_bank) return refpb_issued;
    most = 0;
    foreach (refresh_count[b]) if (refresh_count[b] > most) most = refresh_count[b];
    return most;
  endfunction

  function void check_pullin(longint cycle);
    longint ahead;
    ahead = refreshes_issued() - pullin_credits;
    if (ahead > ahead_peak) ahead_peak = ahead;
    if (ahead > longint'(setup.pullin_max)) begin
      fail($sformatf(
           "%0d %s issued against %0d credits at cycle %0d, %0d ahead, PULLIN_MAX is %0d",
           refreshes_issued(),
           setup.refresh_per_bank ? "REFPB" : "REFAB",
           pullin_credits,
           cycle,
           ahead,
           setup.pullin_max
           ));
      refresh_on = 0;
    end
  endfunction

  // In per-bank mode the limit counts REFPB commands, with one credit every
  // T_REFI / 16 DRAM clocks on average. One credit of slack is allowed,
  // because only the average rate is specified.
  function void check_refpb_owed(longint cycle);
    longint credits;
    longint owed;
    credits = (cycle - refresh_start_late) * SLOTS * NUM_BANKS / timing[0][T_REFI];
    owed = credits - refpb_issued;
    if (owed > longint'(owed_refpb_peak)) owed_refpb_peak = int'(owed);
    if (owed > longint'(setup.postpone_max) + 2) begin
      fail($sformatf(
           "per-bank refresh owed %0d REFPB exceeds POSTPONE_MAX + 1 = %0d (one credit of slack) at cycle %0d",
           owed,
           setup.postpone_max + 1,
           cycle
           ));
      refresh_on = 0;
    end
  endfunction

  // ---- Backdoor ------------------------------------------------------------------

  function void corrupt(int unsigned key, int unsigned symbols);
    stk_word_t word;
    bit [71:0] hit;
    word = stored(key);
    hit  = '0;
    while (symbols > 0) begin
      int unsigned lane;
      lane = rng.below(SYMBOLS);
      if (!hit[lane]) begin
        word[lane*8+:8] = word[lane*8+:8] ^ 8'(rng.range(1, 255));
        hit[lane] = 1;
        symbols--;
      end
    end
    memory[key] = word;
    stored_poison.delete(key);
  endfunction

  // ---- Row-lane breakdown ----------------------------------------------------
  // A cycle without an ACT is put in the first category that explains it:
  // a PRE on the lane, a REFPB or its T_RREFD, T_RRD_S after the last ACT,
  // a held ACT of the last ACT's group within T_RRD_L, T_FAW, a held ACT
  // dropped for a bank rule, and last no ACT held at all.

  function void row_lane(longint cycle, stk_row_cmd_t issued, bit held_act,
                         int unsigned held_group, stk_tb_noact_e noact, int unsigned pending);
    longint      last_t;
    longint      t;
    stk_tb_lane_e       kind;
    last_t = cycle * SLOTS + SLOTS - 1;
    t      = cycle * SLOTS + issued.slot;
    if (issued.valid && issued.op == ROW_ACT) begin
      kind = LANE_ACT;
    end else if (issued.valid && issued.op inside {ROW_PRE, ROW_PREA}) begin
      kind = LANE_PRE;
    end else if ((issued.valid && issued.op == ROW_REFPB) ||
                 lane_last_refpb_t + timing[0][T_RREFD] > last_t) begin
      kind = LANE_REFRESH;
    end else if (lane_last_act_t + timing[0][T_RRD_S] > last_t) begin
      kind = LANE_RRD_S;
    end else if (held_act && held_group == lane_last_act_group &&
                 lane_last_act_t + timing[0][T_RRD_L] > last_t) begin
      kind = LANE_RRD_L;
    end else if (lane_act_t.size() == 4 && lane_act_t[0] + timing[0][T_FAW] > last_t) begin
      kind = LANE_FAW;
    end else if (held_act) begin
      kind = LANE_DROPPED;
    end else begin
      kind = LANE_NO_MISS;
    end
    if (cycle >= window_start) begin
      lane_count[kind]++;
      if (kind == LANE_NO_MISS) begin
        noact_count[noact]++;
        noact_pending_sum += pending;
      end
    end

    if (issued.valid && issued.op == ROW_ACT) begin
      lane_last_act_t = t;
      lane_last_act_group = issued.bank_group;
      lane_act_t.push_back(t);
      if (lane_act_t.size() > 4) void'(lane_act_t.pop_front());
    end
    if (issued.valid && issued.op == ROW_REFPB) lane_last_refpb_t = t;
  endfunction

  function void start_window(longint cycle);
    busy_cycles  = 0;
    count_act    = 0;
    count_rd     = 0;
    count_wr     = 0;
    count_refab  = 0;
    count_refpb  = 0;
    window_start = cycle;
    clear_counts();
  endfunction

  function bit idle();
    return read_queue.size() == 0 && write_queue.size() == 0;
  endfunction
endclass

// ---- The stack: four channels and the training handshake -------------------

class stk_tb_phy_stack;
  stk_tb_phy_chan chan[4];
  stk_tb_setup    setup;

  typedef enum int {
    TR_IDLE,
    TR_BUSY,
    TR_ANSWERED
  } train_e;
  train_e      train_state;
  int unsigned train_count;
  longint      answered_cycle;
  bit          fail_training;
  bit          hang_training;
  bit          done_pulse;
  bit          error_pulse;
  int unsigned train_requests;

  function new(stk_tb_setup setup, stk_tb_rng rng);
    this.setup = setup;
    foreach (chan[c]) chan[c] = new(c, rng.seed_for(100 + c), setup);
    train_state = TR_IDLE;
    train_requests = 0;
  endfunction

  function void host_reset();
    foreach (chan[c]) chan[c].host_reset();
    train_state = TR_IDLE;
    done_pulse  = 0;
    error_pulse = 0;
  endfunction

  function void drive(longint cycle, output stk_phy_rdata_t rdata[4], output logic init_done,
                      output logic init_error);
    foreach (chan[c]) chan[c].drive(cycle, rdata[c]);
    init_done  = done_pulse;
    init_error = error_pulse;
  endfunction

  function void sample (longint cycle, bit reset_active, stk_phy_cmd_t cmd[4],
                        stk_phy_wdata_t wdata[4], logic init_req);
    done_pulse  = 0;
    error_pulse = 0;
    if (reset_active) begin
      foreach (chan[c]) begin
        if (cmd[c].row.valid || cmd[c].col.valid || wdata[c].valid) begin
          chan[c].fail($sformatf("command or write data during reset at cycle %0d", cycle));
        end
      end
      if (init_req) stk_tb_log::error("phy_init_req_o high during reset");
      return;
    end
    case (train_state)
      TR_IDLE: begin
        if (init_req) begin
          train_state = TR_BUSY;
          train_count = 0;
          train_requests++;
          stk_tb_log::info("PHY: training requested");
          foreach (chan[c]) chan[c].phase = stk_tb_phy_chan::PH_OFF;
        end
      end
      TR_BUSY: begin
        // The request may fall unanswered only when the training time-out
        // has run out.
        if (!init_req) begin
          if (setup.train_timeout == 0 || train_count + 2 < setup.train_timeout) begin
            stk_tb_log::error($sformatf(
                              "phy_init_req_o fell %0d cycles into training, time-out %0d",
                              train_count,
                              setup.train_timeout
                              ));
          end else begin
            stk_tb_log::info($sformatf(
                             "PHY: training request withdrawn after %0d cycles", train_count));
          end
          train_state = TR_IDLE;
        end else begin
          train_count++;
          if (!hang_training && train_count >= setup.train_delay) begin
            if (fail_training) begin
              error_pulse = 1;
            end else begin
              done_pulse = 1;
              foreach (chan[c]) chan[c].trained();
            end
            train_state = TR_ANSWERED;
            answered_cycle = cycle;
          end
        end
      end
      TR_ANSWERED: begin
        if (init_req && cycle > answered_cycle + 2) begin
          stk_tb_log::error("phy_init_req_o still high two cycles after training answered");
          train_state = TR_IDLE;
        end
        if (!init_req) train_state = TR_IDLE;
      end
      default: ;
    endcase
    foreach (chan[c]) chan[c].sample(cycle, cmd[c], wdata[c]);
  endfunction
endclass
