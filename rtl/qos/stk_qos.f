rtl/common/stk_pkg.sv
rtl/common/stk_find_first.sv
rtl/common/stk_rr_arb.sv
rtl/qos/stk_qos_wait.sv
rtl/qos/stk_qos_tokens.sv
rtl/qos/stk_qos.sv
