// ============================================================================
// stk_init.sv
// PHY training handshake and mode-register sequence
// ============================================================================

module stk_init
  import stk_pkg::*;
#(
    parameter stk_pkg::stk_cfg_t CFG = stk_pkg::STK_CFG_AXI
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            start_i,
    input  stk_pkg::stk_init_entry_t        table_i         [CFG.init_table_depth],
    input  logic                     [ 5:0] len_i,
    input  logic                     [31:0] train_timeout_i,
    output logic                            phy_init_req_o,
    input  logic                            phy_init_done_i,
    input  logic                            phy_init_error_i,
    input  logic                            mrs_ready_i,
    output stk_pkg::stk_row_cmd_t           cmd_o,
    output logic                            busy_o,
    output logic                            done_o,
    output logic                            fail_o
);

  localparam int unsigned DEPTH = CFG.init_table_depth;
  localparam int unsigned INDEX_W = stk_clog2(DEPTH);
  localparam int unsigned LEN_W = $bits(len_i);
  localparam int unsigned WAIT_W = $bits(table_i[0].wait_cycles);
  localparam int unsigned TIMEOUT_W = $bits(train_timeout_i);

  typedef enum logic [2:0] {
    INIT_IDLE  = 3'd0,
    INIT_TRAIN = 3'd1,
    INIT_MRS   = 3'd2,
    INIT_WAIT  = 3'd3,
    INIT_DONE  = 3'd4,
    INIT_FAIL  = 3'd5
  } state_e;

  state_e                          state_q;
  state_e                          state_d;
  logic            [  INDEX_W-1:0] index_q;
  logic            [  INDEX_W-1:0] index_d;
  logic            [   WAIT_W-1:0] wait_q;
  logic            [   WAIT_W-1:0] wait_d;
  logic            [TIMEOUT_W-1:0] timer_q;
  logic            [TIMEOUT_W-1:0] timer_d;
  logic                            timeout_en_q;
  logic                            timeout_en_d;

  logic            [    LEN_W-1:0] length;
  logic                            last_entry;
  stk_init_entry_t                 entry;

  // A length past the table is clipped to the table
  assign length     = (len_i > LEN_W'(DEPTH)) ? LEN_W'(DEPTH) : len_i;
  assign last_entry = (LEN_W'(index_q) == length - 1'b1);
  assign entry      = table_i[index_q];

  // ---- Sequencer -----------------------------------------------------------------

  always_comb begin
    state_d      = state_q;
    index_d      = index_q;
    wait_d       = wait_q;
    timer_d      = timer_q;
    timeout_en_d = timeout_en_q;

    unique case (state_q)
      INIT_IDLE: begin
        if (start_i) begin
          state_d      = INIT_TRAIN;
          timer_d      = train_timeout_i;
          timeout_en_d = (train_timeout_i != '0);
        end
      end

      // Error wins over done seen in the same cycle
      INIT_TRAIN: begin
        if (phy_init_error_i) begin
          state_d = INIT_FAIL;
        end else if (phy_init_done_i) begin
          state_d = (length == '0) ? INIT_DONE : INIT_MRS;
          index_d = '0;
        end else if (timeout_en_q && (timer_q == TIMEOUT_W'(1))) begin
          state_d = INIT_FAIL;
        end else begin
          timer_d = timer_q - 1'b1;
        end
      end

      // Every channel must allow the MRS, which matters only while the
      // restart of a commit made before init is running
      INIT_MRS: begin
        if (mrs_ready_i) begin
          wait_d = entry.wait_cycles;
          if (entry.wait_cycles != '0) begin
            state_d = INIT_WAIT;
          end else if (last_entry) begin
            state_d = INIT_DONE;
          end else begin
            index_d = index_q + 1'b1;
          end
        end
      end

      INIT_WAIT: begin
        wait_d = wait_q - 1'b1;
        if (wait_q == WAIT_W'(1)) begin
          if (last_entry) begin
            state_d = INIT_DONE;
          end else begin
            state_d = INIT_MRS;
            index_d = index_q + 1'b1;
          end
        end
      end

      INIT_DONE, INIT_FAIL: ;

      default: state_d = INIT_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= INIT_IDLE;
      index_q      <= '0;
      wait_q       <= '0;
      timer_q      <= '0;
      timeout_en_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      index_q      <= index_d;
      wait_q       <= wait_d;
      timer_q      <= timer_d;
      timeout_en_q <= timeout_en_d;
    end
  end

  // ---- Outputs -------------------------------------------------------------------

  always_comb begin
    cmd_o            = '0;
    cmd_o.valid      = (state_q == INIT_MRS) && mrs_ready_i;
    cmd_o.op         = ROW_MRS;
    cmd_o.addr       = {entry.mr_addr, entry.mr_data};
    cmd_o.slot       = '0;
    cmd_o.bank_group = '0;
    cmd_o.bank       = '0;
  end

  assign phy_init_req_o = (state_q == INIT_TRAIN);
  assign busy_o = (state_q == INIT_TRAIN) || (state_q == INIT_MRS) || (state_q == INIT_WAIT);
  assign done_o = (state_q == INIT_DONE);
  assign fail_o = (state_q == INIT_FAIL);

  // ---- Assertions ----------------------------------------------------------------
`ifndef SYNTHESIS
  a_status_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({busy_o, done_o, fail_o}));
  a_cmd_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_o.valid |-> busy_o);
  a_done_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> done_o);
  a_fail_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_o |=> fail_o);
  a_start_ignored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (start_i && (state_q != INIT_IDLE)) |=> (state_q != INIT_TRAIN) || $past(
      state_q == INIT_TRAIN
  ));
  a_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(index_q) < DEPTH);
  a_mrs_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((state_q == INIT_MRS) && !mrs_ready_i) |=> (state_q == INIT_MRS) && $stable(
      index_q
  ));
`endif

endmodule
