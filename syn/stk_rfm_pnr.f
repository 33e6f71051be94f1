rtl/common/stk_pkg.sv
syn/stk_pnr_pkg.sv
-f rtl/rfm/stk_rfm.f
