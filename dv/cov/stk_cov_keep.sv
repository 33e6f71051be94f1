// ============================================================================
// stk_cov_keep.sv
// Writes coverage data when a run stops on a fatal error
// ============================================================================

module stk_cov_keep;
  import "DPI-C" function void stk_cov_keep_data();

  initial begin
    stk_cov_keep_data();
  end
endmodule

bind stk_init stk_cov_keep u_cov_keep ();
