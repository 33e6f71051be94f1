-f rtl/regs/stk_regs.f
syn/stk_regs_cnt_rest.sv
