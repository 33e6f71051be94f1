-f rtl/regs/stk_regs.f
syn/stk_regs_rest.sv
