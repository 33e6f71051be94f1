// ============================================================================
// stk_sched_tb_pkg.sv
// Scheduler testbench models, reference and checks
// ============================================================================

package stk_sched_tb_pkg;
  import stk_pkg::*;

  typedef enum int {
    K_READ,
    K_WRITE,
    K_RMW
  } kind_e;

  typedef enum int {
    S_PENDING,
    S_RMW_READ,
    S_RMW_MERGED,
    S_WRITTEN,
    S_DONE
  } state_e;

  // ==========================================================================
  // Log
  // ==========================================================================

  class tb_log;
    longint cycle;
    int     errors;

    function void fail(string msg);
      errors++;
      if (errors <= 20) begin
        $display("ERROR: cycle %0d: %s", cycle, msg);
      end
    endfunction
  endclass

  // ==========================================================================
  // Request record
  // ==========================================================================

  class sched_req;
    int     id;
    kind_e  kind;
    int     bank;
    int     row;
    int     column;
    int     port;
    int     slot;
    int     entry;
    int     rmw_slot;
    bit     lc;
    bit     scrub;
    int     tenant;
    state_e state;
    longint enq_cycle;

    function int line_key();
      return (bank << 19) | (row << 4) | column;
    endfunction
  endclass

  class return_exp;
    longint   due;
    int       line;
    sched_req rmw_req;
    sched_req candidates[$];
  endclass

  class timed_evt;
    longint due;
    int     entry;
    bit     rmw;
    int     slot;
    bit     skip;
  endclass

  // ==========================================================================
  // Phase settings
  // ==========================================================================

  class phase_cfg;
    string name;
    int    cycles;
    int    banks;
    int    rows;
    int    columns;
    int    enq_pct;
    int    read_pct;
    int    rmw_pct;
    int    ready_pct;
    int    drain_pct;
    int    hold_pct;
    bit    ref_per_bank;
    int    ref_banks;
    int    ref_interval;
    int    ref_urgent_after;
    int    rl;
    int    idle_close;
    int    reset_at;
    int    lc_pct;
    int    scrub_pct;
    int    pre_gap;
    stk_sched_cfg_t sched;

    function new();
      lc_pct    = 0;
      scrub_pct = 0;
      pre_gap   = 0;
      sched     = STK_SCHED_CFG_RESET;
    endfunction
  endclass

  // ==========================================================================
  // Bank model
  // ==========================================================================
  // Timing readiness is random and independent of the bank state, so the
  // scheduler's own state checks are exercised. Bank state follows the
  // issued commands, with RDA and WRA closing the bank.

  class bank_model;
    tb_log           log;
    bit              open      [NUM_BANKS];
    int              row       [NUM_BANKS];
    stk_bank_ready_t now       [NUM_BANKS];
    stk_chan_ready_t chan_now;
    int              ready_pct;
    int              pre_gap;
    longint          cycle;
    longint          col_at    [NUM_BANKS];
    bit              act_block [NUM_BANKS];
    bit              act_refuse;
    bit              col_block [NUM_BANKS];

    function new(tb_log log);
      this.log  = log;
      ready_pct = 50;
      reset();
    endfunction

    function void reset();
      for (int b = 0; b < NUM_BANKS; b++) begin
        open[b]      = 1'b0;
        row[b]       = 0;
        col_at[b]    = -1000;
        act_block[b] = 1'b0;
      end
      act_refuse = 1'b0;
    endfunction

    function stk_slot_t random_slot();
      stk_slot_t s;
      s.ok   = ($urandom_range(99) < 32'(ready_pct));
      s.slot = SLOT_W'($urandom_range(SLOTS - 1));
      return s;
    endfunction

    function stk_bank_ready_t random_bank();
      stk_bank_ready_t r;
      r.act   = random_slot();
      r.pre   = random_slot();
      r.rd    = random_slot();
      r.wr    = random_slot();
      r.refpb = random_slot();
      return r;
    endfunction

    function stk_chan_ready_t random_chan();
      stk_chan_ready_t r;
      r       = '0;
      r.prea  = random_slot();
      r.refab = random_slot();
      return r;
    endfunction

    function bit any_open();
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (open[b]) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void drive(virtual stk_sched_tb_if vif);
      for (int b = 0; b < NUM_BANKS; b++) begin
        vif.bank_state_i[b].open = open[b];
        vif.bank_state_i[b].row  = ROW_W'(row[b]);
        now[b]                   = random_bank();
        vif.ready_now_i[b]       = now[b];
        vif.ready_next_i[b]      = random_bank();
        // A stand-in for read-to-precharge: PRE waits pre_gap cycles after
        // the last column command of the bank.
        if (pre_gap > 0) begin
          if (cycle - col_at[b] <= longint'(pre_gap)) begin
            now[b].pre.ok = 1'b0;
            vif.ready_now_i[b].pre.ok = 1'b0;
          end
          if (cycle + 1 - col_at[b] <= longint'(pre_gap)) begin
            vif.ready_next_i[b].pre.ok = 1'b0;
          end
        end
        if (act_block[b]) begin
          now[b].act.ok = 1'b0;
          vif.ready_now_i[b].act.ok = 1'b0;
          vif.ready_next_i[b].act.ok = 1'b0;
        end
        // A stand-in for T_RRD_S: every ACT is refused in this cycle only,
        // so the registered ACT is dropped.
        if (act_refuse) begin
          now[b].act.ok = 1'b0;
          vif.ready_now_i[b].act.ok = 1'b0;
        end
        // Column commands of the bank held back by the staged-hit cases
        if (col_block[b]) begin
          now[b].rd.ok = 1'b0;
          now[b].wr.ok = 1'b0;
          vif.ready_now_i[b].rd.ok = 1'b0;
          vif.ready_now_i[b].wr.ok = 1'b0;
        end
      end
      chan_now        = random_chan();
      vif.chan_now_i  = chan_now;
      vif.chan_next_i = random_chan();
    endfunction

    function void check_slot(string what, stk_slot_t ready, logic [SLOT_W-1:0] slot);
      if (!ready.ok) begin
        log.fail($sformatf("%s issued without timing readiness", what));
      end else if (ready.slot != slot) begin
        log.fail($sformatf("%s at slot %0d, earliest legal slot is %0d", what, slot, ready.slot));
      end
    endfunction
  endclass

  // ==========================================================================
  // Refresh model
  // ==========================================================================

  class ref_model;
    tb_log log;
    bit    active;
    bit    urgent;
    bit    per_bank;
    int    bank;
    int    age;
    int    interval;
    int    urgent_after;
    int    banks;
    int    issued;
    int    urgent_bound;

    function new(tb_log log);
      this.log     = log;
      urgent_bound = 400;
      reset();
    endfunction

    function void reset();
      active = 1'b0;
      urgent = 1'b0;
      age    = 0;
    endfunction

    function bit affects(int b);
      return active && (!per_bank || (bank == b));
    endfunction

    function void drive(virtual stk_sched_tb_if vif);
      vif.ref_req_i.valid    = active;
      vif.ref_req_i.urgent   = urgent;
      vif.ref_req_i.per_bank = per_bank;
      vif.ref_req_i.bank     = BANK_ID_W'(bank);
    endfunction

    function void done();
      active = 1'b0;
      urgent = 1'b0;
      age    = 0;
      issued++;
    endfunction

    function void tick(bit allowed);
      if (active) begin
        age++;
        if (age >= urgent_after) begin
          urgent = 1'b1;
        end
        if (age == urgent_after + urgent_bound) begin
          log.fail($sformatf("urgent refresh not issued within %0d cycles", urgent_bound));
        end
      end else if (allowed && (interval > 0) && ($urandom_range(interval - 1) == 0)) begin
        active = 1'b1;
        urgent = 1'b0;
        age    = 0;
        bank   = $urandom_range(banks - 1);
      end
    endfunction
  endclass

  // ==========================================================================
  // Write buffer, RMW buffer and response buffer model
  // ==========================================================================
  // Stands in for the write-buffer frees, the decoder's RMW completions and
  // the channel response buffer's credit returns. Each event kind is at most
  // one per cycle.

  class buffer_model;
    timed_evt free_q     [$];
    timed_evt done_q     [$];
    int       rsp_held;
    int       drain_pct;
    timed_evt free_now;
    timed_evt done_now;
    bit       credit_now;

    function void reset();
      free_q.delete();
      done_q.delete();
      rsp_held   = 0;
      free_now   = null;
      done_now   = null;
      credit_now = 1'b0;
    endfunction

    function void add_free(longint due, int entry, bit rmw, int slot);
      timed_evt e = new();
      e.due   = due;
      e.entry = entry;
      e.rmw   = rmw;
      e.slot  = slot;
      free_q.push_back(e);
    endfunction

    function void add_done(longint due, int entry, bit skip);
      timed_evt e = new();
      e.due   = due;
      e.entry = entry;
      e.skip  = skip;
      done_q.push_back(e);
    endfunction

    function timed_evt take_due(ref timed_evt q[$], input longint cycle);
      int best = -1;
      for (int i = 0; i < q.size(); i++) begin
        if (q[i].due <= cycle && (best < 0 || q[i].due < q[best].due)) begin
          best = i;
        end
      end
      if (best < 0) return null;
      begin
        timed_evt e = q[best];
        q.delete(best);
        return e;
      end
    endfunction

    function void drive(virtual stk_sched_tb_if vif, longint cycle);
      free_now   = take_due(free_q, cycle);
      done_now   = take_due(done_q, cycle);
      credit_now = (rsp_held > 0) && ($urandom_range(99) < 32'(drain_pct));
      if (credit_now) begin
        rsp_held--;
      end
      vif.wbuf_free_i         = '0;
      vif.rmw_free_i          = '0;
      vif.rmw_done_i          = '0;
      vif.rsp_credit_return_i = credit_now;
      if (free_now != null) begin
        // entry -1 frees only the old-data slot of a skipped scrub
        vif.wbuf_free_i.valid = (free_now.entry >= 0);
        vif.wbuf_free_i.entry = ENTRY_W'(free_now.entry);
        vif.rmw_free_i.valid  = free_now.rmw;
        vif.rmw_free_i.slot   = RMW_SLOT_W'(free_now.slot);
      end
      if (done_now != null) begin
        vif.rmw_done_i.valid = 1'b1;
        vif.rmw_done_i.entry = ENTRY_W'(done_now.entry);
        vif.rmw_done_i.skip  = done_now.skip;
      end
    endfunction

    function bit empty();
      return (free_q.size() == 0) && (done_q.size() == 0) && (free_now == null) &&
          (done_now == null);
    endfunction
  endclass

  // ==========================================================================
  // Same-address order reference
  // ==========================================================================
  // Requests are kept in enqueue order. Plain reads of one line are
  // interchangeable, so an RD is first counted against the reads at the front
  // of its line and matched to one of them when its tag returns.

  class order_ref;
    tb_log     log;
    sched_req  pend          [ $];
    sched_req  occupant      [];
    int        anon[int];
    return_exp returns       [ $];
    bit        rmw_slot_busy [];
    int        rmw_in_flight;
    int        rd_in_flight;
    int        rsp_depth;
    int        rmw_depth;
    int        written;
    int        next_id;
    int        completed;

    function new(tb_log log, int depth, int rsp_depth, int rmw_depth);
      this.log       = log;
      this.rsp_depth = rsp_depth;
      this.rmw_depth = rmw_depth;
      occupant       = new[depth];
      rmw_slot_busy  = new[rmw_depth];
      reset();
    endfunction

    function void reset();
      pend.delete();
      anon.delete();
      returns.delete();
      foreach (occupant[i]) occupant[i] = null;
      foreach (rmw_slot_busy[i]) rmw_slot_busy[i] = 1'b0;
      rmw_in_flight = 0;
      rd_in_flight  = 0;
      written       = 0;
    endfunction

    function int anon_of(int line);
      return anon.exists(line) ? anon[line] : 0;
    endfunction

    function int pending_total();
      int total = pend.size();
      foreach (anon[line]) total -= anon[line];
      return total;
    endfunction

    function bit quiet();
      return (pend.size() == 0) && (written == 0) && (returns.size() == 0);
    endfunction

    // Requests still waiting for their final command on one bank and row
    function int same_row_pending(int bank, int row);
      int count = 0;
      foreach (pend[i]) begin
        if (pend[i].bank == bank && pend[i].row == row) count++;
      end
      foreach (anon[line]) begin
        if ((line >> 19) == bank && ((line >> 4) & 32'h7fff) == row) count -= anon[line];
      end
      return count;
    endfunction

    function void enqueue(sched_req r, longint cycle);
      sched_req old = occupant[r.entry];
      if (old != null) begin
        if (old.kind != K_READ) begin
          log.fail($sformatf("entry %0d reused older_count its write buffer line was freed", r.entry
                   ));
        end else if (old.state == S_PENDING && anon_of(old.line_key()) == 0) begin
          log.fail($sformatf("entry %0d reused while its read is still queued", r.entry));
        end
      end
      r.id              = next_id++;
      r.state           = S_PENDING;
      r.enq_cycle       = cycle;
      occupant[r.entry] = r;
      pend.push_back(r);
    endfunction

    function void remove(sched_req r);
      foreach (pend[i]) begin
        if (pend[i] == r) begin
          pend.delete(i);
          return;
        end
      end
      log.fail($sformatf("request %0d missing from the pending list", r.id));
    endfunction

    // A request of this bank and row that has settled and waits for a command
    function bit hit_ready(int bank, int row, longint cycle);
      int waiting = same_row_pending(bank, row);
      foreach (pend[i]) begin
        if (pend[i].bank == bank && pend[i].row == row && pend[i].enq_cycle >= cycle - 1) begin
          waiting--;
        end
      end
      return waiting > 0;
    endfunction

    // ---- RD issue ----------------------------------------------------------

    function void on_read(int bank, int row, int column, bit ap, longint due);
      int        line = (bank << 19) | (row << 4) | column;
      sched_req  front                                     [$];
      sched_req  first_other;
      return_exp exp;
      bit        expect_ap;
      first_other = null;
      foreach (pend[i]) begin
        if (pend[i].line_key() == line) begin
          if (first_other == null && pend[i].kind == K_READ) begin
            front.push_back(pend[i]);
          end else if (first_other == null) begin
            first_other = pend[i];
          end
        end
      end
      exp      = new();
      exp.due  = due;
      exp.line = line;
      if (front.size() > anon_of(line)) begin
        exp.candidates = front;
        expect_ap = (same_row_pending(bank, row) == 1);
        anon[line] = anon_of(line) + 1;
        rd_in_flight++;
        if (rd_in_flight > rsp_depth) begin
          log.fail($sformatf("%0d reads hold response credits, limit %0d", rd_in_flight, rsp_depth
                   ));
        end
      end else if (first_other != null && first_other.kind == K_RMW &&
                   first_other.state == S_PENDING) begin
        exp.rmw_req       = first_other;
        first_other.state = S_RMW_READ;
        expect_ap         = 1'b0;
        rmw_in_flight++;
        if (rmw_in_flight > rmw_depth) begin
          log.fail($sformatf(
                   "%0d RMW reads hold old-data slots, limit %0d", rmw_in_flight, rmw_depth));
        end
      end else begin
        log.fail($sformatf(
                 "RD to bank %0d row %0d column %0d with no eligible request", bank, row, column));
        return;
      end
      if (ap != expect_ap) begin
        log.fail($sformatf("RD auto-precharge %0d, expected %0d", ap, expect_ap));
      end
      returns.push_back(exp);
    endfunction

    // ---- WR issue ----------------------------------------------------------

    function sched_req on_write(stk_wr_issue_t issue, int bank, int row, int column, bit ap);
      sched_req r = occupant[issue.entry];
      int       line;
      int       older_count;
      bit       overtakes;
      bit       expect_ap;
      if (r == null || r.kind == K_READ) begin
        log.fail($sformatf("WR names entry %0d, which holds no write", issue.entry));
        return null;
      end
      if ((r.kind == K_WRITE && r.state != S_PENDING) ||
          (r.kind == K_RMW && r.state != S_RMW_MERGED)) begin
        log.fail($sformatf("WR of request %0d in state %s", r.id, r.state.name()));
        return null;
      end
      if (r.bank != bank || r.row != row || r.column != column) begin
        log.fail($sformatf(
                 "WR of entry %0d addresses %0d/%0d/%0d, request is %0d/%0d/%0d",
                 issue.entry,
                 bank,
                 row,
                 column,
                 r.bank,
                 r.row,
                 r.column
                 ));
      end
      line        = r.line_key();
      older_count = 0;
      overtakes   = 1'b0;
      foreach (pend[i]) begin
        if (pend[i] == r) break;
        if (pend[i].line_key() == line) begin
          older_count++;
          if (pend[i].kind != K_READ) overtakes = 1'b1;
        end
      end
      if (overtakes || older_count != anon_of(line)) begin
        log.fail($sformatf("WR of request %0d overtakes an older request of its line", r.id));
      end
      if (issue.rmw != (r.kind == K_RMW)) begin
        log.fail($sformatf("WR of request %0d carries rmw=%0d", r.id, issue.rmw));
      end
      if (r.kind == K_RMW && int'(issue.rmw_slot) != r.rmw_slot) begin
        log.fail($sformatf(
                 "WR of RMW %0d names slot %0d, its read used %0d", r.id, issue.rmw_slot, r.rmw_slot
                 ));
      end
      expect_ap = (same_row_pending(bank, row) == 1);
      if (ap != expect_ap) begin
        log.fail($sformatf("WR auto-precharge %0d, expected %0d", ap, expect_ap));
      end
      remove(r);
      r.state = S_WRITTEN;
      written++;
      completed++;
      return r;
    endfunction

    // ---- Read return -------------------------------------------------------

    function sched_req on_return(stk_rd_tag_t tag);
      return_exp exp = returns.pop_front();
      begin
        int bank = exp.line >> 19;
        int row = (exp.line >> 4) & 32'h7fff;
        int column = exp.line & 32'hf;
        if (int'({tag.loc.bank_group, tag.loc.bank}) != bank || int'(tag.loc.row) != row ||
            int'(tag.loc.column) != column) begin
          log.fail($sformatf(
                   "return tag loc %0d/%0d/%0d, read was to %0d/%0d/%0d",
                   {
                     tag.loc.bank_group, tag.loc.bank
                   },
                   tag.loc.row,
                   tag.loc.column,
                   bank,
                   row,
                   column
                   ));
        end
        if (tag.scrub != (exp.rmw_req != null && exp.rmw_req.scrub)) begin
          log.fail($sformatf("return tag scrub=%0d does not match the request", tag.scrub));
        end
      end
      if (exp.rmw_req != null) begin
        sched_req r = exp.rmw_req;
        if (!tag.rmw || int'(tag.entry) != r.entry) begin
          log.fail($sformatf(
                   "return tag rmw=%0d entry=%0d, expected the RMW read of entry %0d",
                   tag.rmw,
                   tag.entry,
                   r.entry
                   ));
          return null;
        end
        if (rmw_slot_busy[tag.rmw_slot]) begin
          log.fail($sformatf("RMW old-data slot %0d given out twice", tag.rmw_slot));
        end
        rmw_slot_busy[tag.rmw_slot] = 1'b1;
        r.rmw_slot = int'(tag.rmw_slot);
        return r;
      end
      if (tag.rmw) begin
        log.fail("return tag marks an RMW where a plain read was issued");
        return null;
      end
      foreach (exp.candidates[i]) begin
        sched_req c = exp.candidates[i];
        if (c.entry == int'(tag.entry) && c.state == S_PENDING) begin
          if (c.port != int'(tag.port) || c.slot != int'(tag.slot)) begin
            log.fail($sformatf(
                     "read %0d returns with port %0d slot %0d, request has %0d %0d",
                     c.id,
                     tag.port,
                     tag.slot,
                     c.port,
                     c.slot
                     ));
          end
          c.state = S_DONE;
          remove(c);
          anon[exp.line] = anon[exp.line] - 1;
          if (anon[exp.line] == 0) anon.delete(exp.line);
          completed++;
          return c;
        end
      end
      log.fail($sformatf(
               "return tag entry %0d matches no read that was eligible at issue", tag.entry));
      return null;
    endfunction

    function void on_rmw_done(int entry, bit skip);
      sched_req r = occupant[entry];
      if (r == null || r.kind != K_RMW || r.state != S_RMW_READ) begin
        log.fail($sformatf("model sent rmw_done for entry %0d not waiting for it", entry));
        return;
      end
      r.state = S_RMW_MERGED;
      // A skipped scrub retires here with no write
      if (skip) begin
        remove(r);
        r.state = S_DONE;
        occupant[entry] = null;
        completed++;
      end
    endfunction

    function void on_free(timed_evt e);
      sched_req r;
      if (e.entry < 0) begin
        rmw_slot_busy[e.slot] = 1'b0;
        rmw_in_flight--;
        return;
      end
      r = occupant[e.entry];
      if (r == null || r.state != S_WRITTEN) begin
        log.fail($sformatf("model freed entry %0d with no written request", e.entry));
        return;
      end
      r.state = S_DONE;
      occupant[e.entry] = null;
      written--;
      if (e.rmw) begin
        rmw_slot_busy[e.slot] = 1'b0;
        rmw_in_flight--;
      end
    endfunction
  endclass

  // ==========================================================================
  // Policy model
  // ==========================================================================
  // Follows the entries by index and steps the batch direction register, the
  // age-capped set, the latency-class turnaround and the exported counts one
  // cycle at a time from the rules of the datasheet. Its registered values
  // are compared with the design in every cycle.

  class policy_model;
    tb_log          log;
    stk_sched_cfg_t cfg;
    int             depth;
    bit             pend         [];
    bit             alloc        [];
    bit             is_read      [];
    bit             lc           [];
    int             tenant       [];
    bit             scrub_entry  [];
    int             bank         [];
    longint         enq          [];
    bit             aged_q       [];
    bit             mode_q;
    int             batch_q;
    int             rd_q;
    int             wr_q;
    bit             lc_force_q;
    int             exp_tenant   [NUM_TENANTS];
    int             exp_free;
    bit             exp_bank     [NUM_BANKS  ];
    int             rd_entries   [$          ];
    // events seen
    int             enter_high;
    int             enter_noread;
    int             enter_aged;
    int             leave_low;
    int             leave_empty;
    int             batch_held;
    int             lc_turns;

    function new(tb_log log, int depth);
      this.log   = log;
      this.depth = depth;
      pend       = new[depth];
      alloc      = new[depth];
      is_read    = new[depth];
      lc         = new[depth];
      tenant     = new[depth];
      scrub_entry = new[depth];
      bank       = new[depth];
      enq        = new[depth];
      aged_q     = new[depth];
      cfg        = STK_SCHED_CFG_RESET;
      reset();
    endfunction

    function void reset();
      foreach (pend[e]) begin
        pend[e]   = 1'b0;
        alloc[e]  = 1'b0;
        aged_q[e] = 1'b0;
      end
      mode_q     = 1'b0;
      batch_q    = 0;
      rd_q       = 0;
      wr_q       = 0;
      lc_force_q = 1'b0;
      exp_free   = depth;
      foreach (exp_tenant[t]) exp_tenant[t] = 0;
      foreach (exp_bank[b]) exp_bank[b] = 1'b0;
      rd_entries.delete();
      enter_high   = 0;
      enter_noread = 0;
      enter_aged   = 0;
      leave_low    = 0;
      leave_empty  = 0;
      batch_held   = 0;
      lc_turns     = 0;
    endfunction

    function int age(int e, longint cycle);
      longint a = cycle - enq[e] - 1;
      return (a > 4095) ? 4095 : int'(a);
    endfunction

    function int cap(int e);
      return lc[e] ? int'(cfg.age_cap_lc) : (is_read[e] ? int'(cfg.age_cap_rd) :
                                                         int'(cfg.age_cap_wr));
    endfunction

    // Oldest pending age-capped entry, or -1
    function int oldest_aged();
      int best = -1;
      foreach (pend[e]) begin
        if (pend[e] && aged_q[e] && (best < 0 || enq[e] < enq[best])) best = e;
      end
      return best;
    endfunction

    function void compare(virtual stk_sched_tb_if vif);
      if (vif.probe_write_mode !== mode_q) begin
        log.fail($sformatf("batch direction %0d, model expects %0d", vif.probe_write_mode, mode_q));
      end
      if (32'(vif.free_count_o) != exp_free) begin
        log.fail($sformatf("free_count_o %0d, model expects %0d", vif.free_count_o, exp_free));
      end
      foreach (exp_tenant[t]) begin
        if (32'(vif.tenant_count_o[t]) != exp_tenant[t]) begin
          log.fail(
              $sformatf(
              "tenant_count_o[%0d] %0d, model expects %0d", t, vif.tenant_count_o[t], exp_tenant[t]
              ));
        end
      end
      foreach (exp_bank[b]) begin
        if (vif.bank_pending_o[b] !== exp_bank[b]) begin
          log.fail(
              $sformatf(
              "bank_pending_o[%0d] %0d, model expects %0d", b, vif.bank_pending_o[b], exp_bank[b]));
        end
      end
    endfunction

    // One clock edge. finals retire pending entries, frees release storage,
    // skips do both, and enq_entry (or -1) is this cycle's enqueue.
    function void step(longint cycle, bit wr_fire, int finals[$], int frees[$], int enq_entry,
                       sched_req enq_req);
      bit enter;
      bit leave;
      bit next_mode;
      bit write_aged = 1'b0;
      bit lc_late = 1'b0;
      int rd = 0;
      int wr = 0;
      foreach (pend[e]) begin
        if (pend[e] && aged_q[e] && !is_read[e]) write_aged = 1'b1;
      end
      enter = (wr_q >= int'(cfg.wr_high)) || (rd_q == 0 && wr_q != 0) || write_aged;
      leave = (wr_q == 0) || (wr_q <= int'(cfg.wr_low) && batch_q >= int'(cfg.wr_min_batch));
      if (lc_force_q) next_mode = 1'b0;
      else if (!mode_q && enter) next_mode = 1'b1;
      else if (mode_q && leave) next_mode = 1'b0;
      else next_mode = mode_q;
      if (!mode_q && next_mode) begin
        if (wr_q >= int'(cfg.wr_high)) enter_high++;
        else if (rd_q == 0) enter_noread++;
        else enter_aged++;
      end
      if (mode_q && !next_mode && !lc_force_q) begin
        if (wr_q == 0) leave_empty++;
        else leave_low++;
      end
      if (mode_q && lc_force_q) lc_turns++;
      if (mode_q && !lc_force_q && wr_q != 0 && wr_q <= int'(cfg.wr_low) &&
          batch_q < int'(cfg.wr_min_batch)) begin
        batch_held++;
      end

      // registered values for the next cycle, from this cycle's state
      exp_free = depth - (enq_entry >= 0 ? 1 : 0);
      foreach (exp_tenant[t]) exp_tenant[t] = 0;
      foreach (exp_bank[b]) exp_bank[b] = 1'b0;
      // scrub entries belong to no tenant
      if (enq_entry >= 0 && !enq_req.scrub) exp_tenant[enq_req.tenant]++;
      foreach (pend[e]) begin
        if (alloc[e]) begin
          exp_free--;
          if (!scrub_entry[e]) exp_tenant[tenant[e]]++;
        end
        if (pend[e]) begin
          exp_bank[bank[e]] = 1'b1;
          if (is_read[e]) rd++;
          else wr++;
          if (lc[e] && is_read[e] && age(e, cycle) >= int'(cfg.lc_wait)) lc_late = 1'b1;
        end
        aged_q[e] = pend[e] && (age(e, cycle) >= cap(e));
      end
      batch_q    = !mode_q ? 0 : ((wr_fire && batch_q != 127) ? batch_q + 1 : batch_q);
      mode_q     = next_mode;
      rd_q       = rd;
      wr_q       = wr;
      lc_force_q = lc_late;

      // this cycle's events
      foreach (finals[i]) pend[finals[i]] = 1'b0;
      foreach (frees[i]) alloc[frees[i]] = 1'b0;
      if (enq_entry >= 0) begin
        pend[enq_entry]    = 1'b1;
        alloc[enq_entry]   = 1'b1;
        is_read[enq_entry] = (enq_req.kind == K_READ);
        lc[enq_entry]      = enq_req.lc;
        tenant[enq_entry]  = enq_req.tenant;
        scrub_entry[enq_entry] = enq_req.scrub;
        bank[enq_entry]    = enq_req.bank;
        enq[enq_entry]     = cycle;
      end
    endfunction
  endclass

  // ==========================================================================
  // Environment
  // ==========================================================================

  class sched_env;
    virtual stk_sched_tb_if vif;
    tb_log                  log;
    bank_model              banks;
    ref_model               refresh;
    buffer_model            buffers;
    order_ref               order;
    policy_model            policy;
    phase_cfg               cfg;
    int                     depth;
    int                     rsp_depth;
    int                     rmw_depth;
    bit                     enqueue_on;
    bit                     enq_now;
    sched_req               enq_req;
    longint                 last_progress;
    longint                 col_count;
    longint                 first_col;
    longint                 last_col;
    int                     hold_left;
    int                     disable_left;
    int                     age_bound;
    bit                     age_reported;
    int                     pre_on_hit;
    int                     urgent_pre_on_hit;
    int                     urgent_first_col;
    bit                     urgent_last       [NUM_BANKS];
    bit                     release_pending;
    // command logs of the directed phases
    int                     col_log_entry     [        $];
    longint                 col_log_cycle     [        $];
    int                     act_log_bank      [        $];
    longint                 act_log_cycle     [        $];
    longint                 pre_log_cycle     [        $];
    longint                 refpb_log_cycle   [        $];
    bit                     prio_check;
    int                     prio_checked;
    longint                 skip_cycle;
    bit                     force_skip;
    // power-entry PREA, commit hold and the enqueue tied to a command
    bit     [NUM_BANKS-1:0] close_now;
    bit                     hold_force;
    sched_req               trigger_req;
    bit                     trigger_row;
    stk_row_op_e            trigger_op;
    int                     trigger_bank;
    // command trace of the staged-hit cases
    bit                     trace_on;
    bit                     trace_print;
    string                  trace_text        [        $];
    longint                 trace_cycle       [        $];
    string                  expect_text       [        $];
    longint                 expect_cycle      [        $];

    function new(virtual stk_sched_tb_if vif, int unsigned seed, int depth, int rsp_depth,
                 int rmw_depth);
      this.vif       = vif;
      this.depth     = depth;
      this.rsp_depth = rsp_depth;
      this.rmw_depth = rmw_depth;
      void'($urandom(seed));
      log       = new();
      banks     = new(log);
      refresh   = new(log);
      buffers   = new();
      order     = new(log, depth, rsp_depth, rmw_depth);
      policy    = new(log, depth);
      age_bound = 5000;
      trace_print = $test$plusargs("trace");
    endfunction

    // ---- Stimulus ----------------------------------------------------------

    function sched_req random_request();
      sched_req r = new();
      int       pick = $urandom_range(99);
      r.kind   = (pick < cfg.read_pct) ? K_READ :
                 (pick < cfg.read_pct + cfg.rmw_pct) ? K_RMW : K_WRITE;
      r.bank = $urandom_range(cfg.banks - 1);
      r.row = $urandom_range(cfg.rows - 1) * 7 + 3;
      r.column = $urandom_range(cfg.columns - 1);
      r.port = $urandom_range(MAX_PORTS - 1);
      r.slot = $urandom_range(127);
      r.tenant = $urandom_range(NUM_TENANTS - 1);
      r.lc = ($urandom_range(99) < 32'(cfg.lc_pct));
      r.scrub = (r.kind == K_RMW) && ($urandom_range(99) < 32'(cfg.scrub_pct));
      return r;
    endfunction

    function stk_chan_req_t to_port(sched_req r);
      stk_chan_req_t p;
      p            = '0;
      p.write      = (r.kind != K_READ);
      p.partial    = (r.kind == K_RMW);
      p.tenant     = TENANT_W'(r.tenant);
      p.lc         = r.lc;
      p.scrub      = r.scrub;
      p.port       = PORT_W'(r.port);
      p.slot       = RSP_SLOT_W'(r.slot);
      p.bank_group = BG_W'(r.bank >> BA_W);
      p.bank       = BA_W'(r.bank);
      p.row        = ROW_W'(r.row);
      p.column     = COL_W'(r.column);
      return p;
    endfunction

    function void drive_enqueue(sched_req r);
      enq_now         = (r != null);
      enq_req         = r;
      vif.enq_valid_i = enq_now;
      vif.enq_req_i   = enq_now ? to_port(r) : '0;
    endfunction

    function void drive_controls();
      if (hold_left > 0) begin
        hold_left--;
      end else if ($urandom_range(999) < 32'(cfg.hold_pct)) begin
        hold_left = $urandom_range(20, 1);
      end
      if (disable_left > 0) begin
        disable_left--;
      end
      vif.hold_i   = (hold_left > 0) || hold_force;
      vif.enable_i = (disable_left == 0);
    endfunction

    // ---- One cycle ---------------------------------------------------------
    // Inputs are driven after the falling edge, outputs are sampled 1 ns
    // later and the models advance as the rising edge will.

    task automatic cycle(sched_req directed = null);
      bit first_after_reset = release_pending;
      @(negedge vif.clk_i);
      log.cycle++;
      if (release_pending) begin
        // First cycle after reset: the queue must take an access at once
        vif.rst_ni      = 1'b1;
        release_pending = 1'b0;
        last_progress   = log.cycle;
        #0;
        if (!vif.enq_ready_o || vif.enq_entry_o != '0) begin
          log.fail("queue not ready in the first cycle after reset");
        end
      end
      drive_controls();
      banks.cycle = log.cycle;
      banks.drive(vif);
      refresh.drive(vif);
      buffers.drive(vif, log.cycle);
      vif.close_i = close_now;
      if (directed != null) begin
        drive_enqueue(vif.enq_ready_o ? directed : null);
      end else if (enqueue_on && vif.enq_ready_o && (first_after_reset || ($urandom_range(
              99
          ) < 32'(cfg.enq_pct)))) begin
        drive_enqueue(random_request());
      end else begin
        drive_enqueue(null);
      end
      #1;
      if (trigger_req != null) fire_trigger();
      check();
    endtask

    // An enqueue can change no command of its own cycle, so it is driven
    // once this cycle's commands are seen.
    task automatic fire_trigger();
      stk_row_cmd_t row = vif.row_cmd_o;
      stk_col_cmd_t col = vif.col_cmd_o;
      bit           seen;
      if (trigger_row) begin
        seen = row.valid && (row.op == trigger_op) &&
            ((row.op == ROW_PREA) || (int'({row.bank_group, row.bank}) == trigger_bank));
      end else begin
        seen = col.valid && (col.op == COL_RDA || col.op == COL_WRA) &&
            (int'({col.bank_group, col.bank}) == trigger_bank);
      end
      if (!seen || !vif.enq_ready_o || enq_now) return;
      drive_enqueue(trigger_req);
      trigger_req = null;
      #1;
      if (vif.row_cmd_o !== row || vif.col_cmd_o !== col) begin
        log.fail($sformatf("%s: an enqueue changed the commands of its own cycle", cfg.name));
      end
    endtask

    function void check();
      bit           urgent_now                                                    [NUM_BANKS];
      stk_row_cmd_t row = vif.row_cmd_o;
      stk_col_cmd_t col = vif.col_cmd_o;
      bit           issue_ok = vif.enable_i && !vif.hold_i;
      int           row_bank = int'({row.bank_group, row.bank});
      int           col_bank = int'({col.bank_group, col.bank});
      bit           col_rd = col.valid && (col.op == COL_RD || col.op == COL_RDA);
      bit           col_ap = col.op == COL_RDA || col.op == COL_WRA;
      int           finals                                                        [        $];
      int           frees                                                         [        $];
      int           enq_entry = -1;

      for (int b = 0; b < NUM_BANKS; b++) begin
        urgent_now[b] = refresh.urgent && refresh.affects(b);
      end

      policy.compare(vif);
      if (prio_check && col.valid) check_col_priority(int'(vif.probe_col_entry));

      // ---- Status against the reference ------------------------------------
      if (vif.busy_o != (order.pending_total() > 0)) begin
        log.fail($sformatf("busy_o=%0d with %0d requests waiting", vif.busy_o, order.pending_total()
                 ));
      end
      if (vif.idle_o != order.quiet()) begin
        log.fail($sformatf("idle_o=%0d, reference quiet=%0d", vif.idle_o, order.quiet()));
      end
      if ((row.valid || col.valid) && !issue_ok) begin
        log.fail("command issued while disabled or held");
      end

      // ---- Read return ------------------------------------------------------
      begin
        bit due = (order.returns.size() > 0) && (order.returns[0].due == log.cycle);
        if (order.returns.size() > 0 && order.returns[0].due < log.cycle) begin
          log.fail("read return missed its cycle");
          void'(order.returns.pop_front());
        end
        if (vif.rd_return_valid_o != due) begin
          log.fail(
              $sformatf(
              "rd_return_valid_o=%0d, a return is%s due", vif.rd_return_valid_o, due ? "" : " not"
              ));
        end
        if (due && vif.rd_return_valid_o) begin
          sched_req r;
          if (policy.rd_entries.size() == 0 ||
              policy.rd_entries.pop_front() != int'(vif.rd_return_tag_o.entry)) begin
            log.fail("return tag entry differs from the entry of its read at issue");
          end
          r = order.on_return(vif.rd_return_tag_o);
          if (r != null && r.kind == K_RMW) begin
            buffers.add_done(log.cycle + longint'($urandom_range(14, 1)), r.entry,
                             r.scrub && (force_skip || ($urandom_range(1) == 0)));
          end else if (r != null) begin
            buffers.rsp_held++;
          end
        end
      end

      // ---- Column command ---------------------------------------------------
      if (vif.wr_issue_o.valid != (col.valid && !col_rd)) begin
        log.fail("wr_issue_o does not match the column command");
      end
      if (col.valid) begin
        last_progress = log.cycle;
        col_count++;
        if (first_col < 0) first_col = log.cycle;
        last_col = log.cycle;
        banks.col_at[col_bank] = log.cycle;
        col_log_entry.push_back(int'(vif.probe_col_entry));
        col_log_cycle.push_back(log.cycle);
        if (col_rd) begin
          policy.rd_entries.push_back(int'(vif.probe_col_entry));
          if (policy.is_read[vif.probe_col_entry]) begin
            finals.push_back(int'(vif.probe_col_entry));
            frees.push_back(int'(vif.probe_col_entry));
          end
        end else begin
          finals.push_back(int'(vif.wr_issue_o.entry));
        end
        banks.check_slot(col_rd ? "RD" : "WR",
                         col_rd ? banks.now[col_bank].rd : banks.now[col_bank].wr, col.slot);
        if (!banks.open[col_bank]) begin
          log.fail($sformatf("column command to closed bank %0d", col_bank));
        end
        // The urgent mask of the column picker is one cycle late
        if (urgent_last[col_bank] && refresh.urgent && refresh.affects(col_bank)) begin
          log.fail($sformatf("column command to bank %0d under urgent refresh", col_bank));
        end else if (refresh.urgent && refresh.affects(col_bank)) begin
          urgent_first_col++;
        end
        if (row.valid && (row.op == ROW_PREA || row.op == ROW_REFAB ||
                          ((row.op == ROW_PRE || row.op == ROW_REFPB) && row_bank == col_bank))) begin
          log.fail($sformatf("column command meets %s on bank %0d", row.op.name(), col_bank));
        end
        trace_add($sformatf("%s b%0d e%0d", col.op.name(), col_bank,
                            col_rd ? int'(vif.probe_col_entry) : int'(vif.wr_issue_o.entry)));
        if (col_rd) begin
          order.on_read(col_bank, banks.row[col_bank], int'(col.column), col_ap,
                        log.cycle + longint'(cfg.rl));
        end else begin
          sched_req r = order.on_write(
              vif.wr_issue_o, col_bank, banks.row[col_bank], int'(col.column), col_ap
          );
          if (r != null) begin
            buffers.add_free(log.cycle + longint'($urandom_range(6, 1)), r.entry, r.kind == K_RMW,
                             r.rmw_slot);
          end
        end
      end

      // ---- Row command ------------------------------------------------------
      if (row.valid) begin
        last_progress = log.cycle;
        case (row.op)
          ROW_ACT: trace_add($sformatf("ROW_ACT b%0d r%0d", row_bank, int'(row.addr[ROW_W-1:0])));
          ROW_PRE, ROW_REFPB: trace_add($sformatf("%s b%0d", row.op.name(), row_bank));
          default: trace_add(row.op.name());
        endcase
        if (row.op == ROW_ACT) begin
          act_log_bank.push_back(row_bank);
          act_log_cycle.push_back(log.cycle);
        end
        if (row.op == ROW_PRE) pre_log_cycle.push_back(log.cycle);
        if (row.op == ROW_REFPB) refpb_log_cycle.push_back(log.cycle);
        case (row.op)
          ROW_ACT: begin
            banks.check_slot("ACT", banks.now[row_bank].act, row.slot);
            if (banks.open[row_bank]) log.fail($sformatf("ACT to open bank %0d", row_bank));
            if (refresh.urgent && refresh.affects(row_bank)) begin
              log.fail($sformatf("ACT to bank %0d under urgent refresh", row_bank));
            end
          end
          ROW_PRE: begin
            banks.check_slot("PRE", banks.now[row_bank].pre, row.slot);
            if (!banks.open[row_bank]) log.fail($sformatf("PRE to closed bank %0d", row_bank));
            if (order.hit_ready(row_bank, banks.row[row_bank], log.cycle)) begin
              if (refresh.urgent && refresh.affects(row_bank)) urgent_pre_on_hit++;
              else pre_on_hit++;
            end
          end
          ROW_PREA: begin
            banks.check_slot("PREA", banks.chan_now.prea, row.slot);
          end
          ROW_REFAB: begin
            banks.check_slot("REFAB", banks.chan_now.refab, row.slot);
            if (banks.any_open()) log.fail("REFAB with a bank open");
            if (!refresh.active || refresh.per_bank) log.fail("REFAB not requested");
            refresh.done();
          end
          ROW_REFPB: begin
            banks.check_slot("REFPB", banks.now[row_bank].refpb, row.slot);
            if (banks.open[row_bank]) log.fail($sformatf("REFPB to open bank %0d", row_bank));
            if (!refresh.active || !refresh.per_bank || refresh.bank != row_bank) begin
              log.fail($sformatf("REFPB to bank %0d not requested", row_bank));
            end
            refresh.done();
          end
          default: log.fail($sformatf("row command %s not expected", row.op.name()));
        endcase
      end

      // ---- Bank state after this cycle --------------------------------------
      if (row.valid && row.op == ROW_ACT) begin
        banks.open[row_bank] = 1'b1;
        banks.row[row_bank]  = int'(row.addr[ROW_W-1:0]);
      end
      if (row.valid && row.op == ROW_PRE) banks.open[row_bank] = 1'b0;
      if (row.valid && row.op == ROW_PREA) banks.reset();
      if (col.valid && col_ap) banks.open[col_bank] = 1'b0;
      if (close_now != '0) begin
        if (issue_ok) log.fail("power-entry PREA while the scheduler is not held");
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (close_now[b]) banks.open[b] = 1'b0;
        end
      end

      // ---- Events applied at this edge --------------------------------------
      if (buffers.free_now != null) begin
        if (buffers.free_now.entry >= 0) frees.push_back(buffers.free_now.entry);
        order.on_free(buffers.free_now);
      end
      if (buffers.done_now != null) begin
        sched_req r = order.occupant[buffers.done_now.entry];
        if (buffers.done_now.skip && r != null) begin
          finals.push_back(buffers.done_now.entry);
          frees.push_back(buffers.done_now.entry);
          buffers.add_free(log.cycle + longint'($urandom_range(6, 1)), -1, 1'b1, r.rmw_slot);
          skip_cycle = log.cycle;
        end
        order.on_rmw_done(buffers.done_now.entry, buffers.done_now.skip);
      end
      if (buffers.credit_now) order.rd_in_flight--;
      buffers.free_now = null;
      buffers.done_now = null;

      // ---- Enqueue ----------------------------------------------------------
      if (enq_now) begin
        enq_req.entry = int'(vif.enq_entry_o);
        if (enq_req.entry >= depth) begin
          log.fail($sformatf("enq_entry_o %0d out of range", enq_req.entry));
        end else begin
          order.enqueue(enq_req, log.cycle);
          enq_entry = enq_req.entry;
        end
      end
      policy.step(log.cycle, col.valid && !col_rd, finals, frees, enq_entry, enq_req);

      // ---- Progress ---------------------------------------------------------
      urgent_last = urgent_now;
      refresh.tick(1'b1);
      if (order.pending_total() > 0 && issue_ok && (log.cycle - last_progress > 2000)) begin
        log.fail("no command issued for 2000 cycles with requests waiting");
        last_progress = log.cycle;
      end
      if (!vif.hold_i && vif.enable_i) begin
        foreach (order.pend[i]) begin
          if (!age_reported && (log.cycle - order.pend[i].enq_cycle > longint'(age_bound))) begin
            log.fail($sformatf(
                     "request %0d waiting for more than %0d cycles", order.pend[i].id, age_bound));
            age_reported = 1'b1;
          end
          break;
        end
      end
    endfunction

    function void trace_add(string text);
      if (trace_print) $display("cycle %0d: %s", log.cycle, text);
      if (!trace_on) return;
      trace_text.push_back(text);
      trace_cycle.push_back(log.cycle);
    endfunction

    // ---- Reset -------------------------------------------------------------

    task automatic apply_reset(int cycles);
      @(negedge vif.clk_i);
      log.cycle++;
      vif.rst_ni = 1'b0;
      drive_enqueue(null);
      repeat (cycles) begin
        @(negedge vif.clk_i);
        log.cycle++;
      end
      banks.reset();
      refresh.reset();
      buffers.reset();
      order.reset();
      vif.rl_i        = 6'(cfg.rl);
      vif.sched_cfg_i = cfg.sched;
      vif.t_faw_i     = 8'd22;
      policy.reset();
      policy.cfg = cfg.sched;
      col_log_entry.delete();
      col_log_cycle.delete();
      act_log_bank.delete();
      act_log_cycle.delete();
      pre_log_cycle.delete();
      refpb_log_cycle.delete();
      vif.idle_close_i = 8'(cfg.idle_close);
      age_reported     = 1'b0;
      hold_left        = 0;
      foreach (urgent_last[b]) urgent_last[b] = 1'b0;
      release_pending = 1'b1;
    endtask

    function void configure(phase_cfg c);
      cfg                  = c;
      banks.ready_pct      = c.ready_pct;
      banks.pre_gap        = c.pre_gap;
      buffers.drain_pct    = c.drain_pct;
      refresh.per_bank     = c.ref_per_bank;
      refresh.interval     = c.ref_interval;
      refresh.urgent_after = c.ref_urgent_after;
      refresh.banks        = c.ref_per_bank ? c.ref_banks : 1;
    endfunction

    // ---- Phases ------------------------------------------------------------

    task automatic drain(int bound);
      int waited = 0;
      enqueue_on = 1'b0;
      while (!(order.quiet() && buffers.empty() && buffers.rsp_held == 0) && waited < bound) begin
        cycle();
        waited++;
      end
      if (waited >= bound) begin
        log.fail($sformatf(
                 "%s: queue did not drain within %0d cycles (%0d waiting)",
                 cfg.name,
                 bound,
                 order.pending_total()
                 ));
      end
      cycle();
      if (!vif.idle_o || vif.busy_o) begin
        log.fail($sformatf("%s: idle_o=%0d busy_o=%0d after drain", cfg.name, vif.idle_o, vif.busy_o
                 ));
      end
    endtask

    task automatic random_phase(phase_cfg c);
      int start_completed = order.completed;
      configure(c);
      enqueue_on = 1'b1;
      apply_reset(3);
      disable_left = $urandom_range(5);
      for (int i = 0; i < c.cycles; i++) begin
        if (i == c.reset_at && c.reset_at > 0) begin
          apply_reset($urandom_range(4, 1));
          disable_left = $urandom_range(3);
        end
        cycle();
      end
      drain(8000);
      $display("phase %-8s %0d cycles, %0d requests completed, %0d refreshes", c.name, c.cycles,
               order.completed - start_completed, refresh.issued);
    endtask

    // Every request is queued while issue is disabled, then the pickers run
    // with every command always ready. Column commands must follow back to
    // back once the rows are open.
    task automatic stream_phase();
      phase_cfg c = new();
      c.name = "stream";
      c.cycles = 0;
      c.banks = 1;
      c.rows = 1;
      c.columns = 1;
      c.ready_pct = 100;
      c.drain_pct = 100;
      c.hold_pct = 0;
      c.ref_interval = 0;
      c.ref_urgent_after = 1000;
      c.ref_banks = 1;
      c.rl = 8;
      c.idle_close = 0;
      configure(c);
      apply_reset(2);
      disable_left = 1000;
      for (int i = 0; i < depth; i++) begin
        sched_req r = new();
        r.kind   = (i < depth / 2) ? K_READ : K_WRITE;
        r.bank   = (i < depth / 2) ? 0 : 5;
        r.row    = (i < depth / 2) ? 11 : 21;
        r.column = i % 16;
        r.port   = i % MAX_PORTS;
        r.slot   = i;
        cycle(r);
        if (!enq_now) begin
          log.fail("stream: queue refused an enqueue with entries free");
        end
      end
      cycle();
      if (vif.enq_ready_o) begin
        log.fail("stream: enq_ready_o high with every entry taken");
      end
      disable_left = 0;
      col_count = 0;
      first_col = -1;
      last_col = -1;
      drain(2000);
      if (col_count != longint'(depth) || last_col - first_col + 1 != longint'(depth)) begin
        log.fail($sformatf(
                 "stream: %0d column commands over %0d cycles, expected %0d back to back",
                 col_count,
                 last_col - first_col + 1,
                 depth
                 ));
      end
      $display("phase %-8s %0d column commands in %0d cycles", c.name, col_count,
               last_col - first_col + 1);
    endtask

    // Old-data slot deadlock. Every slot is taken by RMW reads of row A, an
    // urgent refresh closes A, and a younger RMW to row C of the same bank
    // opens C. Its read has no slot and the RMWs need A back.
    task automatic slot_deadlock_phase();
      phase_cfg c = new();
      int       start_completed = order.completed;
      int       waited = 0;
      bit       refreshed = 1'b0;
      c.name = "rmwslot";
      c.cycles = 0;
      c.banks = 1;
      c.rows = 2;
      c.columns = 16;
      c.ready_pct = 100;
      c.drain_pct = 100;
      c.hold_pct = 0;
      c.ref_per_bank = 1'b1;
      c.ref_banks = 1;
      c.ref_interval = 0;
      c.ref_urgent_after = 1;
      c.rl = 31;
      c.idle_close = 0;
      configure(c);
      apply_reset(2);
      disable_left = 0;

      // RMWs to row A, then one to row C
      for (int i = 0; i <= rmw_depth; i++) begin
        sched_req r = new();
        r.kind   = K_RMW;
        r.bank   = 0;
        r.row    = (i < rmw_depth) ? 3 : 10;
        r.column = i % 16;
        r.port   = 0;
        r.slot   = i;
        cycle(r);
        if (!enq_now) begin
          log.fail("rmwslot: queue refused an enqueue with entries free");
        end
      end

      // Urgent refresh of the bank once every slot is taken
      while (!refreshed && waited < 200) begin
        if (order.rmw_in_flight == rmw_depth) begin
          refresh.active   = 1'b1;
          refresh.urgent   = 1'b1;
          refresh.per_bank = 1'b1;
          refresh.bank     = 0;
          refresh.age      = 0;
          refreshed        = 1'b1;
        end
        cycle();
        waited++;
      end
      if (!refreshed) begin
        log.fail($sformatf(
                 "rmwslot: %0d RMW reads took slots, expected %0d", order.rmw_in_flight, rmw_depth
                 ));
      end

      drain(6000);
      $display("phase %-8s %0d requests completed, %0d refreshes", c.name,
               order.completed - start_completed, refresh.issued);
    endtask

    // Open rows close after the idle timeout once the queue is empty.
    task automatic idle_close_check();
      int waited = 0;
      while (banks.any_open() && waited < 300) begin
        cycle();
        waited++;
      end
      if (banks.any_open()) begin
        log.fail($sformatf("%s: open rows not closed 300 cycles after the queue emptied", cfg.name
                 ));
      end
    endtask


    // ==========================================================================
    // Directed policy phases
    // ==========================================================================

    // Column priority of the model: age-capped, latency-class read, batch
    // direction, then age
    function bit col_better(int a, int b);
      bit dir_a = policy.mode_q ? !policy.is_read[a] : policy.is_read[a];
      bit dir_b = policy.mode_q ? !policy.is_read[b] : policy.is_read[b];
      if (policy.aged_q[a] != policy.aged_q[b]) return policy.aged_q[a];
      if ((policy.lc[a] && policy.is_read[a]) != (policy.lc[b] && policy.is_read[b])) begin
        return policy.lc[a] && policy.is_read[a];
      end
      if (dir_a != dir_b) return dir_a;
      return policy.enq[a] < policy.enq[b];
    endfunction

    // Row priority of the model: latency class, age-capped, then age. Entries
    // that are neither go first when outside the bank group of the ACT chosen
    // just before, and then when in the batch direction.
    function bit row_better(int a, int b, int busy_group);
      bit other_a = (policy.bank[a] >> BA_W) != busy_group;
      bit other_b = (policy.bank[b] >> BA_W) != busy_group;
      bit dir_a = policy.mode_q ? !policy.is_read[a] : policy.is_read[a];
      bit dir_b = policy.mode_q ? !policy.is_read[b] : policy.is_read[b];
      if (policy.lc[a] != policy.lc[b]) return policy.lc[a];
      if (policy.aged_q[a] != policy.aged_q[b]) return policy.aged_q[a];
      if (!policy.lc[a] && !policy.aged_q[a]) begin
        if (other_a != other_b) return other_a;
        if (dir_a != dir_b) return dir_a;
      end
      return policy.enq[a] < policy.enq[b];
    endfunction

    // Every pending entry is a ready row hit in the priority phases
    function void check_col_priority(int entry);
      int best = -1;
      foreach (policy.pend[e]) begin
        if (policy.pend[e] && (best < 0 || col_better(e, best))) best = e;
      end
      prio_checked++;
      if (best != entry) begin
        log.fail($sformatf(
                 "%s: column command for entry %0d, model expects entry %0d", cfg.name, entry, best
                 ));
      end
    endfunction

    function sched_req directed_req(kind_e kind, int bank, int row, int column, bit lc);
      sched_req r = new();
      r.kind   = kind;
      r.bank   = bank;
      r.row    = row;
      r.column = column;
      r.port   = 0;
      r.slot   = column;
      r.tenant = bank % NUM_TENANTS;
      r.lc     = lc;
      r.scrub  = 1'b0;
      return r;
    endfunction

    task automatic directed_setup(string name, stk_sched_cfg_t sched);
      phase_cfg c = new();
      c.name             = name;
      c.cycles           = 0;
      c.banks            = NUM_BANKS;
      c.rows             = 1;
      c.columns          = 16;
      c.ready_pct        = 100;
      c.drain_pct        = 100;
      c.hold_pct         = 0;
      c.ref_interval     = 0;
      c.ref_urgent_after = 1000;
      c.ref_banks        = 1;
      c.rl               = 8;
      c.idle_close       = 0;
      c.sched            = sched;
      configure(c);
      apply_reset(2);
      disable_left = 0;
    endtask

    // Queued with issue disabled, so every entry settles before the pickers run
    task automatic enqueue_held(sched_req list[$]);
      disable_left = 100000;
      foreach (list[i]) begin
        cycle(list[i]);
        if (!enq_now) log.fail($sformatf("%s: queue refused an enqueue", cfg.name));
      end
    endtask

    function stk_sched_cfg_t quiet_policy();
      stk_sched_cfg_t sc = STK_SCHED_CFG_RESET;
      sc.age_cap_lc = 12'd4095;
      sc.age_cap_rd = 12'd4095;
      sc.age_cap_wr = 12'd4095;
      sc.lc_wait    = 12'd4095;
      sc.wr_high    = 7'd64;
      return sc;
    endfunction

    // ---- Column priority levels ---------------------------------------------
    // Writes, reads and latency-class reads to one open row. With aged set the
    // writes pass their age cap before issue starts.
    task automatic col_priority_phase(bit aged);
      stk_sched_cfg_t sc = quiet_policy();
      sched_req       list                [$];
      if (aged) sc.age_cap_wr = 12'd20;
      directed_setup(aged ? "colaged" : "colprio", sc);
      for (int i = 0; i < 9; i++) begin
        kind_e k = (i % 3 == 0) ? K_WRITE : K_READ;
        list.push_back(directed_req(k, 0, 3, i, (i % 3 == 2)));
      end
      enqueue_held(list);
      repeat (40) cycle();
      prio_check   = 1'b1;
      prio_checked = 0;
      disable_left = 0;
      drain(2000);
      prio_check = 1'b0;
      if (prio_checked != list.size()) begin
        log.fail(
            $sformatf(
            "%s: %0d column commands checked, expected %0d", cfg.name, prio_checked, list.size()));
      end
      $display("phase %-8s %0d column commands in model priority order", cfg.name, prio_checked);
    endtask

    // ---- Row priority levels ------------------------------------------------
    // Misses to closed banks are queued while issue is disabled, and the ACT
    // order must follow the model's row priority. Every ACT is chosen while the
    // one before it is registered, so its bank group is the busy one.
    task automatic act_order_phase(string name, stk_sched_cfg_t sc, sched_req list[$]);
      int expect_bank[$];
      int order_entry[$];
      int busy_group = -1;
      directed_setup(name, sc);
      enqueue_held(list);
      repeat (40) cycle();
      foreach (policy.pend[e]) if (policy.pend[e]) order_entry.push_back(e);
      while (order_entry.size() > 0) begin
        int best = 0;
        foreach (order_entry[i]) begin
          if (row_better(order_entry[i], order_entry[best], busy_group)) best = i;
        end
        expect_bank.push_back(policy.bank[order_entry[best]]);
        busy_group = policy.bank[order_entry[best]] >> BA_W;
        order_entry.delete(best);
      end
      disable_left = 0;
      drain(2000);
      if (act_log_bank.size() != expect_bank.size()) begin
        log.fail($sformatf(
                 "%s: %0d ACTs, expected %0d", name, act_log_bank.size(), expect_bank.size()));
      end else begin
        foreach (expect_bank[i]) begin
          if (act_log_bank[i] != expect_bank[i]) begin
            log.fail($sformatf(
                     "%s: ACT %0d to bank %0d, model expects bank %0d",
                     name,
                     i,
                     act_log_bank[i],
                     expect_bank[i]
                     ));
          end
        end
      end
      $display("phase %-8s ACT order %p", name, act_log_bank);
    endtask

    task automatic row_priority_phase();
      stk_sched_cfg_t sc = quiet_policy();
      sched_req       list[$];
      sc.age_cap_wr = 12'd20;
      list.push_back(directed_req(K_READ, 0, 3, 0, 1'b0));
      list.push_back(directed_req(K_WRITE, 1, 3, 0, 1'b0));
      list.push_back(directed_req(K_READ, 2, 3, 0, 1'b1));
      list.push_back(directed_req(K_READ, 3, 3, 0, 1'b0));
      list.push_back(directed_req(K_WRITE, 4, 3, 0, 1'b1));
      act_order_phase("rowprio", sc, list);
    endtask

    // ---- Bank groups of consecutive ACTs ------------------------------------
    // Three misses in bank group 0, two in group 1 and one in group 2, oldest
    // first. Age alone gives banks 0, 1, 2, 4, 5, 8, and the group rule gives
    // 0, 4, 1, 5, 2, 8.
    task automatic row_group_phase();
      sched_req list[$];
      int       banks_by_age[6] = '{0, 1, 2, 4, 5, 8};
      int       expect_order[6] = '{0, 4, 1, 5, 2, 8};
      foreach (banks_by_age[i]) list.push_back(directed_req(K_READ, banks_by_age[i], 3, i, 1'b0));
      act_order_phase("rowgrp", quiet_policy(), list);
      if (act_log_bank.size() != 6) begin
        log.fail($sformatf("rowgrp: %0d ACTs, expected 6", act_log_bank.size()));
      end else begin
        foreach (expect_order[i]) begin
          if (act_log_bank[i] != expect_order[i]) begin
            log.fail($sformatf("rowgrp: ACT order %p, expected %p", act_log_bank, expect_order));
            break;
          end
        end
      end
    endtask

    // ---- Batch direction of ACTs --------------------------------------------
    // Two writes and two reads in four bank groups. In write mode (HIGH of 2)
    // the two younger writes are activated first. In read mode a read is
    // queued first, so that the channel never sees writes alone, and the
    // youngest entry, a read, is activated second.
    task automatic row_direction_phase(bit write_first);
      stk_sched_cfg_t sc = quiet_policy();
      sched_req       list[$];
      if (write_first) begin
        sc.wr_high = 7'd2;
        list.push_back(directed_req(K_READ, 0, 3, 0, 1'b0));
        list.push_back(directed_req(K_READ, 4, 3, 1, 1'b0));
        list.push_back(directed_req(K_WRITE, 8, 3, 2, 1'b0));
        list.push_back(directed_req(K_WRITE, 12, 3, 3, 1'b0));
      end else begin
        list.push_back(directed_req(K_READ, 0, 3, 0, 1'b0));
        list.push_back(directed_req(K_WRITE, 4, 3, 1, 1'b0));
        list.push_back(directed_req(K_WRITE, 8, 3, 2, 1'b0));
        list.push_back(directed_req(K_READ, 12, 3, 3, 1'b0));
      end
      act_order_phase(write_first ? "rowdirw" : "rowdirr", sc, list);
      if (act_log_bank.size() != 4 || act_log_bank[0] != (write_first ? 8 : 0) ||
          act_log_bank[1] != 12) begin
        log.fail($sformatf("%s: ACT order %p, expected %0d and %0d first", cfg.name, act_log_bank,
                           write_first ? 8 : 0, 12));
      end
    endtask

    // ---- Row commands back to back ------------------------------------------
    // Misses to eight closed banks take eight ACTs in eight cycles, because
    // the row picker chooses for another bank while a command is registered.
    task automatic row_stream_phase();
      sched_req list[$];
      directed_setup("rowstrm", quiet_policy());
      for (int i = 0; i < 8; i++) begin
        list.push_back(directed_req(K_READ, ((i % 4) * 4) + (i / 4), 3, i, 1'b0));
      end
      enqueue_held(list);
      repeat (3) cycle();
      disable_left = 0;
      drain(2000);
      if (act_log_cycle.size() != 8 || act_log_cycle[7] - act_log_cycle[0] != 7) begin
        log.fail($sformatf(
                 "rowstrm: %0d ACTs over %0d cycles, expected 8 back to back",
                 act_log_cycle.size(),
                 act_log_cycle.size() > 0 ? act_log_cycle[$] - act_log_cycle[0] + 1 : 0
                 ));
      end
      $display("phase %-8s %0d ACTs in %0d cycles", cfg.name, act_log_cycle.size(),
               act_log_cycle.size() > 0 ? act_log_cycle[$] - act_log_cycle[0] + 1 : 0);
    endtask

    // ---- Refresh in spare row-lane cycles ------------------------------------
    // Misses to eight closed banks and a per-bank refresh that is not urgent,
    // for bank 10, which has no queued work. Every cycle from the first ACT
    // carries an ACT except the one in which readiness refuses the registered
    // ACT, and the model expects the REFPB in exactly that cycle. Without a
    // refused cycle it expects the REFPB in the first cycle after the last
    // ACT. A second part requests bank 0 while its miss is queued, and the
    // REFPB must come after that miss has issued its read.
    task automatic ref_spare_phase(int refuse_after);
      sched_req list[$];
      longint   refused = -1;
      longint   expect_refpb;
      longint   first_act;
      int       expect_acts;
      string    name;
      name = (refuse_after < 0) ? "refidle" : "refspare";
      directed_setup(name, quiet_policy());
      refresh.per_bank = 1'b1;
      for (int i = 0; i < 8; i++) begin
        list.push_back(directed_req(K_READ, ((i % 4) * 4) + (i / 4), 3, i, 1'b0));
      end
      enqueue_held(list);
      repeat (3) cycle();
      refresh.active = 1'b1;
      refresh.urgent = 1'b0;
      refresh.age    = 0;
      refresh.bank   = 10;
      disable_left   = 0;
      for (int n = 0; n < 40; n++) begin
        banks.act_refuse = (refuse_after >= 0) && (refused < 0) &&
            (act_log_cycle.size() == refuse_after);
        cycle();
        if (banks.act_refuse) refused = log.cycle;
        banks.act_refuse = 1'b0;
      end
      expect_acts = 8;
      if (act_log_cycle.size() != expect_acts || refpb_log_cycle.size() != 1) begin
        log.fail($sformatf("%s: %0d ACTs and %0d REFPB, expected %0d and 1", name,
                           act_log_cycle.size(), refpb_log_cycle.size(), expect_acts));
      end else begin
        first_act    = act_log_cycle[0];
        expect_refpb = (refused >= 0) ? refused : first_act + 8;
        if (refpb_log_cycle[0] != expect_refpb) begin
          log.fail($sformatf("%s: REFPB in cycle %0d, model expects %0d", name,
                             refpb_log_cycle[0] - first_act, expect_refpb - first_act));
        end
        foreach (act_log_cycle[i]) begin
          longint step = longint'(i);
          longint want = first_act + step + ((refused >= 0 && first_act + step >= refused) ? 1 : 0);
          if (act_log_cycle[i] != want) begin
            log.fail($sformatf("%s: ACT %0d in cycle %0d, model expects %0d", name, i,
                               act_log_cycle[i] - first_act, want - first_act));
          end
        end
      end
      $display("phase %-8s %0d ACTs, REFPB %0d cycles after the first ACT", name,
               act_log_cycle.size(),
               (refpb_log_cycle.size() > 0 && act_log_cycle.size() > 0) ?
               refpb_log_cycle[0] - act_log_cycle[0] : -1);
      drain(2000);

      // The requested bank holds a queued miss
      if (refuse_after >= 0) begin
        sched_req victim;
        longint   done_at;
        directed_setup("refbusy", quiet_policy());
        refresh.per_bank = 1'b1;
        list.delete();
        victim = directed_req(K_READ, 0, 3, 0, 1'b0);
        list.push_back(victim);
        enqueue_held(list);
        repeat (3) cycle();
        refresh.active = 1'b1;
        refresh.urgent = 1'b0;
        refresh.age    = 0;
        refresh.bank   = 0;
        disable_left   = 0;
        done_at        = -1;
        for (int n = 0; n < 60; n++) begin
          cycle();
          if (done_at < 0 && col_log_cycle.size() > 0) done_at = col_log_cycle[$];
        end
        if (refpb_log_cycle.size() != 1 || done_at < 0 || refpb_log_cycle[0] <= done_at) begin
          log.fail($sformatf("refbusy: %0d REFPB, first in cycle %0d, read done in cycle %0d",
                             refpb_log_cycle.size(),
                             refpb_log_cycle.size() > 0 ? refpb_log_cycle[0] : -1, done_at));
        end
        $display("phase %-8s REFPB %0d cycles after the read of the queued miss", "refbusy",
                 refpb_log_cycle.size() > 0 ? refpb_log_cycle[0] - done_at : -1);
        drain(2000);
      end
    endtask

    // ---- Activate held for a latency-class miss -----------------------------
    // The latency-class read's bank refuses its ACT for a while. Meanwhile a
    // non-latency-class ACT may not take the fourth place of the window.
    task automatic lc_act_phase();
      sched_req list                  [$];
      int       window = (22 + 2) / 4;
      int       lc_entry;
      int       held = 0;
      bit       lc_open = 1'b0;
      int       seen = 0;
      directed_setup("lcact", quiet_policy());
      list.push_back(directed_req(K_READ, 0, 3, 0, 1'b1));
      for (int b = 1; b < 13; b++) list.push_back(directed_req(K_READ, b, 3, 0, 1'b0));
      banks.act_block[0] = 1'b1;
      enqueue_held(list);
      lc_entry = list[0].entry;
      repeat (3) cycle();
      disable_left = 0;
      for (int n = 0; n < 80; n++) begin
        int in_window = 0;
        if (n == 60) banks.act_block[0] = 1'b0;
        cycle();
        foreach (act_log_cycle[i]) begin
          if (act_log_cycle[i] >= log.cycle - longint'(window) && act_log_cycle[i] < log.cycle)
            in_window++;
        end
        if (act_log_cycle.size() > seen && act_log_cycle[$] == log.cycle) begin
          if (act_log_bank[$] == 0) begin
            lc_open = 1'b1;
          end else if (!lc_open && in_window > 2) begin
            log.fail(
                $sformatf(
                "lcact: ACT with %0d ACTs in the window while a latency-class miss waits", in_window
                ));
          end
        end else if (!lc_open && in_window > 2) begin
          held++;
        end
        seen = act_log_cycle.size();
      end
      drain(2000);
      if (held == 0)
        log.fail("lcact: no cycle with a full window and a waiting latency-class miss");
      if (act_log_bank.size() != 13) begin
        log.fail($sformatf("lcact: %0d ACTs, expected 13", act_log_bank.size()));
      end
      $display("phase %-8s %0d cycles with three ACTs in the window, %0d ACTs", cfg.name, held,
               act_log_bank.size());
    endtask

    // ---- Bounded wait of an age-capped entry ---------------------------------
    // A write to row 10 of bank 0 waits behind a stream of reads to row 3, one
    // in three of the latency class. PRE needs pre_gap quiet cycles, so every
    // read restarts the wait for it.
    task automatic bounded_phase();
      stk_sched_cfg_t sc = quiet_policy();
      sched_req       victim;
      longint         active_from;
      longint         issued = -1;
      int             passes = 0;
      int             bound;
      int             gap = 4;
      int             col_seen;
      sc.age_cap_wr  = 12'd30;
      sc.lc_pass_max = 4'd2;
      directed_setup("bounded", sc);
      cfg.pre_gap = gap;
      banks.pre_gap = gap;
      // Datasheet bound of the oldest entry, C + 3 + S, with every timing but
      // the stand-in read-to-precharge gap ready at once
      bound = int'(sc.age_cap_wr) + 3 + (int'(sc.lc_pass_max) + 1) * (gap + 1) + (22 + 2) / 4 + 3;
      cycle(directed_req(K_READ, 0, 3, 0, 1'b0));
      cycle(directed_req(K_READ, 0, 3, 1, 1'b0));
      victim = directed_req(K_WRITE, 0, 10, 0, 1'b0);
      cycle(victim);
      active_from = victim.enq_cycle + longint'(sc.age_cap_wr) + 3;
      vif.tb_bound_on = 1'b1;
      vif.tb_bound    = bound;
      col_seen = col_log_entry.size();
      for (int n = 0; n < 400 && issued < 0; n++) begin
        vif.tb_wait = int'(log.cycle - victim.enq_cycle);
        cycle(directed_req(K_READ, 0, 3, (n + 2) % 16, (n % 3) == 0));
        while (col_seen < col_log_entry.size()) begin
          int e = col_log_entry[col_seen];
          if (e == victim.entry && !policy.is_read[e]) begin
            issued = col_log_cycle[col_seen];
          end else if (col_log_cycle[col_seen] >= active_from && policy.enq[e] > victim.enq_cycle) begin
            if (policy.lc[e]) passes++;
            else log.fail($sformatf("bounded: younger entry %0d issued to the reserved bank", e));
          end
          col_seen++;
        end
      end
      vif.tb_bound_on = 1'b0;
      drain(4000);
      if (issued < 0) begin
        log.fail("bounded: the age-capped write never issued");
      end else if (issued - victim.enq_cycle > longint'(bound)) begin
        log.fail($sformatf(
                 "bounded: write waited %0d cycles, bound %0d", issued - victim.enq_cycle, bound));
      end
      if (passes > int'(sc.lc_pass_max)) begin
        log.fail($sformatf(
                 "bounded: %0d latency-class passes, LC_PASS_MAX %0d", passes, sc.lc_pass_max));
      end
      $display("phase %-8s write waited %0d cycles (bound %0d), %0d latency-class passes",
               cfg.name, issued - victim.enq_cycle, bound, passes);
    endtask

    // ---- Idle close after a skipped scrub -----------------------------------
    // A scrub read leaves its row open and a skip retires it with no write,
    // so only the idle timer closes the row, IDLE_CLOSE + 2 cycles later.
    task automatic idle_scrub_phase();
      sched_req r;
      bit       found = 1'b0;
      directed_setup("idlescrb", quiet_policy());
      cfg.idle_close   = 16;
      vif.idle_close_i = 8'd16;
      force_skip       = 1'b1;
      skip_cycle       = -1;
      r                = directed_req(K_RMW, 0, 3, 0, 1'b0);
      r.scrub          = 1'b1;
      cycle(r);
      drain(400);
      repeat (40) cycle();
      force_skip = 1'b0;
      foreach (pre_log_cycle[i]) begin
        if (pre_log_cycle[i] == skip_cycle + 16 + 2) found = 1'b1;
      end
      if (skip_cycle < 0 || !found || pre_log_cycle.size() != 1) begin
        log.fail($sformatf(
                 "idlescrb: skip at %0d, PREs at %p, expected one at skip + 18",
                 skip_cycle,
                 pre_log_cycle
                 ));
      end
      $display("phase %-8s row closed %0d cycles after the skip", cfg.name,
               pre_log_cycle.size() > 0 ? pre_log_cycle[0] - skip_cycle : -1);
    endtask

    // ==========================================================================
    // Row hit of the staged entry
    // ==========================================================================
    // Each case changes the row-hit state of an entry in its enqueue cycle or
    // in its staging cycle, by an ACT, PRE, PREA, power-entry PREA or
    // auto-precharge to its bank, and checks every command of the case, its
    // cycle and its auto-precharge bit against the timeline of the datasheet.
    // Every command is ready in every cycle unless a case holds it back, so
    // an entry enqueued in cycle N is picked from N + 2, a row command chosen
    // in cycle N issues in N + 1, and the bank state follows one cycle after
    // each command.

    task automatic stage_setup(string name);
      directed_setup(name, quiet_policy());
      enqueue_on  = 1'b0;
      close_now   = '0;
      hold_force  = 1'b0;
      trigger_req = null;
      foreach (banks.col_block[b]) banks.col_block[b] = 1'b0;
      trace_on = 1'b0;
    endtask

    // A skipped scrub leaves its row open with no entry queued
    task automatic open_row(int bank, int row);
      sched_req r = directed_req(K_RMW, bank, row, 15, 1'b0);
      r.scrub    = 1'b1;
      force_skip = 1'b1;
      cycle(r);
      drain(400);
      force_skip = 1'b0;
      if (!banks.open[bank] || banks.row[bank] != row) begin
        log.fail($sformatf("%s: bank %0d not open on row %0d after the scrub", cfg.name, bank, row));
      end
    endtask

    function void trace_start();
      trace_text.delete();
      trace_cycle.delete();
      expect_text.delete();
      expect_cycle.delete();
      trace_on = 1'b1;
    endfunction

    function void expect_cmd(longint at, string text);
      expect_cycle.push_back(at);
      expect_text.push_back(text);
    endfunction

    function string col_cmd(string op, sched_req r);
      return $sformatf("%s b%0d e%0d", op, r.bank, r.entry);
    endfunction

    function string act_cmd(int bank, int row);
      return $sformatf("ROW_ACT b%0d r%0d", bank, row);
    endfunction

    // Enqueue r in the first cycle that carries the command, within bound
    task automatic enqueue_at(sched_req r, bit row_cmd, stk_row_op_e op, int bank, int bound);
      trigger_req  = r;
      trigger_row  = row_cmd;
      trigger_op   = op;
      trigger_bank = bank;
      for (int n = 0; n < bound && trigger_req != null; n++) cycle();
      if (trigger_req != null) begin
        log.fail($sformatf("%s: the command to enqueue beside did not issue within %0d cycles",
                           cfg.name, bound));
        trigger_req = null;
      end
    endtask

    // An expected cycle below zero checks the order only
    task automatic trace_finish();
      bit same;
      drain(600);
      trace_on = 1'b0;
      same = (trace_text.size() == expect_text.size());
      foreach (expect_text[i]) begin
        if (!same) break;
        if (trace_text[i] != expect_text[i] ||
            (expect_cycle[i] >= 0 && trace_cycle[i] != expect_cycle[i])) begin
          same = 1'b0;
        end
      end
      if (!same) begin
        log.fail($sformatf("%s: commands differ from the model", cfg.name));
        foreach (expect_text[i]) $display("  expected cycle %0d: %s", expect_cycle[i], expect_text[i]);
        foreach (trace_text[i]) $display("  seen     cycle %0d: %s", trace_cycle[i], trace_text[i]);
      end
      $display("phase %-8s %0d commands as the model predicts", cfg.name,
               same ? trace_text.size() : 0);
    endtask

    // ---- ACT to the bank -----------------------------------------------------
    // An enqueue in the cycle of an ACT to its row hits from then on, so the
    // older read of the row is not the last one and issues without
    // auto-precharge. A later ACT to another row leaves the entry a miss.
    task automatic hit_act_case(bit same_row, bit staged);
      sched_req y = directed_req(K_READ, 0, 3, 0, 1'b0);
      sched_req x = directed_req(K_READ, 0, same_row ? 3 : 10, 1, 1'b0);
      longint   t;
      string    variant = same_row ? "" : "o";
      stage_setup({"hitact", variant, staged ? "s" : "e"});
      trace_start();
      cycle(y);
      if (staged) begin
        cycle();
        cycle(x);
        t = x.enq_cycle + 1;
      end else begin
        enqueue_at(x, 1'b1, ROW_ACT, 0, 10);
        t = x.enq_cycle;
      end
      expect_cmd(y.enq_cycle + 3, act_cmd(0, 3));
      if (same_row) begin
        expect_cmd(t + 1, col_cmd("COL_RD", y));
        expect_cmd(t + 2, col_cmd("COL_RDA", x));
      end else begin
        // Y keeps its row while it can issue, so X is activated after the RDA
        expect_cmd(t + 1, col_cmd("COL_RDA", y));
        expect_cmd(t + 3, act_cmd(0, 10));
        expect_cmd(t + 4, col_cmd("COL_RDA", x));
      end
      trace_finish();
    endtask

    // ---- PRE of the bank -----------------------------------------------------
    // A miss to row 10 precharges row 3. An entry of row 3 enqueued or staged
    // in the cycle of that PRE is a miss and waits for its own ACT. With the
    // PRE to another bank its hit is kept.
    task automatic hit_pre_case(bit staged, bit other_bank);
      int       pre_bank = other_bank ? 1 : 0;
      sched_req z = directed_req(K_READ, pre_bank, 10, 0, 1'b0);
      sched_req x = directed_req(K_READ, 0, 3, 1, 1'b0);
      longint   t;
      string    variant = other_bank ? "o" : "";
      stage_setup({"hitpre", variant, staged ? "s" : "e"});
      open_row(0, 3);
      if (other_bank) open_row(1, 3);
      trace_start();
      cycle(z);
      if (staged) begin
        cycle();
        cycle(x);
        t = x.enq_cycle + 1;
      end else begin
        enqueue_at(x, 1'b1, ROW_PRE, pre_bank, 10);
        t = x.enq_cycle;
      end
      expect_cmd(z.enq_cycle + 3, $sformatf("ROW_PRE b%0d", pre_bank));
      if (other_bank) begin
        expect_cmd(x.enq_cycle + 2, col_cmd("COL_RDA", x));
        expect_cmd(t + 2, act_cmd(1, 10));
        expect_cmd(t + 3, col_cmd("COL_RDA", z));
      end else begin
        expect_cmd(t + 2, act_cmd(0, 10));
        expect_cmd(t + 3, col_cmd("COL_RDA", z));
        expect_cmd(t + 5, act_cmd(0, 3));
        expect_cmd(t + 6, col_cmd("COL_RDA", x));
      end
      trace_finish();
    endtask

    // ---- PREA of an urgent all-bank refresh -----------------------------------
    // The refresh is urgent from cycle S, so PREA issues in S + 1 and REFAB,
    // which may not be chosen while PREA is registered, in S + 3. The ACT of
    // the entry is chosen once the REFAB has left the register.
    task automatic hit_prea_case(bit staged);
      sched_req x = directed_req(K_READ, 0, 3, 0, 1'b0);
      longint   s;
      stage_setup(staged ? "hitrefs" : "hitrefe");
      open_row(0, 3);
      trace_start();
      refresh.per_bank = 1'b0;
      refresh.active   = 1'b1;
      refresh.urgent   = 1'b1;
      refresh.age      = 0;
      s = log.cycle + 1;
      if (staged) cycle(x);
      else enqueue_at(x, 1'b1, ROW_PREA, 0, 10);
      expect_cmd(s + 1, "ROW_PREA");
      expect_cmd(s + 3, "ROW_REFAB");
      expect_cmd(s + 5, act_cmd(0, 3));
      expect_cmd(s + 6, col_cmd("COL_RDA", x));
      trace_finish();
    endtask

    // ---- PREA of power entry ---------------------------------------------------
    // The power unit issues PREA on close_i while it holds the scheduler. W is
    // settled on the open row, X is enqueued or staged in the cycle of the
    // PREA. Both are misses after it, take one ACT once the hold ends, and W
    // is not the last entry of the row.
    task automatic hit_power_case(bit staged);
      sched_req w = directed_req(K_READ, 0, 3, 0, 1'b0);
      sched_req x = directed_req(K_READ, 0, 3, 1, 1'b0);
      longint   h;
      stage_setup(staged ? "hitpwrs" : "hitpwre");
      open_row(0, 3);
      trace_start();
      hold_force = 1'b1;
      cycle(w);
      cycle();
      if (staged) begin
        cycle(x);
        close_now = '1;
        cycle();
      end else begin
        close_now = '1;
        cycle(x);
      end
      close_now = '0;
      repeat (3) cycle();
      hold_force = 1'b0;
      h = log.cycle + 1;
      expect_cmd(h + 1, act_cmd(0, 3));
      expect_cmd(h + 2, col_cmd("COL_RD", w));
      expect_cmd(h + 3, col_cmd("COL_RDA", x));
      trace_finish();
    endtask

    // ---- Column command of the bank ---------------------------------------------
    // Enqueued in the cycle of an RDA to its row, X is not counted and is a
    // miss after it. Staged in the cycle of a column command to its row, X is
    // counted, so that command carries no auto-precharge. The older entry's
    // column command is held back until the cycle after X's enqueue.
    task automatic hit_col_case(string name, kind_e older_kind, int column, bit staged,
                                bit other_bank);
      int       y_bank = other_bank ? 1 : 0;
      sched_req y = directed_req(older_kind, y_bank, 3, 0, 1'b0);
      sched_req x = directed_req(K_READ, 0, 3, column, 1'b0);
      longint   t;
      stage_setup(name);
      if (other_bank) open_row(0, 3);
      trace_start();
      cycle(y);
      expect_cmd(y.enq_cycle + 3, act_cmd(y_bank, 3));
      if (!staged) begin
        enqueue_at(x, 1'b0, ROW_NOP, y_bank, 10);
        t = x.enq_cycle;
        expect_cmd(y.enq_cycle + 4, col_cmd("COL_RDA", y));
        if (other_bank) begin
          expect_cmd(t + 2, col_cmd("COL_RDA", x));
        end else begin
          expect_cmd(t + 3, act_cmd(0, 3));
          expect_cmd(t + 4, col_cmd("COL_RDA", x));
        end
      end else begin
        banks.col_block[0] = 1'b1;
        repeat (5) cycle();
        cycle(x);
        banks.col_block[0] = 1'b0;
        t = x.enq_cycle + 1;
        case (older_kind)
          K_READ:  expect_cmd(t, col_cmd("COL_RD", y));
          K_WRITE: expect_cmd(t, col_cmd("COL_WR", y));
          default: expect_cmd(t, col_cmd("COL_RD", y));
        endcase
        // The RMW still waits for its write, so X is not the last of the row
        expect_cmd(t + 1, col_cmd((older_kind == K_RMW) ? "COL_RD" : "COL_RDA", x));
        if (older_kind == K_RMW) expect_cmd(-1, col_cmd("COL_WRA", y));
      end
      trace_finish();
    endtask

    // ---- Column command without auto-precharge ---------------------------------
    // Y and Z wait on row 3 and X is enqueued in the cycle of Y's RD, so Y, Z
    // and X must issue RD, RD and RDA in consecutive cycles.
    task automatic hit_col_open_case();
      sched_req y = directed_req(K_READ, 0, 3, 0, 1'b0);
      sched_req z = directed_req(K_READ, 0, 3, 2, 1'b0);
      sched_req x = directed_req(K_READ, 0, 3, 1, 1'b0);
      stage_setup("hitcoln");
      trace_start();
      cycle(y);
      cycle(z);
      repeat (2) cycle();
      cycle(x);
      expect_cmd(y.enq_cycle + 3, act_cmd(0, 3));
      expect_cmd(x.enq_cycle, col_cmd("COL_RD", y));
      expect_cmd(x.enq_cycle + 1, col_cmd("COL_RD", z));
      expect_cmd(x.enq_cycle + 2, col_cmd("COL_RDA", x));
      trace_finish();
    endtask

    // ---- ACT dropped at issue ---------------------------------------------------
    // Readiness refuses the registered ACT of Y in the cycle of X's enqueue.
    // A refused ACT leaves its bank to the row select of the same cycle, so
    // the ACT is chosen again in the drop cycle and issues in the next one,
    // which is X's staging cycle. X then hits and is the last hit of the row.
    task automatic hit_act_drop_case();
      sched_req y = directed_req(K_READ, 0, 3, 0, 1'b0);
      sched_req x = directed_req(K_READ, 0, 3, 1, 1'b0);
      stage_setup("hitactd");
      trace_start();
      cycle(y);
      repeat (2) cycle();
      banks.act_refuse = 1'b1;
      cycle(x);
      banks.act_refuse = 1'b0;
      expect_cmd(x.enq_cycle + 1, act_cmd(0, 3));
      expect_cmd(x.enq_cycle + 2, col_cmd("COL_RD", y));
      expect_cmd(x.enq_cycle + 3, col_cmd("COL_RDA", x));
      trace_finish();
    endtask

    // ---- Timing commit drain ---------------------------------------------------
    // The hold rises in the cycle of the ACT registered for Y, which is
    // dropped, and X is enqueued beside it. V is enqueued on open row 3 of
    // bank 1 and U in the cycle of the drain PREA. After the hold both banks
    // are activated oldest first and every pair issues with one
    // auto-precharge.
    task automatic hit_drain_case();
      sched_req y = directed_req(K_READ, 0, 3, 0, 1'b0);
      sched_req x = directed_req(K_READ, 0, 3, 1, 1'b0);
      sched_req v = directed_req(K_READ, 1, 3, 0, 1'b0);
      sched_req u = directed_req(K_READ, 1, 3, 1, 1'b0);
      longint   h;
      stage_setup("hitdrain");
      open_row(1, 3);
      trace_start();
      cycle(y);
      cycle();
      cycle();
      hold_force = 1'b1;
      cycle(x);
      cycle(v);
      close_now = '1;
      cycle(u);
      close_now = '0;
      repeat (2) cycle();
      hold_force = 1'b0;
      h = log.cycle + 1;
      expect_cmd(h + 1, act_cmd(0, 3));
      expect_cmd(h + 2, col_cmd("COL_RD", y));
      expect_cmd(h + 2, act_cmd(1, 3));
      expect_cmd(h + 3, col_cmd("COL_RDA", x));
      expect_cmd(h + 4, col_cmd("COL_RD", v));
      expect_cmd(h + 5, col_cmd("COL_RDA", u));
      trace_finish();
    endtask

    // ---- Reset in the staging cycle ---------------------------------------------
    // Two hits wait on open row 3 while issue is disabled, and reset falls in
    // the staging cycle of the younger one. After it every bank is closed,
    // and a read in the first cycle and one staged in the cycle of its ACT
    // take one ACT and one auto-precharge.
    task automatic hit_reset_case();
      sched_req w = directed_req(K_READ, 0, 3, 0, 1'b0);
      sched_req x = directed_req(K_READ, 0, 3, 1, 1'b0);
      sched_req y = directed_req(K_READ, 0, 3, 2, 1'b0);
      sched_req z = directed_req(K_READ, 0, 3, 3, 1'b0);
      stage_setup("hitreset");
      open_row(0, 3);
      disable_left = 100000;
      cycle(w);
      cycle(x);
      apply_reset(2);
      disable_left = 0;
      trace_start();
      cycle(y);
      cycle();
      cycle(z);
      expect_cmd(y.enq_cycle + 3, act_cmd(0, 3));
      expect_cmd(y.enq_cycle + 4, col_cmd("COL_RD", y));
      expect_cmd(y.enq_cycle + 5, col_cmd("COL_RDA", z));
      trace_finish();
    endtask

    task automatic staged_hit_phases();
      hit_act_case(1'b1, 1'b0);
      hit_act_case(1'b1, 1'b1);
      hit_act_case(1'b0, 1'b0);
      hit_act_case(1'b0, 1'b1);
      hit_pre_case(1'b0, 1'b0);
      hit_pre_case(1'b1, 1'b0);
      hit_pre_case(1'b1, 1'b1);
      hit_prea_case(1'b0);
      hit_prea_case(1'b1);
      hit_power_case(1'b0);
      hit_power_case(1'b1);
      hit_col_case("hitcole", K_READ, 1, 1'b0, 1'b0);
      hit_col_case("hitcolo", K_READ, 1, 1'b0, 1'b1);
      hit_col_case("hitcolrd", K_READ, 1, 1'b1, 1'b0);
      hit_col_case("hitcolwr", K_WRITE, 0, 1'b1, 1'b0);
      hit_col_case("hitcolrm", K_RMW, 1, 1'b1, 1'b0);
      hit_col_open_case();
      hit_act_drop_case();
      hit_drain_case();
      hit_reset_case();
    endtask

    // ---- Random traffic with policy settings ---------------------------------
    task automatic policy_phases();
      phase_cfg c;

      c = make("batch", 8000, 4, 2, 4, 70, 1, 8, 0);
      c.read_pct = 45;
      c.rmw_pct = 10;
      c.lc_pct = 0;
      c.sched.wr_high = 7'd6;
      c.sched.wr_low = 7'd2;
      c.sched.wr_min_batch = 7'd4;
      random_phase(c);
      $display(
          "         entries %0d high, %0d no read, %0d aged; exits %0d low, %0d empty; %0d cycles held by the minimum batch",
          policy.enter_high, policy.enter_noread, policy.enter_aged, policy.leave_low,
          policy.leave_empty, policy.batch_held);
      if (policy.enter_high == 0 || policy.enter_noread == 0 || policy.leave_low == 0 ||
          policy.batch_held == 0) begin
        log.fail("batch: a watermark entry, exit or minimum-batch hold was never reached");
      end

      c = make("lcwait", 8000, 4, 2, 4, 70, 1, 8, 0);
      c.read_pct = 30;
      c.lc_pct = 5;
      c.sched.wr_high = 7'd4;
      c.sched.wr_low = 7'd1;
      c.sched.wr_min_batch = 7'd16;
      c.sched.lc_wait = 12'd10;
      random_phase(c);
      $display("         %0d cycles of latency-class turnaround", policy.lc_turns);
      if (policy.lc_turns == 0) log.fail("lcwait: no latency-class turnaround");

      c = make("aging", 10000, 2, 3, 4, 60, 1, 8, 0);
      c.lc_pct = 25;
      c.pre_gap = 3;
      c.sched.age_cap_lc = 12'd16;
      c.sched.age_cap_rd = 12'd40;
      c.sched.age_cap_wr = 12'd60;
      c.sched.lc_pass_max = 4'd1;
      c.sched.lc_wait = 12'd8;
      random_phase(c);
      $display("         %0d aged entries reached write mode", policy.enter_aged);
    endtask

    function phase_cfg make(string name, int cycles, int banks, int rows, int columns,
                            int ready_pct, bit per_bank, int rl, int reset_at);
      phase_cfg c = new();
      c.name             = name;
      c.cycles           = cycles;
      c.banks            = banks;
      c.rows             = rows;
      c.columns          = columns;
      c.enq_pct          = 70;
      c.read_pct         = 50;
      c.rmw_pct          = 20;
      c.ready_pct        = ready_pct;
      c.drain_pct        = 60;
      c.hold_pct         = 5;
      c.ref_per_bank     = per_bank;
      c.ref_banks        = NUM_BANKS;
      c.ref_interval     = 400;
      c.ref_urgent_after = 150;
      c.rl               = rl;
      c.idle_close       = 16;
      c.reset_at         = reset_at;
      c.lc_pct           = 10;
      c.scrub_pct        = 30;
      c.pre_gap          = 0;
      c.sched            = STK_SCHED_CFG_RESET;
      return c;
    endfunction

    task automatic run();
      phase_cfg c;
      vif.rst_ni   = 1'b0;
      vif.enable_i = 1'b0;
      vif.hold_i   = 1'b0;
      vif.close_i  = '0;
      drive_enqueue(null);
      first_col = -1;

      c = make("collide", 12000, 4, 2, 2, 50, 1, 8, 0);
      random_phase(c);
      idle_close_check();

      c = make("reset", 8000, 4, 2, 2, 60, 0, 2, 3000 + $urandom_range(1000));
      random_phase(c);

      c = make("spread", 10000, 16, 8, 16, 70, 0, 31, 0);
      c.enq_pct = 90;
      c.drain_pct = 90;
      random_phase(c);
      idle_close_check();

      // One bank flooded while its refresh turns urgent
      c = make("flood", 6000, 1, 1, 4, 80, 1, 8, 0);
      c.read_pct = 80;
      c.rmw_pct = 5;
      c.ref_interval = 50;
      c.ref_urgent_after = 20;
      c.ref_banks = 1;
      random_phase(c);

      stream_phase();

      slot_deadlock_phase();

      col_priority_phase(1'b0);
      col_priority_phase(1'b1);
      row_priority_phase();
      row_group_phase();
      row_direction_phase(1'b0);
      row_direction_phase(1'b1);
      row_stream_phase();
      ref_spare_phase(2);
      ref_spare_phase(-1);
      lc_act_phase();
      bounded_phase();
      idle_scrub_phase();
      staged_hit_phases();
      policy_phases();

      // An urgent-refresh PRE must have met a settled row hit of its bank.
      // Idle-close and conflict PREs seldom can, because a column command
      // closes its row when no other queued entry hits it.
      $display("PRE meeting a settled row hit: %0d idle or conflict, %0d urgent refresh",
               pre_on_hit, urgent_pre_on_hit);
      $display("column commands in the first cycle of an urgent refresh: %0d", urgent_first_col);
      if (urgent_pre_on_hit == 0) begin
        log.fail("no urgent-refresh PRE met a row hit of its bank");
      end

      if (log.errors == 0) begin
        $display("PASS: test-sched (%0d cycles, %0d requests)", log.cycle, order.next_id);
      end else begin
        $display("FAIL: test-sched (%0d errors)", log.errors);
        $fatal(1, "test-sched failed");
      end
    endtask
  endclass

endpackage
