rtl/ecc/stk_ecc_pkg.sv
rtl/ecc/stk_ecc_enc.sv
rtl/ecc/stk_ecc_syndrome.sv
rtl/ecc/stk_ecc_erasure.sv
rtl/ecc/stk_ecc_init.sv
rtl/ecc/stk_ecc_bm_stage.sv
rtl/ecc/stk_ecc_chien.sv
rtl/ecc/stk_ecc_forney.sv
rtl/ecc/stk_ecc_correct.sv
rtl/ecc/stk_ecc_dec.sv
