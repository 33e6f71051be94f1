rtl/common/stk_pkg.sv
rtl/common/stk_fifo.sv
rtl/common/stk_ram_1r1w.sv
rtl/common/stk_find_first.sv
rtl/common/stk_rr_arb.sv
-f rtl/amap/stk_amap.f
-f rtl/port/stk_port.f
