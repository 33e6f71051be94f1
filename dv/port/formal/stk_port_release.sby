# ============================================================================
# stk_port_release.sby
# Read release order, slot and line proofs
# ============================================================================
#
# prove  Per-ID order, contiguous beats, one line per slot and every line
#        from split to R (stk_port_release_fv) at four slots and trackers,
#        two IDs, bursts of one to four lines and up to eight beats.
#        k-induction (smtbmc bitwuzla), k = 3, with the strengthening
#        invariants of the harness, an unbounded proof.
# cover  Reachability of two IDs outstanding, a line returned ahead of an
#        older line of its transaction, every slot held, a start part way
#        through a split, one ID passing the other and a full R queue under
#        backpressure. BMC to depth 16.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
prove: timeout 600
cover: mode cover
cover: depth 16
cover: timeout 300

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --no-implicit-memories -D FORMAL stk_pkg.sv stk_find_first.sv stk_rr_arb.sv stk_fifo.sv stk_ram_1r1w.sv stk_port_pkg.sv stk_port_alloc.sv stk_port_split.sv stk_port_id_order.sv stk_port_tracker.sv stk_port_stamp.sv stk_port_rbuf.sv stk_port_admit.sv stk_port_release.sv stk_fv_pkg.sv stk_fv_env.sv stk_port_release_fv.sv --top stk_port_release_fv
prep -top stk_port_release_fv

[files]
stk_pkg.sv              rtl/common/stk_pkg.sv
stk_find_first.sv       rtl/common/stk_find_first.sv
stk_rr_arb.sv           rtl/common/stk_rr_arb.sv
stk_fifo.sv             rtl/common/stk_fifo.sv
stk_ram_1r1w.sv         rtl/common/stk_ram_1r1w.sv
stk_port_pkg.sv         rtl/port/stk_port_pkg.sv
stk_port_alloc.sv       rtl/port/stk_port_alloc.sv
stk_port_split.sv       rtl/port/stk_port_split.sv
stk_port_id_order.sv    rtl/port/stk_port_id_order.sv
stk_port_tracker.sv     rtl/port/stk_port_tracker.sv
stk_port_stamp.sv       rtl/port/stk_port_stamp.sv
stk_port_rbuf.sv        rtl/port/stk_port_rbuf.sv
stk_port_admit.sv       rtl/port/stk_port_admit.sv
stk_port_release.sv     rtl/port/stk_port_release.sv
stk_fv_pkg.sv           dv/formal/stk_fv_pkg.sv
stk_fv_env.sv           dv/formal/stk_fv_env.sv
stk_port_release_fv.sv  dv/port/formal/stk_port_release_fv.sv
