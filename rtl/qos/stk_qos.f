rtl/common/stk_pkg.sv
rtl/common/stk_rr_arb.sv
rtl/qos/stk_qos.sv
