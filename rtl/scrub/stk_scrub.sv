// ============================================================================
// stk_scrub.sv
// Patrol scrub requester, pass tracking and error log
// ============================================================================

module stk_scrub #(
    parameter  stk_pkg::stk_cfg_t CFG          = stk_pkg::STK_CFG_AXI,
    parameter  type               req_t        = stk_pkg::stk_chan_req_t,
    localparam int unsigned       NUM_CHANNELS = CFG.num_channels,
    localparam int unsigned       LOG_DEPTH    = 32,
    localparam int unsigned       LOG_COUNT_W  = $clog2(LOG_DEPTH + 1)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        enable_i,
    input  stk_pkg::stk_scrub_cfg_t                     scrub_cfg_i,
    output logic                                        scrub_valid_o     [NUM_CHANNELS],
    output req_t                                        scrub_req_o       [NUM_CHANNELS],
    input  logic                                        scrub_grant_i     [NUM_CHANNELS],
    input  stk_pkg::stk_ecc_evt_t                       ecc_evt_i         [NUM_CHANNELS],
    input  logic                     [NUM_CHANNELS-1:0] record_overflow_i,
    output logic                     [NUM_CHANNELS-1:0] pass_pulse_o,
    output logic                     [NUM_CHANNELS-1:0] record_complete_o,
    output stk_pkg::stk_elog_entry_t                    elog_head_o,
    output logic                     [ LOG_COUNT_W-1:0] elog_count_o,
    output logic                     [            31:0] elog_drops_o,
    output logic                                        elog_overflow_o,
    input  logic                                        elog_pop_i,
    input  logic                                        elog_drops_clear_i
);

  import stk_pkg::*;

  localparam int unsigned INTERVAL_W = $bits(scrub_cfg_i.interval);
  localparam int unsigned LAST_COLUMN = (1 << CFG.col_bits) - 1;
  localparam int unsigned LAST_BANK = CFG.banks_per_group - 1;
  localparam int unsigned LAST_BANK_GROUP = CFG.num_bank_groups - 1;
  localparam int unsigned OUTSTANDING_W = $clog2(CFG.queue_depth + 1);
  localparam logic [ROW_W-1:0] ROW_MAX = '1;

  // ---- Range tracking --------------------------------------------------------
  // A change of the row range restarts every channel at ROW_FIRST, and the
  // interrupted pass is not counted.

  logic             active;
  logic             restart;
  logic             full_range;
  logic [ROW_W-1:0] row_first_q;
  logic [ROW_W-1:0] row_last_q;

  assign active = enable_i && scrub_cfg_i.enable;
  assign restart = (scrub_cfg_i.row_first != row_first_q) || (scrub_cfg_i.row_last != row_last_q);
  assign full_range = (scrub_cfg_i.row_first == '0) && (scrub_cfg_i.row_last == ROW_MAX);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_first_q <= '0;
      row_last_q  <= ROW_MAX;
    end else begin
      row_first_q <= scrub_cfg_i.row_first;
      row_last_q  <= scrub_cfg_i.row_last;
    end
  end

  // ---- Walkers ---------------------------------------------------------------

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_walk
    logic [   INTERVAL_W-1:0] wait_q;
    logic [   INTERVAL_W-1:0] wait_next;
    logic                     due_q;
    logic                     draining_q;
    logic [         BG_W-1:0] bank_group_q;
    logic [         BA_W-1:0] bank_q;
    logic [        ROW_W-1:0] row_q;
    logic [        COL_W-1:0] column_q;
    logic [OUTSTANDING_W-1:0] outstanding_q;
    logic                     pass_good_q;
    logic                     complete_q;
    logic                     pass_pulse_q;
    logic                     grant;
    logic                     result;
    logic                     last_line;
    logic                     pass_done;

    assign grant = scrub_grant_i[c];
    assign result = ecc_evt_i[c].valid && ecc_evt_i[c].scrub;

    assign last_line = (32'(column_q) == LAST_COLUMN) && (32'(bank_q) == LAST_BANK)
                     && (32'(bank_group_q) == LAST_BANK_GROUP) && (row_q >= scrub_cfg_i.row_last);
    assign pass_done = draining_q && (outstanding_q == '0) && !restart;

    // Interval: cycles since the last grant, saturating
    always_comb begin
      if (!active) begin
        wait_next = '0;
      end else if (grant) begin
        wait_next = INTERVAL_W'(1);
      end else if (wait_q == '1) begin
        wait_next = wait_q;
      end else begin
        wait_next = wait_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
        due_q  <= 1'b0;
      end else begin
        wait_q <= wait_next;
        due_q  <= active && (wait_next >= scrub_cfg_i.interval);
      end
    end

    // Position: column first, then bank, bank group and row
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_group_q <= '0;
        bank_q       <= '0;
        row_q        <= '0;
        column_q     <= '0;
        draining_q   <= 1'b0;
      end else if (restart) begin
        bank_group_q <= '0;
        bank_q       <= '0;
        row_q        <= scrub_cfg_i.row_first;
        column_q     <= '0;
        draining_q   <= 1'b0;
      end else if (grant) begin
        if (32'(column_q) != LAST_COLUMN) begin
          column_q <= column_q + 1'b1;
        end else begin
          column_q <= '0;
          if (32'(bank_q) != LAST_BANK) begin
            bank_q <= bank_q + 1'b1;
          end else begin
            bank_q <= '0;
            if (32'(bank_group_q) != LAST_BANK_GROUP) begin
              bank_group_q <= bank_group_q + 1'b1;
            end else begin
              bank_group_q <= '0;
              row_q <= (row_q >= scrub_cfg_i.row_last) ? scrub_cfg_i.row_first : row_q + 1'b1;
            end
          end
        end
        if (last_line) begin
          draining_q <= 1'b1;
        end
      end else if (pass_done) begin
        draining_q <= 1'b0;
      end
    end

    // Scrub reads not yet decoded
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q <= '0;
      end else begin
        outstanding_q <= outstanding_q + OUTSTANDING_W'(grant) - OUTSTANDING_W'(result);
      end
    end

    // ---- Pass result ---------------------------------------------------------
    // A pass vouches for the poison record only if it covered every row, and
    // every one of its reads arrived and was decoded with at most seven erased
    // lanes, so that poison was visible in the check bytes.

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pass_good_q  <= 1'b1;
        complete_q   <= 1'b0;
        pass_pulse_q <= 1'b0;
      end else begin
        pass_pulse_q <= pass_done;
        if (restart || pass_done) begin
          pass_good_q <= full_range;
        end else if (result && (ecc_evt_i[c].missing
                                || (32'(ecc_evt_i[c].status.erasures) >= MAX_ERASURES))) begin
          pass_good_q <= 1'b0;
        end
        if (record_overflow_i[c]) begin
          complete_q <= 1'b0;
        end else if (pass_done && pass_good_q) begin
          complete_q <= 1'b1;
        end
      end
    end

    assign pass_pulse_o[c]      = pass_pulse_q;
    assign record_complete_o[c] = complete_q && !record_overflow_i[c];

    // ---- Request -------------------------------------------------------------

    assign scrub_valid_o[c]     = due_q && !draining_q && active;

    always_comb begin
      scrub_req_o[c]            = '0;
      scrub_req_o[c].write      = 1'b1;
      scrub_req_o[c].partial    = 1'b1;
      scrub_req_o[c].scrub      = 1'b1;
      scrub_req_o[c].bank_group = bank_group_q;
      scrub_req_o[c].bank       = bank_q;
      scrub_req_o[c].row        = row_q;
      scrub_req_o[c].column     = column_q;
    end

    // ---- Assertions ----------------------------------------------------------
`ifndef SYNTHESIS
    a_grant_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni) grant |-> scrub_valid_o[c]);
    a_result_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     result |-> ((outstanding_q != '0) || grant));
    a_outstanding_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding_q) <= CFG.queue_depth);
    a_pass_pulse_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pass_pulse_q |-> !pass_done);
`endif
  end

  // ---- Error log -------------------------------------------------------------

  localparam int unsigned EVENTS_W = $clog2(NUM_CHANNELS + 2);
  localparam int unsigned LOG_QUEUE_DEPTH = 4;

  logic                           log_push;
  stk_elog_entry_t                log_entry;
  logic            [EVENTS_W-1:0] log_events;

  stk_elog_arb #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .QUEUE_DEPTH (LOG_QUEUE_DEPTH)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .ecc_evt_i(ecc_evt_i),
      .push_o   (log_push),
      .entry_o  (log_entry),
      .events_o (log_events)
  );

  stk_elog #(
      .DEPTH   (LOG_DEPTH),
      .EVENTS_W(EVENTS_W)
  ) u_log (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (log_push),
      .entry_i      (log_entry),
      .events_i     (log_events),
      .pop_i        (elog_pop_i),
      .drops_clear_i(elog_drops_clear_i),
      .head_o       (elog_head_o),
      .count_o      (elog_count_o),
      .drops_o      (elog_drops_o),
      .overflow_o   (elog_overflow_o)
  );

endmodule
