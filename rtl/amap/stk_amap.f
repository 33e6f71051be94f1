rtl/amap/stk_amap_pkg.sv
rtl/amap/stk_amap.sv
