// ============================================================================
// stk_sched_live_tb_env.svh
// Shared harness, clock and environment rules of the live benches
// ============================================================================
// Included inside a testbench module that declares QUEUE_DEPTH, RMW_SLOTS
// and RSP_CREDITS before the include.

localparam int unsigned IDX_W = stk_pkg::stk_clog2(QUEUE_DEPTH);
localparam logic [1:0] KIND_READ = 2'd0;
localparam logic [1:0] KIND_RMW = 2'd2;

logic             clk;
logic             rst_n;
logic             enq_valid;
logic             enq_write;
logic             enq_partial;
logic             enq_scrub;
logic             enq_lc;
logic             enq_bank;
logic             enq_row;
logic             enq_column;
logic             rmw_done_valid;
logic [IDX_W-1:0] rmw_done_entry;
logic             rmw_done_skip;
logic             wbuf_free_valid;
logic [IDX_W-1:0] wbuf_free_entry;
logic             track;

stk_sched_live_fv #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .RMW_SLOTS  (RMW_SLOTS),
    .RSP_CREDITS(RSP_CREDITS)
) fv (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .enq_valid_i      (enq_valid),
    .enq_write_i      (enq_write),
    .enq_partial_i    (enq_partial),
    .enq_scrub_i      (enq_scrub),
    .enq_lc_i         (enq_lc),
    .enq_bank_i       (enq_bank),
    .enq_row_i        (enq_row),
    .enq_column_i     (enq_column),
    .rmw_done_valid_i (rmw_done_valid),
    .rmw_done_entry_i (rmw_done_entry),
    .rmw_done_skip_i  (rmw_done_skip),
    .wbuf_free_valid_i(wbuf_free_valid),
    .wbuf_free_entry_i(wbuf_free_entry),
    .track_i          (track)
);

// ---- Clock -------------------------------------------------------------------

initial begin
  clk = 1'b0;
  forever #5 clk = ~clk;
end

// ---- Inputs at rest ------------------------------------------------------------

task automatic clear_inputs();
  enq_valid       = 1'b0;
  enq_write       = 1'b0;
  enq_partial     = 1'b0;
  enq_scrub       = 1'b0;
  enq_lc          = 1'b0;
  enq_bank        = 1'b0;
  enq_row         = 1'b0;
  enq_column      = 1'b0;
  rmw_done_valid  = 1'b0;
  rmw_done_entry  = '0;
  rmw_done_skip   = 1'b0;
  wbuf_free_valid = 1'b0;
  wbuf_free_entry = '0;
  track           = 1'b1;
endtask

// ---- Environment rules -----------------------------------------------------------
// An old line may return only to an RMW whose read has issued and whose line
// has not come back, and a write-buffer line may be freed only after its
// write. The due forms name an event that the harness requires in this cycle.

function automatic logic old_line_ok(input int unsigned entry);
  return fv.sh_pend_q[entry] && (2'(fv.sh_kind_q[entry]) == KIND_RMW) &&
    fv.sh_rmw_read_q[entry] && !fv.sh_merged_q[entry];
endfunction

function automatic logic old_line_due(input int unsigned entry);
  return old_line_ok(entry) && (32'(fv.owed_done_q[entry]) >= fv.RETURN_DELAY);
endfunction

function automatic logic line_free_ok(input int unsigned entry);
  return fv.sh_held_q[entry] && !fv.sh_pend_q[entry] && (2'(fv.sh_kind_q[entry]) != KIND_READ);
endfunction

function automatic logic line_free_due(input int unsigned entry);
  return line_free_ok(entry) && (32'(fv.owed_free_q[entry]) >= fv.RETURN_DELAY);
endfunction
