-f rtl/chan/stk_chan.f
syn/stk_chan_rest.sv
