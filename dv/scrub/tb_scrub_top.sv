// ============================================================================
// tb_scrub_top.sv
// Scrub, error-log and poison-record tests in one binary
// ============================================================================

module tb_scrub_top;

  // Geometry with one bank and two columns, so a pass over every row is short
  localparam stk_pkg::stk_cfg_t CFG_SMALL = '{
      num_ports         : 4,
      num_channels      : 4,
      num_bank_groups   : 1,
      banks_per_group   : 1,
      row_bits          : 15,
      col_bits          : 1,
      queue_depth       : 64,
      rd_outstanding    : 128,
      wr_outstanding    : 64,
      num_tenants       : 8,
      id_width          : 8,
      user_width        : 8,
      addr_width        : 40,
      nat_tag_width     : 8,
      chan_rsp_depth    : 32,
      rmw_depth         : 16,
      init_table_depth  : 32,
      rfm_en            : 0,
      rfm_track_entries : 8
  };

  tb_elog u_elog ();
  tb_poison_rec u_record ();
  tb_walk #(
      .CFG  (stk_pkg::STK_CFG_AXI),
      .NAME ("walk"),
      .WHOLE(1'b0)
  ) u_walk ();
  tb_walk #(
      .CFG  (CFG_SMALL),
      .NAME ("complete"),
      .WHOLE(1'b1)
  ) u_complete ();

  string test_name;

  initial begin
    if (!$value$plusargs(
            "test=%s", test_name
        ) || !(test_name inside {"elog", "record", "walk", "complete"})) begin
      $display("FAIL tb_scrub_top: name a test with +test=elog, record, walk or complete");
      $fatal(1);
    end
  end

endmodule
