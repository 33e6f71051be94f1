-f rtl/ecc/stk_ecc.f
syn/stk_ecc_dec_rest.sv
