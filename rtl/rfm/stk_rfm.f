rtl/common/stk_pkg.sv
rtl/rfm/stk_rfm_pkg.sv
rtl/common/stk_ram_1r1w.sv
rtl/rfm/stk_rfm_raa.sv
rtl/rfm/stk_rfm_track.sv
rtl/rfm/stk_rfm_chan.sv
rtl/rfm/stk_rfm_regs.sv
rtl/rfm/stk_rfm_cnt.sv
rtl/rfm/stk_rfm.sv
