// ============================================================================
// tb_chan_top.sv
// Channel tests in one binary, chosen by plusarg
// ============================================================================

module tb_chan_top;

  tb_chan_rsp u_rsp ();
  tb_rmw u_rmw ();
  tb_chan u_chan ();
  tb_xbar #(
      .CFG (stk_pkg::STK_CFG_AXI),
      .NAME("xbar")
  ) u_xbar ();
  tb_xbar #(
      .CFG (stk_pkg::STK_CFG_NAT),
      .NAME("xbar_nat")
  ) u_xbar_nat ();

  string test_name;

  initial begin
    if (!$value$plusargs(
            "test=%s", test_name
        ) || !(test_name inside {"rsp", "rmw", "chan", "xbar", "xbar_nat"})) begin
      $display("FAIL tb_chan_top: name a test with +test=rsp, rmw, chan, xbar or xbar_nat");
      $fatal(1);
    end
  end

endmodule
