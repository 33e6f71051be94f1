rtl/common/stk_pkg.sv
rtl/regs/stk_regs_pkg.sv
rtl/regs/stk_regs_map.sv
rtl/regs/stk_regs_conflict.sv
rtl/regs/stk_regs_ecc.sv
rtl/regs/stk_regs_timing.sv
rtl/regs/stk_regs_qos.sv
rtl/regs/stk_regs_err.sv
rtl/regs/stk_regs_cnt_tenant.sv
rtl/regs/stk_regs_cnt.sv
rtl/regs/stk_regs.sv
