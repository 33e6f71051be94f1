rtl/common/stk_pkg.sv
rtl/common/stk_fifo.sv
rtl/common/stk_ram_1r1w.sv
rtl/common/stk_find_first.sv
rtl/common/stk_rr_arb.sv
rtl/amap/stk_amap_pkg.sv
rtl/amap/stk_amap.sv
rtl/port/stk_port_pkg.sv
rtl/port/stk_port_alloc.sv
rtl/port/stk_port_ram_fifo.sv
rtl/port/stk_port_stamp.sv
rtl/port/stk_port_rbuf.sv
rtl/port/stk_port_wbuf.sv
rtl/port/stk_port_tq.sv
rtl/port/stk_port_map.sv
rtl/port/stk_port_nat_credit.sv
rtl/port/stk_port_nat_rsp.sv
rtl/port/stk_port_nat_front.sv
rtl/port/stk_port_nat.sv
