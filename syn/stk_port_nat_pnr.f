rtl/common/stk_pkg.sv
syn/stk_pnr_pkg.sv
-f rtl/port/stk_port_nat.f
