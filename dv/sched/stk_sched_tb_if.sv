// ============================================================================
// stk_sched_tb_if.sv
// Scheduler testbench signal bundle
// ============================================================================

interface stk_sched_tb_if (
    input logic clk_i
);
  import stk_pkg::*;

  logic                                rst_ni;
  logic                                enable_i;
  logic                                hold_i;
  logic                                enq_valid_i;
  stk_chan_req_t                       enq_req_i;
  logic                                enq_ready_o;
  logic            [      ENTRY_W-1:0] enq_entry_o;
  stk_bank_state_t                     bank_state_i        [  NUM_BANKS];
  stk_bank_ready_t                     ready_now_i         [  NUM_BANKS];
  stk_bank_ready_t                     ready_next_i        [  NUM_BANKS];
  stk_chan_ready_t                     chan_now_i;
  stk_chan_ready_t                     chan_next_i;
  stk_ref_req_t                        ref_req_i;
  logic            [    NUM_BANKS-1:0] close_i;
  stk_row_cmd_t                        row_cmd_o;
  stk_col_cmd_t                        col_cmd_o;
  logic            [              7:0] idle_close_i;
  logic            [              5:0] rl_i;
  stk_sched_cfg_t                      sched_cfg_i;
  logic            [              7:0] t_faw_i;
  logic                                rsp_credit_return_i;
  stk_rmw_evt_t                        rmw_free_i;
  stk_entry_evt_t                      wbuf_free_i;
  stk_wr_issue_t                       wr_issue_o;
  stk_rmw_done_t                       rmw_done_i;
  logic                                rd_return_valid_o;
  stk_rd_tag_t                         rd_return_tag_o;
  logic                                idle_o;
  logic                                busy_o;
  logic            [    NUM_BANKS-1:0] bank_pending_o;
  logic            [ENTRY_COUNT_W-1:0] tenant_count_o      [NUM_TENANTS];
  logic            [ENTRY_COUNT_W-1:0] free_count_o;

  // Probes of the design, read by the policy model to name the entry of a
  // read at issue and to compare the batch direction register
  logic            [      ENTRY_W-1:0] probe_col_entry;
  logic                                probe_write_mode;

  // Wait of the age-capped entry of the bounded-wait phase, set by the
  // testbench and checked by a concurrent assertion
  logic                                tb_bound_on;
  int                                  tb_wait;
  int                                  tb_bound;

endinterface
