# ============================================================================
# stk_rmw.sby
# RMW old-data slot ownership and poison proofs
# ============================================================================
#
# prove  stk_rmw_fv at four entries and two old-data slots, with WL any
#        static value from 4 to 7. The poison flag is checked at the encoder
#        input (WORD_CHECK 0). k-induction (smtbmc yices), k = 4, with the
#        strengthening invariants of the harness, an unbounded proof. With WL
#        up to 31 the induction step did not end within 600 s.
# cover  Reachability of the harness, BMC to depth 20.
#
# Every task has a time limit of 600 s, and a limit reached is a failure.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20
timeout 600

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL stk_pkg.sv stk_ecc_pkg.sv stk_ram_1r1w.sv stk_ecc_enc.sv stk_rmw.sv stk_fv_pkg.sv stk_rmw_fv.sv --top stk_rmw_fv -G WL_HIGH=7 -G WORD_CHECK=0
prep -top stk_rmw_fv

[files]
stk_pkg.sv     rtl/common/stk_pkg.sv
stk_ecc_pkg.sv rtl/ecc/stk_ecc_pkg.sv
stk_ram_1r1w.sv rtl/common/stk_ram_1r1w.sv
stk_ecc_enc.sv rtl/ecc/stk_ecc_enc.sv
stk_rmw.sv     rtl/rmw/stk_rmw.sv
stk_fv_pkg.sv  dv/formal/stk_fv_pkg.sv
stk_rmw_fv.sv  dv/chan/formal/stk_rmw_fv.sv
