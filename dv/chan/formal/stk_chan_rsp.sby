# ============================================================================
# stk_chan_rsp.sby
# Response buffer and crossbar credit and delivery proofs
# ============================================================================
#
# rsp         stk_chan_rsp_fv, one buffer of 4 lines and 4 ports, takes free
#             under the interface rule. k-induction (smtbmc yices), k = 3,
#             an unbounded proof.
# rsp_cover   Reachability of the rsp harness, BMC to depth 16.
# xbar        stk_xbar_fv, two channels of 4 lines and 4 ports each behind
#             stk_xbar. k-induction (smtbmc yices), k = 3, an unbounded proof.
# xbar_cover  Reachability of the xbar harness, BMC to depth 16.
#
# Every task has a time limit (600 s, 900 s for xbar), and a limit reached
# is a failure.

[tasks]
rsp
rsp_cover
xbar
xbar_cover

[options]
rsp: mode prove
rsp: depth 3
rsp_cover: mode cover
rsp_cover: depth 16
xbar: mode prove
xbar: depth 3
xbar_cover: mode cover
xbar_cover: depth 16
rsp: timeout 600
rsp_cover: timeout 600
xbar: timeout 900
xbar_cover: timeout 600

[engines]
smtbmc yices

[script]
rsp:        read_slang -D FORMAL stk_pkg.sv stk_ram_1r1w.sv stk_chan_rsp.sv stk_fv_pkg.sv stk_fv_env.sv stk_chan_rsp_fv.sv --top stk_chan_rsp_fv
rsp_cover:  read_slang -D FORMAL stk_pkg.sv stk_ram_1r1w.sv stk_chan_rsp.sv stk_fv_pkg.sv stk_fv_env.sv stk_chan_rsp_fv.sv --top stk_chan_rsp_fv
xbar:       read_slang -D FORMAL stk_pkg.sv stk_ram_1r1w.sv stk_chan_rsp.sv stk_xbar.sv stk_fv_pkg.sv stk_fv_env.sv stk_chan_rsp_fv.sv stk_xbar_fv.sv --top stk_xbar_fv -G DEPTH=4
xbar_cover: read_slang -D FORMAL stk_pkg.sv stk_ram_1r1w.sv stk_chan_rsp.sv stk_xbar.sv stk_fv_pkg.sv stk_fv_env.sv stk_chan_rsp_fv.sv stk_xbar_fv.sv --top stk_xbar_fv -G DEPTH=4
rsp:        prep -top stk_chan_rsp_fv
rsp_cover:  prep -top stk_chan_rsp_fv
xbar:       prep -top stk_xbar_fv
xbar_cover: prep -top stk_xbar_fv

[files]
stk_pkg.sv         rtl/common/stk_pkg.sv
stk_ram_1r1w.sv    rtl/common/stk_ram_1r1w.sv
stk_chan_rsp.sv    rtl/chan/stk_chan_rsp.sv
stk_xbar.sv        rtl/core/stk_xbar.sv
stk_fv_pkg.sv      dv/formal/stk_fv_pkg.sv
stk_fv_env.sv      dv/formal/stk_fv_env.sv
stk_chan_rsp_fv.sv dv/chan/formal/stk_chan_rsp_fv.sv
stk_xbar_fv.sv     dv/chan/formal/stk_xbar_fv.sv
