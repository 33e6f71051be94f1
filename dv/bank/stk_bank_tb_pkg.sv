// ============================================================================
// stk_bank_tb_pkg.sv
// Timing model, timing sets and command generator
// ============================================================================

package stk_bank_tb_pkg;
  import stk_pkg::*;

  localparam int BANKS = 16;
  localparam int BANKS_PER_GROUP = 4;
  localparam int BANK_KINDS = 5;
  localparam int KINDS = 12;
  localparam int RELATIONS = 3;
  localparam longint NEVER = -64'sd1000000000;
  localparam int WATCHDOG_CYCLES = 256;

  // Per-bank kinds first, so they index the history table
  typedef enum int {
    K_ACT   = 0,
    K_PRE   = 1,
    K_RD    = 2,
    K_WR    = 3,
    K_REFPB = 4,
    K_PREA  = 5,
    K_REFAB = 6,
    K_MRS   = 7,
    K_PDE   = 8,
    K_PDX   = 9,
    K_SRE   = 10,
    K_SRX   = 11
  } kind_e;

  typedef enum int {
    REL_BANK  = 0,
    REL_GROUP = 1,
    REL_OTHER = 2
  } rel_e;

  typedef enum int {
    POWER_ACTIVE = 0,
    POWER_DOWN   = 1,
    POWER_SELF   = 2
  } power_e;

  typedef struct {
    bit    valid;
    kind_e kind;
    int    bank;
    int    slot;
    int    row;
    bit    auto_pre;
  } cmd_t;

  // Readiness seen at the DUT ports, or expected by the model
  typedef struct {
    bit ok[KINDS][BANKS];
    int slot[KINDS][BANKS];
    bit next_ok[KINDS][BANKS];
  } ready_t;

  function automatic string kind_name(kind_e kind);
    case (kind)
      K_ACT:   return "ACT";
      K_PRE:   return "PRE";
      K_RD:    return "RD";
      K_WR:    return "WR";
      K_REFPB: return "REFPB";
      K_PREA:  return "PREA";
      K_REFAB: return "REFAB";
      K_MRS:   return "MRS";
      K_PDE:   return "PDE";
      K_PDX:   return "PDX";
      K_SRE:   return "SRE";
      default: return "SRX";
    endcase
  endfunction

  function automatic bit is_bank_kind(kind_e kind);
    return int'(kind) < BANK_KINDS;
  endfunction

  function automatic int imax(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic longint lmax(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // ==========================================================================
  // Timing sets
  // ==========================================================================

  class timing_set;

    // Reference set of the interface specification, section 12.3
    static function stk_timing_t reference();
      stk_timing_t t;
      t.t_rcd_rd  = 20;
      t.t_rcd_wr  = 14;
      t.t_rp      = 20;
      t.t_ras     = 45;
      t.t_rc      = 65;
      t.t_rrd_s   = 6;
      t.t_rrd_l   = 9;
      t.t_faw     = 22;
      t.t_ccd_s   = 2;
      t.t_ccd_l   = 4;
      t.t_rd2wr   = 16;
      t.t_wr2rd_s = 14;
      t.t_wr2rd_l = 21;
      t.t_rd2pre  = 6;
      t.t_wr2pre  = 32;
      t.t_rrefd   = 12;
      t.t_rfc_ab  = 504;
      t.t_rfc_pb  = 230;
      t.t_refi    = 5616;
      t.t_xp      = 11;
      t.t_cke     = 8;
      t.t_xs      = 519;
      t.t_ckesr   = 11;
      t.t_mod     = 22;
      return t;
    endfunction

    static function int pick(int high);
      return $urandom_range(high, 1);
    endfunction

    // Fields are drawn independently, so the usual orderings between
    // parameters (tCCD_L above tCCD_S, tRC above tRAS) do not always hold.
    // Scale 0 is short, 1 medium, 2 long, and 3 short with a long tFAW so
    // that the window limits activates.
    static function stk_timing_t random_set(int scale);
      stk_timing_t t;
      int high8;
      int high12;
      case (scale)
        0: begin
          high8  = 8;
          high12 = 24;
        end
        1: begin
          high8  = 40;
          high12 = 160;
        end
        3: begin
          high8  = 6;
          high12 = 12;
        end
        default: begin
          high8  = 255;
          high12 = 700;
        end
      endcase
      t.t_rcd_rd  = 8'(pick(high8));
      t.t_rcd_wr  = 8'(pick(high8));
      t.t_rp      = 8'(pick(high8));
      t.t_ras     = 8'(pick(high8));
      t.t_rc      = 8'(pick(high8));
      t.t_rrd_s   = 8'(pick(high8));
      t.t_rrd_l   = 8'(pick(high8));
      t.t_faw     = 8'(pick(high8));
      t.t_ccd_s   = 8'(pick(high8));
      t.t_ccd_l   = 8'(pick(high8));
      t.t_rd2wr   = 8'(pick(high8));
      t.t_wr2rd_s = 8'(pick(high8));
      t.t_wr2rd_l = 8'(pick(high8));
      t.t_rd2pre  = 8'(pick(high8));
      t.t_wr2pre  = 8'(pick(high8));
      t.t_rrefd   = 8'(pick(high8));
      t.t_rfc_ab  = 12'(pick(high12));
      t.t_rfc_pb  = 12'(pick(high12));
      t.t_refi    = 16'(pick(65535));
      t.t_xp      = 8'(pick(high8));
      t.t_cke     = 8'(pick(high8));
      t.t_xs      = 12'(pick(high12));
      t.t_ckesr   = 8'(pick(high8));
      t.t_mod     = 8'(pick(high8));
      if (scale == 3) t.t_faw = 8'($urandom_range(64, 24));
      return t;
    endfunction

    // Sum of the spacings, used only to label a commit as longer or shorter
    static function int weight(stk_timing_t t);
      return int'(t.t_rcd_rd) + int'(t.t_rcd_wr) + int'(t.t_rp) + int'(t.t_ras) + int'(t.t_rc) +
          int'(t.t_rrd_s) + int'(t.t_rrd_l) + int'(t.t_faw) + int'(t.t_ccd_s) + int'(t.t_ccd_l) +
          int'(t.t_rd2wr) + int'(t.t_wr2rd_s) + int'(t.t_wr2rd_l) + int'(t.t_rd2pre) +
          int'(t.t_wr2pre) + int'(t.t_rrefd) + int'(t.t_rfc_ab) + int'(t.t_rfc_pb) +
          int'(t.t_xp) + int'(t.t_cke) + int'(t.t_xs) + int'(t.t_ckesr) + int'(t.t_mod);
    endfunction

  endclass

  // ==========================================================================
  // Timing model
  // ==========================================================================
  // Keeps the DRAM clock of the latest command of every kind at every bank
  // and checks each new command against every pair rule of the timing
  // register table. Clocks are 4 per cycle plus the slot.

  class bank_model;

    stk_timing_t tm;
    int          sp               [BANK_KINDS] [BANK_KINDS] [RELATIONS];
    int          src_max          [BANK_KINDS];
    longint      last             [     BANKS] [BANK_KINDS];
    longint      chan_last        [     KINDS];
    longint      acts             [         $];
    bit          open             [     BANKS];
    int          row              [     BANKS];
    power_e      power;
    bit          pending;
    bit          blocks_copy;

    // Results
    int          violations;
    int          pessimistic_now;
    int          pessimistic_next;
    int          long_waits;
    int          streak           [     KINDS] [     BANKS];
    int          issued           [     KINDS];
    int          faw_bound;
    int          auto_pre;
    int          copies;
    longint      copy_clock;

    function new();
      violations       = 0;
      pessimistic_now  = 0;
      pessimistic_next = 0;
      long_waits       = 0;
      faw_bound        = 0;
      auto_pre         = 0;
      copies           = 0;
      foreach (issued[k]) issued[k] = 0;
      reset();
    endfunction

    function void reset();
      tm = timing_set::reference();
      build();
      foreach (last[b, k]) last[b][k] = NEVER;
      foreach (chan_last[k]) chan_last[k] = NEVER;
      acts.delete();
      foreach (open[b]) begin
        open[b] = 0;
        row[b]  = 0;
      end
      foreach (streak[k, b]) streak[k][b] = 0;
      power       = POWER_ACTIVE;
      pending     = 0;
      blocks_copy = 1;
    endfunction

    function void fail(string message);
      violations++;
      if (violations <= 20) $display("ERROR: %s", message);
    endfunction

    function rel_e relation(int a, int b);
      if (a == b) return REL_BANK;
      if (a / BANKS_PER_GROUP == b / BANKS_PER_GROUP) return REL_GROUP;
      return REL_OTHER;
    endfunction

    // ---- Pair rules -----------------------------------------------------------

    function void build();
      foreach (sp[s, d, r]) sp[s][d][r] = 0;

      // A same-bank pair is also a same-group pair
      sp[K_ACT][K_ACT][REL_BANK]     = imax(int'(tm.t_rc), int'(tm.t_rrd_l));
      sp[K_ACT][K_ACT][REL_GROUP]    = int'(tm.t_rrd_l);
      sp[K_ACT][K_ACT][REL_OTHER]    = int'(tm.t_rrd_s);
      sp[K_ACT][K_RD][REL_BANK]      = int'(tm.t_rcd_rd);
      sp[K_ACT][K_WR][REL_BANK]      = int'(tm.t_rcd_wr);
      sp[K_ACT][K_PRE][REL_BANK]     = int'(tm.t_ras);
      sp[K_PRE][K_ACT][REL_BANK]     = int'(tm.t_rp);
      sp[K_PRE][K_REFPB][REL_BANK]   = int'(tm.t_rp);
      sp[K_RD][K_PRE][REL_BANK]      = int'(tm.t_rd2pre);
      sp[K_WR][K_PRE][REL_BANK]      = int'(tm.t_wr2pre);
      sp[K_REFPB][K_ACT][REL_BANK]   = int'(tm.t_rfc_pb);
      sp[K_REFPB][K_REFPB][REL_BANK] = int'(tm.t_rfc_pb);
      for (int r = REL_GROUP; r <= REL_OTHER; r++) begin
        sp[K_REFPB][K_ACT][r]   = int'(tm.t_rrefd);
        sp[K_REFPB][K_REFPB][r] = int'(tm.t_rrefd);
      end
      for (int r = 0; r < RELATIONS; r++) begin
        int ccd;
        int wr2rd;
        ccd               = (r == REL_OTHER) ? int'(tm.t_ccd_s) : int'(tm.t_ccd_l);
        wr2rd             = (r == REL_OTHER) ? int'(tm.t_wr2rd_s) : int'(tm.t_wr2rd_l);
        sp[K_RD][K_RD][r] = ccd;
        sp[K_WR][K_WR][r] = ccd;
        sp[K_RD][K_WR][r] = imax(ccd, int'(tm.t_rd2wr));
        sp[K_WR][K_RD][r] = imax(ccd, wr2rd);
      end

      foreach (src_max[s]) begin
        src_max[s] = 0;
        for (int d = 0; d < BANK_KINDS; d++)
        for (int r = 0; r < RELATIONS; r++) src_max[s] = imax(src_max[s], sp[s][d][r]);
      end
    endfunction

    // Channel-wide rules
    function longint chan_bound(kind_e dst);
      longint bound;
      bound =
          lmax(chan_last[K_REFAB] + longint'(tm.t_rfc_ab), chan_last[K_PDX] + longint'(tm.t_xp));
      bound = lmax(bound, chan_last[K_SRX] + longint'(tm.t_xs));
      if (dst != K_MRS) bound = lmax(bound, chan_last[K_MRS] + longint'(tm.t_mod));
      if (dst == K_PDX) bound = lmax(bound, chan_last[K_PDE] + longint'(tm.t_cke));
      if (dst == K_SRX)
        bound = lmax(bound, chan_last[K_SRE] + longint'(imax(int'(tm.t_cke), int'(tm.t_ckesr))));
      return bound;
    endfunction

    // Rules from per-bank commands to a per-bank command at bank b
    function longint bank_bound(kind_e dst, int b);
      longint bound;
      bound = NEVER;
      for (int source = 0; source < BANKS; source++) begin
        rel_e r;
        r = relation(source, b);
        for (int k = 0; k < BANK_KINDS; k++) begin
          if (sp[k][dst][r] > 0) bound = lmax(bound, last[source][k] + longint'(sp[k][dst][r]));
        end
      end
      if (dst == K_ACT && acts.size() >= 4)
        bound = lmax(bound, acts[acts.size()-4] + longint'(tm.t_faw));
      return bound;
    endfunction

    // PREA counts as a PRE to every bank. REFAB, MRS, PDE and SRE need every
    // bank idle and count as an REFPB to every bank.
    function longint earliest(kind_e dst, int b);
      longint bound;
      bound = chan_bound(dst);
      if (is_bank_kind(dst)) begin
        bound = lmax(bound, bank_bound(dst, b));
      end else if (dst == K_PREA) begin
        for (int i = 0; i < BANKS; i++) bound = lmax(bound, bank_bound(K_PRE, i));
      end else if (dst != K_PDX && dst != K_SRX) begin
        for (int i = 0; i < BANKS; i++) bound = lmax(bound, bank_bound(K_REFPB, i));
      end
      return bound;
    endfunction

    function bit all_closed();
      foreach (open[b]) if (open[b]) return 0;
      return 1;
    endfunction

    // While a commit is pending only the commands of its refresh drain, and
    // PDX before it, are legal
    function bit state_ok(kind_e dst, int b);
      if (pending && !(dst inside {K_PREA, K_REFAB, K_REFPB, K_PDX})) return 0;
      case (dst)
        K_ACT, K_REFPB: return power == POWER_ACTIVE && !open[b];
        K_PRE, K_RD, K_WR: return power == POWER_ACTIVE && open[b];
        K_PREA: return power == POWER_ACTIVE;
        K_REFAB, K_MRS, K_PDE, K_SRE: return power == POWER_ACTIVE && all_closed();
        K_PDX: return power == POWER_DOWN;
        default: return power == POWER_SELF;
      endcase
    endfunction

    // ---- Expected readiness -----------------------------------------------------

    function void expected(longint cycle, output ready_t expect_ready);
      longint start;
      longint bb[BANKS][BANK_KINDS];
      longint chan[KINDS];
      start = 4 * cycle;
      foreach (bb[b, k]) bb[b][k] = bank_bound(kind_e'(k), b);
      for (int k = 0; k < KINDS; k++) chan[k] = chan_bound(kind_e'(k));
      foreach (expect_ready.ok[k, b]) begin
        expect_ready.ok[k][b]      = 0;
        expect_ready.slot[k][b]    = 0;
        expect_ready.next_ok[k][b] = 0;
      end
      for (int k = 0; k < KINDS; k++) begin
        // Channel commands are kept as bank 0
        for (int b = 0; b < (is_bank_kind(kind_e'(k)) ? BANKS : 1); b++) begin
          longint bound;
          bit     ok;
          if (is_bank_kind(kind_e'(k))) begin
            bound = lmax(bb[b][k], chan[k]);
          end else begin
            bound = chan[k];
            if (k == K_PREA) begin
              for (int i = 0; i < BANKS; i++) bound = lmax(bound, bb[i][K_PRE]);
            end else if (k != K_PDX && k != K_SRX) begin
              for (int i = 0; i < BANKS; i++) bound = lmax(bound, bb[i][K_REFPB]);
            end
          end
          ok = state_ok(kind_e'(k), b);
          expect_ready.ok[k][b] = ok && (bound <= start + 3);
          expect_ready.slot[k][b] = (bound <= start) ? 0 : int'(bound - start);
          expect_ready.next_ok[k][b] = ok && (bound <= start + 7);
        end
      end
    endfunction

    // Compares the DUT's views with the model. An optimistic view is an error,
    // a pessimistic one is counted, and a command that stays legal but never
    // ready for WATCHDOG_CYCLES is an error.
    function void compare(longint cycle, ready_t dut);
      ready_t expect_ready;
      expected(cycle, expect_ready);
      for (int k = 0; k < KINDS; k++) begin
        for (int b = 0; b < (is_bank_kind(kind_e'(k)) ? BANKS : 1); b++) begin
          string where;
          where = $sformatf("cycle %0d %s bank %0d", cycle, kind_name(kind_e'(k)), b);
          if (dut.ok[k][b] && !expect_ready.ok[k][b]) begin
            fail($sformatf("%s: ready_now set but not legal this cycle", where));
          end else if (dut.ok[k][b] && dut.slot[k][b] < expect_ready.slot[k][b]) begin
            fail($sformatf(
                 "%s: ready_now slot %0d before the earliest legal slot %0d",
                 where,
                 dut.slot[k][b],
                 expect_ready.slot[k][b]
                 ));
          end
          if (expect_ready.ok[k][b] && (!dut.ok[k][b] || dut.slot[k][b] > expect_ready.slot[k][b])) begin
            pessimistic_now++;
            streak[k][b]++;
            if (streak[k][b] == 8) long_waits++;
            if (streak[k][b] == WATCHDOG_CYCLES)
              fail($sformatf("%s: legal for %0d cycles and never ready", where, WATCHDOG_CYCLES));
          end else begin
            streak[k][b] = 0;
          end
          if (dut.next_ok[k][b] && !expect_ready.next_ok[k][b]) begin
            fail($sformatf("%s: ready_next set but not legal next cycle", where));
          end else if (!dut.next_ok[k][b] && expect_ready.next_ok[k][b]) begin
            pessimistic_next++;
          end
        end
      end
    endfunction

    // ---- Issue ------------------------------------------------------------------

    function string binding_rule(kind_e dst, int b, longint clock);
      for (int source = 0; source < BANKS; source++) begin
        for (int k = 0; k < BANK_KINDS; k++) begin
          int s;
          if (is_bank_kind(dst)) s = sp[k][dst][relation(source, b)];
          else if (dst == K_PREA) s = sp[k][K_PRE][REL_BANK];
          else s = sp[k][K_REFPB][REL_BANK];
          if (s > 0 && last[source][k] + longint'(s) > clock)
            return $sformatf(
                "%s at bank %0d, clock %0d, spacing %0d",
                kind_name(
                    kind_e'(k)
                ),
                source,
                last[source][k],
                s
            );
        end
      end
      if (chan_bound(dst) > clock) return "channel rule (REFAB, PDX, SRX, MRS, PDE or SRE)";
      if (dst == K_ACT) return "four-activate window";
      return "unknown";
    endfunction

    // Returns 1 when the command breaks a rule
    function bit check(cmd_t cmd, longint cycle);
      longint clock;
      longint bound;
      clock = 4 * cycle + longint'(cmd.slot);
      if (!state_ok(cmd.kind, cmd.bank)) begin
        fail($sformatf(
             "cycle %0d: %s to bank %0d in the wrong state (open %0d, power %0d, hold %0d)",
             cycle,
             kind_name(
                 cmd.kind
             ),
             cmd.bank,
             open[cmd.bank],
             power,
             pending
             ));
        return 1;
      end
      bound = earliest(cmd.kind, cmd.bank);
      if (clock < bound) begin
        fail($sformatf(
             "cycle %0d slot %0d: %s to bank %0d at clock %0d, legal from %0d (%s)",
             cycle,
             cmd.slot,
             kind_name(
                 cmd.kind
             ),
             cmd.bank,
             clock,
             bound,
             binding_rule(
                 cmd.kind, cmd.bank, clock
             )
             ));
        return 1;
      end
      return 0;
    endfunction

    function void record(cmd_t cmd, longint cycle);
      longint clock;
      clock = 4 * cycle + longint'(cmd.slot);
      issued[cmd.kind]++;
      case (cmd.kind)
        K_ACT: begin
          // Held back by the window: it is the latest bound and ends within the cycle
          if (acts.size() >= 4) begin
            longint window;
            window = acts[acts.size()-4] + longint'(tm.t_faw);
            if (window > clock - 4 && window >= earliest(K_ACT, cmd.bank)) faw_bound++;
          end
          last[cmd.bank][K_ACT] = lmax(last[cmd.bank][K_ACT], clock);
          acts.push_back(clock);
          if (acts.size() > 4) void'(acts.pop_front());
          open[cmd.bank] = 1;
          row[cmd.bank]  = cmd.row;
        end
        K_PRE: begin
          last[cmd.bank][K_PRE] = lmax(last[cmd.bank][K_PRE], clock);
          open[cmd.bank] = 0;
        end
        K_PREA: begin
          foreach (open[b]) begin
            last[b][K_PRE] = lmax(last[b][K_PRE], clock);
            open[b] = 0;
          end
        end
        K_RD, K_WR: begin
          last[cmd.bank][cmd.kind] = lmax(last[cmd.bank][cmd.kind], clock);
          // The hidden PRE goes to the first clock that meets every rule
          // ending at a PRE to this bank, this column command included.
          if (cmd.auto_pre) begin
            auto_pre++;
            last[cmd.bank][K_PRE] = lmax(last[cmd.bank][K_PRE], earliest(K_PRE, cmd.bank));
            open[cmd.bank] = 0;
          end
        end
        K_REFPB: last[cmd.bank][K_REFPB] = lmax(last[cmd.bank][K_REFPB], clock);
        default: begin
          chan_last[cmd.kind] = lmax(chan_last[cmd.kind], clock);
          if (cmd.kind == K_PDE) power = POWER_DOWN;
          if (cmd.kind == K_SRE) power = POWER_SELF;
          if (cmd.kind == K_PDX || cmd.kind == K_SRX) power = POWER_ACTIVE;
        end
      endcase
    endfunction

    // Row and column commands of one cycle, in slot order. On a shared slot
    // the column command is checked after the row command, and a PRE or PREA
    // that the column command would have to precede is flagged.
    function void issue(cmd_t row_cmd, cmd_t col_cmd, longint cycle);
      if (row_cmd.valid && col_cmd.valid && col_cmd.slot < row_cmd.slot) begin
        void'(check(col_cmd, cycle));
        record(col_cmd, cycle);
        void'(check(row_cmd, cycle));
        record(row_cmd, cycle);
        return;
      end
      if (row_cmd.valid) begin
        void'(check(row_cmd, cycle));
        record(row_cmd, cycle);
      end
      if (col_cmd.valid) begin
        if (row_cmd.valid && row_cmd.slot == col_cmd.slot &&
            (row_cmd.kind == K_PREA || (row_cmd.kind == K_PRE && row_cmd.bank == col_cmd.bank)))
          fail($sformatf("cycle %0d: column command and its precharge on one clock", cycle));
        void'(check(col_cmd, cycle));
        record(col_cmd, cycle);
      end
    endfunction

    // ---- Commit -----------------------------------------------------------------

    // Latest clock at which any spacing counted from an issued command ends
    function longint drain_bound();
      longint bound;
      bound = NEVER;
      foreach (last[b, k]) bound = lmax(bound, last[b][k] + longint'(src_max[k]));
      bound = lmax(bound, chan_last[K_REFAB] + longint'(tm.t_rfc_ab));
      bound = lmax(bound, chan_last[K_PDX] + longint'(tm.t_xp));
      bound = lmax(bound, chan_last[K_SRX] + longint'(tm.t_xs));
      bound = lmax(bound, chan_last[K_MRS] + longint'(tm.t_mod));
      bound = lmax(bound, chan_last[K_PDE] + longint'(tm.t_cke));
      bound = lmax(bound, chan_last[K_SRE] + longint'(imax(int'(tm.t_cke), int'(tm.t_ckesr))));
      if (acts.size() > 0) bound = lmax(bound, acts[acts.size()-1] + longint'(tm.t_faw));
      return bound;
    endfunction

    // End of a cycle. The shadow is taken in the first held cycle in which
    // the channel allows it, every spacing has ended by the next cycle and
    // nothing is issued in it or in the cycle before (nor a copy made there),
    // and every command is then taken as issued at slot 0 of the next cycle.
    function void end_cycle(longint cycle, bit commit_req, bit any_issued, stk_timing_t shadow,
                            bit allow = 1);
      bit copy;
      copy = pending && allow && !any_issued && !blocks_copy && (drain_bound() <= 4 * (cycle + 1));
      blocks_copy = any_issued || copy;
      if (copy) begin
        longint phantom;
        phantom = 4 * (cycle + 1);
        tm = shadow;
        build();
        foreach (last[b, k]) last[b][k] = phantom;
        foreach (chan_last[k]) chan_last[k] = phantom;
        acts.delete();
        repeat (4) acts.push_back(phantom);
        copies++;
        copy_clock = phantom;
      end
      pending = commit_req || (pending && !copy);
    endfunction

  endclass

  // ==========================================================================
  // Command generator
  // ==========================================================================
  // Issues only what the DUT reports ready, at the reported slot or later.
  // Every few hundred cycles it stops activating and closes every bank, so
  // that the commands needing idle banks get their turn.

  class bank_gen;

    typedef enum int {
      GEN_TRAFFIC = 0,
      GEN_CLOSE   = 1
    } mode_e;

    mode_e mode;
    int    mode_cycles;
    kind_e special;
    int    dwell;
    // Column streams, every other traffic period: banks stay open and a
    // column command goes out in every cycle that has one ready
    bit    stream;
    int    stream_periods;

    function new();
      mode           = GEN_TRAFFIC;
      mode_cycles    = $urandom_range(400, 100);
      special        = K_REFAB;
      dwell          = 0;
      stream         = 0;
      stream_periods = 0;
    endfunction

    function int late_slot(int slot);
      if ($urandom_range(3, 0) != 0) return slot;
      return $urandom_range(3, slot);
    endfunction

    function void pick(ready_t dut, bit open[BANKS], output cmd_t row_cmd, output cmd_t col_cmd);
      kind_e kinds[$];
      int    banks[$];
      int    weights[$];
      int    total;
      bit    any_open;

      row_cmd.valid = 0;
      col_cmd.valid = 0;
      row_cmd.auto_pre = 0;
      col_cmd.auto_pre = 0;
      row_cmd.row = 0;
      col_cmd.row = 0;

      any_open = 0;
      foreach (open[b]) any_open |= open[b];

      mode_cycles--;
      if (mode == GEN_TRAFFIC && mode_cycles <= 0) begin
        mode = GEN_CLOSE;
        mode_cycles = 120;
        case ($urandom_range(
            5, 0
        ))
          0: special = K_MRS;
          1: special = K_PDE;
          2: special = K_SRE;
          default: special = K_REFAB;
        endcase
      end else if (mode == GEN_CLOSE && mode_cycles <= 0) begin
        mode = GEN_TRAFFIC;
        mode_cycles = $urandom_range(400, 100);
        stream = !stream;
        if (stream) stream_periods++;
      end

      // Power-down and self-refresh exit after a short stay
      if (dut.ok[K_PDX][0] || dut.ok[K_SRX][0]) begin
        if (dwell > 0) begin
          dwell--;
          return;
        end
        row_cmd.valid = 1;
        row_cmd.kind  = dut.ok[K_PDX][0] ? K_PDX : K_SRX;
        row_cmd.bank  = 0;
        row_cmd.slot  = late_slot(dut.slot[row_cmd.kind][0]);
        return;
      end

      // Row lane
      total = 0;
      for (int b = 0; b < BANKS; b++) begin
        if (mode == GEN_TRAFFIC && dut.ok[K_ACT][b]) begin
          kinds.push_back(K_ACT);
          banks.push_back(b);
          weights.push_back(8);
        end
        if (dut.ok[K_PRE][b] && !(stream && mode == GEN_TRAFFIC && $urandom_range(
                15, 0
            ) != 0)) begin
          kinds.push_back(K_PRE);
          banks.push_back(b);
          weights.push_back(mode == GEN_CLOSE ? 20 : 2);
        end
        if (mode == GEN_TRAFFIC && dut.ok[K_REFPB][b]) begin
          kinds.push_back(K_REFPB);
          banks.push_back(b);
          weights.push_back(1);
        end
      end
      if (dut.ok[K_PREA][0] && any_open) begin
        kinds.push_back(K_PREA);
        banks.push_back(0);
        weights.push_back(mode == GEN_CLOSE ? 10 : 1);
      end
      if (mode == GEN_CLOSE && dut.ok[special][0]) begin
        kinds.push_back(special);
        banks.push_back(0);
        weights.push_back(1000);
      end
      if (mode == GEN_TRAFFIC && dut.ok[K_REFAB][0]) begin
        kinds.push_back(K_REFAB);
        banks.push_back(0);
        weights.push_back(1);
      end
      foreach (weights[i]) total += weights[i];

      if (total > 0 && $urandom_range(99, 0) < 75) begin
        int draw;
        draw = $urandom_range(total - 1, 0);
        foreach (weights[i]) begin
          if (draw < weights[i]) begin
            row_cmd.valid = 1;
            row_cmd.kind  = kinds[i];
            row_cmd.bank  = banks[i];
            row_cmd.slot  = late_slot(dut.slot[kinds[i]][banks[i]]);
            row_cmd.row   = $urandom_range(32767, 0);
            break;
          end
          draw -= weights[i];
        end
        if (row_cmd.valid && row_cmd.kind == special && mode == GEN_CLOSE) begin
          mode = GEN_TRAFFIC;
          mode_cycles = $urandom_range(400, 100);
          stream = !stream;
          if (stream) stream_periods++;
          dwell = $urandom_range(6, 0);
        end
      end

      // Column lane, skipping the bank the row command closes
      if (mode == GEN_TRAFFIC && !(row_cmd.valid && (row_cmd.kind inside {K_PREA, K_REFAB, K_MRS,
                                                                         K_PDE, K_SRE}))) begin
        int choices[$];
        for (int b = 0; b < BANKS; b++) begin
          if (row_cmd.valid && row_cmd.kind inside {K_PRE, K_REFPB} && row_cmd.bank == b) continue;
          if (dut.ok[K_RD][b]) choices.push_back(2 * b);
          if (dut.ok[K_WR][b]) choices.push_back(2 * b + 1);
        end
        if (choices.size() > 0 && (stream || $urandom_range(99, 0) < 80)) begin
          int choice;
          choice           = choices[$urandom_range(choices.size()-1, 0)];
          col_cmd.valid    = 1;
          col_cmd.bank     = choice / 2;
          col_cmd.kind     = (choice % 2) ? K_WR : K_RD;
          col_cmd.slot     = late_slot(dut.slot[col_cmd.kind][col_cmd.bank]);
          col_cmd.auto_pre = stream ? ($urandom_range(99, 0) < 2) : ($urandom_range(99, 0) < 30);
        end
      end
    endfunction

  endclass

endpackage
