// ============================================================================
// stk_cov_sched.sv
// Column and row picker level cover points
// ============================================================================

module stk_cov_sched #(
    parameter int unsigned DEPTH = 64
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [DEPTH-1:0] col_grant,
    input logic [      1:0] col_level      [DEPTH],
    input logic [DEPTH-1:0] row_grant,
    input logic [DEPTH-1:0] lc,
    input logic [DEPTH-1:0] aged,
    input logic             row_entry_taken
);
  logic [1:0] granted_level;
  logic       row_from_lc;
  logic       row_from_aged;

  always_comb begin
    granted_level = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (col_grant[i]) begin
        granted_level = granted_level | col_level[i];
      end
    end
  end

  assign row_from_lc   = (row_grant & lc) != '0;
  assign row_from_aged = (row_grant & aged & ~lc) != '0;

  c_col_level_aged :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (col_grant != '0) && (granted_level == 2'd3));
  c_col_level_lc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (col_grant != '0) && (granted_level == 2'd2));
  c_col_level_direction :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (col_grant != '0) && (granted_level == 2'd1));
  c_col_level_rest :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (col_grant != '0) && (granted_level == 2'd0));

  c_row_entry_lc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_entry_taken && row_from_lc);
  c_row_entry_aged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) row_entry_taken && row_from_aged);
  c_row_entry_oldest :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      row_entry_taken && !row_from_lc && !row_from_aged && (row_grant != '0));
endmodule

bind stk_sched_select stk_cov_sched #(
    .DEPTH(DEPTH)
) u_cov_sched (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .col_grant(col_grant),
    .col_level(col_level),
    .row_grant(row_grant),
    .lc(lc_q),
    .aged(aged),
    .row_entry_taken(u_row.cmd_next.valid && u_row.entry_valid_i && !u_row.ref_choice.valid &&
                     !(u_row.ref_go && !u_row.ref_req_i.per_bank))
);
