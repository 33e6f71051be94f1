-f rtl/rfm/stk_rfm.f
