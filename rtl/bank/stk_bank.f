rtl/common/stk_pkg.sv
rtl/bank/stk_bank_pkg.sv
rtl/bank/stk_bank_timers.sv
rtl/bank/stk_bank_chan_timers.sv
rtl/bank/stk_bank_ready.sv
rtl/bank/stk_bank.sv
