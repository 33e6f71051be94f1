// ============================================================================
// stk_bank_pkg.sv
// Reference timing set and timing checker types
// ============================================================================

package stk_bank_pkg;

  // The constants serve stk_bank and stk_regs, so a lint run on any other
  // top sees them unused.
  /* verilator lint_off UNUSEDPARAM */

  // ---- Timer values ----------------------------------------------------------
  // A timer holds the earliest legal DRAM clock of a command, counted from
  // slot 0 of the current cycle. Zero means legal from slot 0.

  localparam int unsigned TIMER_W = 12;

  typedef logic [TIMER_W-1:0] stk_timer_t;

  // Spacings widened to timer width, with the column-pair maxima folded in
  typedef struct packed {
    stk_timer_t rcd_rd;
    stk_timer_t rcd_wr;
    stk_timer_t rp;
    stk_timer_t ras;
    stk_timer_t rc;
    stk_timer_t rrd_s;
    stk_timer_t rrd_l;
    stk_timer_t faw;
    stk_timer_t rd2pre;
    stk_timer_t wr2pre;
    stk_timer_t rrefd;
    stk_timer_t rfc_ab;
    stk_timer_t rfc_pb;
    stk_timer_t xp;
    stk_timer_t xs;
    stk_timer_t mod;
    stk_timer_t cke;
    stk_timer_t srx;
    stk_timer_t rd_after_rd_s;
    stk_timer_t rd_after_rd_l;
    stk_timer_t rd_after_wr_s;
    stk_timer_t rd_after_wr_l;
    stk_timer_t wr_after_wr_s;
    stk_timer_t wr_after_wr_l;
    stk_timer_t wr_after_rd_s;
    stk_timer_t wr_after_rd_l;
  } stk_spacing_t;

  function automatic stk_timer_t stk_timer_max(input stk_timer_t a, input stk_timer_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic stk_spacing_t stk_spacing(input stk_pkg::stk_timing_t timing);
    stk_spacing_t spacing;
    logic unused_refi;
    unused_refi           = ^timing.t_refi;
    spacing.rcd_rd        = TIMER_W'(timing.t_rcd_rd);
    spacing.rcd_wr        = TIMER_W'(timing.t_rcd_wr);
    spacing.rp            = TIMER_W'(timing.t_rp);
    spacing.ras           = TIMER_W'(timing.t_ras);
    spacing.rc            = TIMER_W'(timing.t_rc);
    spacing.rrd_s         = TIMER_W'(timing.t_rrd_s);
    spacing.rrd_l         = TIMER_W'(timing.t_rrd_l);
    spacing.faw           = TIMER_W'(timing.t_faw);
    spacing.rd2pre        = TIMER_W'(timing.t_rd2pre);
    spacing.wr2pre        = TIMER_W'(timing.t_wr2pre);
    spacing.rrefd         = TIMER_W'(timing.t_rrefd);
    spacing.rfc_ab        = TIMER_W'(timing.t_rfc_ab);
    spacing.rfc_pb        = TIMER_W'(timing.t_rfc_pb);
    spacing.xp            = TIMER_W'(timing.t_xp);
    spacing.xs            = TIMER_W'(timing.t_xs);
    spacing.mod           = TIMER_W'(timing.t_mod);
    spacing.cke           = TIMER_W'(timing.t_cke);
    spacing.srx           = stk_timer_max(TIMER_W'(timing.t_cke), TIMER_W'(timing.t_ckesr));
    spacing.rd_after_rd_s = TIMER_W'(timing.t_ccd_s);
    spacing.rd_after_rd_l = TIMER_W'(timing.t_ccd_l);
    spacing.rd_after_wr_s = stk_timer_max(TIMER_W'(timing.t_ccd_s), TIMER_W'(timing.t_wr2rd_s));
    spacing.rd_after_wr_l = stk_timer_max(TIMER_W'(timing.t_ccd_l), TIMER_W'(timing.t_wr2rd_l));
    spacing.wr_after_wr_s = TIMER_W'(timing.t_ccd_s);
    spacing.wr_after_wr_l = TIMER_W'(timing.t_ccd_l);
    spacing.wr_after_rd_s = stk_timer_max(TIMER_W'(timing.t_ccd_s), TIMER_W'(timing.t_rd2wr));
    spacing.wr_after_rd_l = stk_timer_max(TIMER_W'(timing.t_ccd_l), TIMER_W'(timing.t_rd2wr));
    return spacing;
  endfunction

  // ---- Timer arithmetic --------------------------------------------------------

  // One timer value for each slot a command can take in the cycle
  typedef logic [stk_pkg::SLOTS-1:0][TIMER_W-1:0] stk_by_slot_t;

  function automatic stk_timer_t stk_count_down(input stk_timer_t value);
    return (value > TIMER_W'(stk_pkg::SLOTS)) ? value - TIMER_W'(stk_pkg::SLOTS) : '0;
  endfunction

  // Timer value in the next cycle for a command at slot with this spacing.
  // Sums past the timer range saturate.
  function automatic stk_timer_t stk_after_slot(input logic [stk_pkg::SLOT_W-1:0] slot,
                                                input logic [TIMER_W:0] spacing);
    logic [TIMER_W+1:0] clock;
    clock = {1'b0, spacing} + (TIMER_W + 2)'(slot);
    if (clock <= (TIMER_W + 2)'(stk_pkg::SLOTS)) begin
      return '0;
    end
    clock = clock - (TIMER_W + 2)'(stk_pkg::SLOTS);
    return (clock[TIMER_W+1:TIMER_W] != '0) ? '1 : clock[TIMER_W-1:0];
  endfunction

  function automatic stk_by_slot_t stk_by_slot(input logic [TIMER_W:0] spacing);
    stk_by_slot_t table_out;
    for (int unsigned s = 0; s < stk_pkg::SLOTS; s++) begin
      table_out[s] = stk_after_slot(stk_pkg::SLOT_W'(s), spacing);
    end
    return table_out;
  endfunction

  function automatic logic [TIMER_W:0] stk_widen(input stk_timer_t value);
    return {1'b0, value};
  endfunction

  // Maximum with every comparison side by side
  function automatic stk_timer_t stk_timer_max3(input stk_timer_t a, input stk_timer_t b,
                                                input stk_timer_t c);
    logic ab;
    logic ac;
    logic bc;
    ab = (a >= b);
    ac = (a >= c);
    bc = (b >= c);
    if (ab && ac) begin
      return a;
    end
    return bc ? b : c;
  endfunction

  function automatic stk_timer_t stk_timer_max4(input stk_timer_t a, input stk_timer_t b,
                                                input stk_timer_t c, input stk_timer_t d);
    logic ab;
    logic ac;
    logic ad;
    logic bc;
    logic bd;
    logic cd;
    ab = (a >= b);
    ac = (a >= c);
    ad = (a >= d);
    bc = (b >= c);
    bd = (b >= d);
    cd = (c >= d);
    if (ab && ac && ad) begin
      return a;
    end
    if (!ab && bc && bd) begin
      return b;
    end
    if (!ac && !bc && cd) begin
      return c;
    end
    return d;
  endfunction

  // ---- Readiness views ---------------------------------------------------------
  // A command is ready when every timer it waits on is below one cycle, and
  // its slot is the largest of their slots. The slot maximum is an OR tree.

  localparam int unsigned VIEWS = stk_pkg::NUM_BANKS + 13;
  localparam int unsigned VIEW_W = $clog2(VIEWS);

  typedef struct packed {
    logic [VIEWS-1:0] ok;
    logic [VIEWS-1:0] high;
    logic [VIEWS-1:0] low;
  } stk_views_t;

  localparam stk_views_t STK_VIEWS_NONE = '{ok: '1, high: '0, low: '0};

  function automatic stk_views_t stk_add_now(
      input stk_views_t views, input logic [VIEW_W-1:0] index, input stk_timer_t value);
    stk_views_t out;
    out             = views;
    out.ok[index]   = (value[TIMER_W-1:stk_pkg::SLOT_W] == '0);
    out.high[index] = value[1];
    out.low[index]  = value[0];
    return out;
  endfunction

  function automatic stk_views_t stk_add_next(
      input stk_views_t views, input logic [VIEW_W-1:0] index, input stk_timer_t value);
    stk_views_t out;
    out             = views;
    out.ok[index]   = (value[TIMER_W-1:stk_pkg::SLOT_W+1] == '0);
    out.high[index] = value[stk_pkg::SLOT_W] && value[1];
    out.low[index]  = value[stk_pkg::SLOT_W] && value[0];
    return out;
  endfunction

  function automatic stk_pkg::stk_slot_t stk_merge(input stk_views_t views, input logic allow);
    stk_pkg::stk_slot_t view;
    view.ok      = (&views.ok) && allow;
    view.slot[1] = |views.high;
    view.slot[0] = view.slot[1] ? |(views.low & views.high) : |views.low;
    return view;
  endfunction

  // ---- Registered readiness --------------------------------------------------
  // A view gives readiness in a cycle (now) and in the cycle after (next).
  // Readiness is published from registered views, so each timer is viewed
  // one cycle ahead of its use.

  typedef struct packed {
    stk_pkg::stk_slot_t now;
    stk_pkg::stk_slot_t next;
  } stk_view_t;

  localparam stk_pkg::stk_slot_t STK_SLOT_FREE = '{ok: 1'b1, slot: '0};
  localparam stk_view_t STK_VIEW_FREE = '{now: STK_SLOT_FREE, next: STK_SLOT_FREE};

  // Views of one bank, one field per command kind
  typedef struct packed {
    stk_view_t act;
    stk_view_t pre;
    stk_view_t rd;
    stk_view_t wr;
    stk_view_t refpb;
  } stk_bank_view_t;

  typedef struct packed {
    stk_view_t act;
    stk_view_t rd;
    stk_view_t wr;
  } stk_group_view_t;

  typedef struct packed {
    stk_view_t base;
    stk_view_t mod;
    stk_view_t pdx;
    stk_view_t srx;
    stk_view_t faw;
  } stk_chan_view_t;

  // Timer counted from slot 0 of the viewed cycle
  function automatic stk_view_t stk_view(input stk_timer_t value);
    stk_view_t view;
    view.now.ok    = (value[TIMER_W-1:stk_pkg::SLOT_W] == '0);
    view.now.slot  = value[stk_pkg::SLOT_W-1:0];
    view.next.ok   = (value[TIMER_W-1:stk_pkg::SLOT_W+1] == '0);
    view.next.slot = value[stk_pkg::SLOT_W] ? value[stk_pkg::SLOT_W-1:0] : '0;
    return view;
  endfunction

  // Timer counted from slot 0 of the cycle before the viewed one
  function automatic stk_view_t stk_view_ahead(input stk_timer_t value);
    stk_view_t view;
    view.now.ok = (value[TIMER_W-1:stk_pkg::SLOT_W+1] == '0);
    view.now.slot = value[stk_pkg::SLOT_W] ? value[stk_pkg::SLOT_W-1:0] : '0;
    view.next.ok   = (value[TIMER_W-1:stk_pkg::SLOT_W+2] == '0) &&
        !(value[stk_pkg::SLOT_W+1] && value[stk_pkg::SLOT_W]);
    view.next.slot = value[stk_pkg::SLOT_W+1] ? value[stk_pkg::SLOT_W-1:0] : '0;
    return view;
  endfunction

  // View of a timer register in the cycle after its update
  function automatic stk_view_t stk_view_update(input stk_timer_t folded, input stk_timer_t restart,
                                                input logic copy);
    return copy ? stk_view(restart) : stk_view_ahead(folded);
  endfunction

  function automatic stk_view_t stk_view_gate(input logic select, input stk_view_t view);
    stk_view_t out;
    out.now.ok    = !select || view.now.ok;
    out.now.slot  = select ? view.now.slot : '0;
    out.next.ok   = !select || view.next.ok;
    out.next.slot = select ? view.next.slot : '0;
    return out;
  endfunction

  // Flat merge of up to MERGE_W views. Unused places hold STK_SLOT_FREE.
  localparam int unsigned MERGE_W = 16;

  typedef stk_pkg::stk_slot_t [MERGE_W-1:0] stk_slot_list_t;

  localparam stk_slot_list_t STK_SLOT_LIST_FREE = {MERGE_W{STK_SLOT_FREE}};

  function automatic stk_pkg::stk_slot_t stk_merge_list(input stk_slot_list_t list,
                                                        input logic allow);
    stk_pkg::stk_slot_t out;
    logic [MERGE_W-1:0] ok;
    logic [MERGE_W-1:0] high;
    logic [MERGE_W-1:0] low;
    for (int unsigned i = 0; i < MERGE_W; i++) begin
      ok[i]   = list[i].ok;
      high[i] = list[i].slot[1];
      low[i]  = list[i].slot[0];
    end
    out.ok      = (&ok) && allow;
    out.slot[1] = |high;
    out.slot[0] = out.slot[1] ? |(low & high) : |low;
    return out;
  endfunction

  function automatic stk_view_t stk_view_merge2(input stk_view_t a, input stk_view_t b);
    stk_slot_list_t now_list;
    stk_slot_list_t next_list;
    stk_view_t      out;
    now_list     = STK_SLOT_LIST_FREE;
    next_list    = STK_SLOT_LIST_FREE;
    now_list[0]  = a.now;
    now_list[1]  = b.now;
    next_list[0] = a.next;
    next_list[1] = b.next;
    out.now      = stk_merge_list(now_list, 1'b1);
    out.next     = stk_merge_list(next_list, 1'b1);
    return out;
  endfunction

  // ---- Spacings of the issued commands -----------------------------------------
  // Picked for the command's slot, so each value counts from slot 0 of the
  // next cycle.

  typedef struct packed {
    stk_timer_t rc;
    stk_timer_t rp;
    stk_timer_t ras;
    stk_timer_t rcd_rd;
    stk_timer_t rcd_wr;
    stk_timer_t rfc_pb;
    stk_timer_t rrefd;
    stk_timer_t rrd_s;
    stk_timer_t rrd_l;
    stk_timer_t chan;
    stk_timer_t mod;
    stk_timer_t cke;
    stk_timer_t srx;
  } stk_row_spacing_t;

  typedef struct packed {
    stk_timer_t to_pre;
    stk_timer_t auto_pre;
    stk_timer_t rd_same;
    stk_timer_t rd_other;
    stk_timer_t wr_same;
    stk_timer_t wr_other;
  } stk_col_spacing_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
