// ============================================================================
// stk_rmw.svh
// Input rules of stk_rmw in the gate comparison
// ============================================================================

// A WR reads the write buffer no earlier than the cycle after its enqueue
// wrote the line, and an RMW reads its slot of the RMW buffer only after the
// fill (Data Path datasheet, sections 2.1 and 2.4). WL stays at its reset
// value of 6. The buffers have no reset, and random issues would read lines
// that were never written. The field places below are those of
// stk_wr_issue_t, stk_wbuf_alloc_t and stk_rmw_fill_t at ENTRY_W 6 and
// RMW_SLOT_W 4, and the port widths are checked against them.

localparam int WriteLatency = 6;

logic [63:0] line_written = '0;
logic [15:0] slot_filled = '0;

initial begin
  if ($bits(wr_issue_i) != 12 || $bits(alloc_i) != 8 || $bits(fill_i) != 529) begin
    $display("FAIL: gate stk_rmw (port widths differ from the field places of the input rules)");
    $finish;
  end
end

// wr_issue_i: valid [11], entry [10:5], rmw [4], rmw_slot [3:0]
task automatic constrain_inputs;
  wl_i = WriteLatency;
  if (wr_issue_i[11] && (!line_written[wr_issue_i[10:5]] ||
                         (wr_issue_i[4] && !slot_filled[wr_issue_i[3:0]]))) begin
    wr_issue_i[11] = 1'b0;
    refused++;
  end
endtask

// alloc_i: valid [7], entry [6:1]; fill_i: valid [528], slot [527:524]
task automatic observe;
  if (alloc_i[7]) line_written[alloc_i[6:1]] = 1'b1;
  if (fill_i[528]) slot_filled[fill_i[527:524]] = 1'b1;
endtask
