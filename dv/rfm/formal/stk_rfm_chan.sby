# ============================================================================
# stk_rfm_chan.sby
# Refresh-management channel count, hold and request proofs
# ============================================================================
#
# Every task runs stk_rfm_chan_fv on stk_rfm_chan with 2 banks and 2 table
# entries per bank. Rows, tenants and commands are free, an ACT may come in
# every cycle to either bank, and the unit may be reset in any cycle.
#
# prove        Counts, hold and requests, with every register in its legal
#              range and written in any cycle. k-induction (smtbmc yices),
#              k = 4, with the strengthening invariants of the harness, an
#              unbounded proof.
# bmc          The same properties with RAA_MMT and TRACK_THRESHOLD +
#              TRACK_SLACK at most 6 and windows of at most 4 refreshes, BMC
#              to depth 8. It keeps going after a failed assertion, so its
#              log gives a trace for every property that fails early.
# progress     A channel that obeys the hold and serves: no ACT after a held
#              cycle, ACTs of a bank three cycles apart, RFM and DRFM only as
#              the shown request names them and by the third cycle of the
#              request, registers constant. A count at or above RAA_MMT
#              lasts at most 6 cycles in a row, and the hold at most 11.
#              k-induction (smtbmc yices), k = 4, with the invariants of the
#              two bounds, an unbounded proof.
# cover        Reachability of the bmc harness, BMC to depth 16.
# cover_serve  Reachability of the progress harness with the levels and windows
#              of bmc, BMC to depth 16.
#
# Every task has a time limit, and a limit reached is a failure.

[tasks]
prove
bmc
progress
cover
cover_serve

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 8
progress: mode prove
progress: depth 4
cover: mode cover
cover: depth 16
cover_serve: mode cover
cover_serve: depth 16
timeout 240

[engines]
prove: smtbmc yices
bmc: smtbmc --keep-going yices
progress: smtbmc yices
cover: smtbmc yices
cover_serve: smtbmc yices

[script]
prove:       read_slang -D FORMAL stk_pkg.sv stk_rfm_pkg.sv stk_fv_pkg.sv stk_fv_env.sv stk_ram_1r1w.sv stk_rfm_raa.sv stk_rfm_track.sv stk_rfm_chan.sv stk_rfm_chan_fv.sv --top stk_rfm_chan_fv
bmc:         read_slang -D FORMAL stk_pkg.sv stk_rfm_pkg.sv stk_fv_pkg.sv stk_fv_env.sv stk_ram_1r1w.sv stk_rfm_raa.sv stk_rfm_track.sv stk_rfm_chan.sv stk_rfm_chan_fv.sv --top stk_rfm_chan_fv -G LEVEL_MAX=6 -G WINDOW_LOG2_MAX=2
progress:    read_slang -D FORMAL stk_pkg.sv stk_rfm_pkg.sv stk_fv_pkg.sv stk_fv_env.sv stk_ram_1r1w.sv stk_rfm_raa.sv stk_rfm_track.sv stk_rfm_chan.sv stk_rfm_chan_fv.sv --top stk_rfm_chan_fv -G SERVE=1 -G SERVICE=3
cover:       read_slang -D FORMAL stk_pkg.sv stk_rfm_pkg.sv stk_fv_pkg.sv stk_fv_env.sv stk_ram_1r1w.sv stk_rfm_raa.sv stk_rfm_track.sv stk_rfm_chan.sv stk_rfm_chan_fv.sv --top stk_rfm_chan_fv -G LEVEL_MAX=6 -G WINDOW_LOG2_MAX=2
cover_serve: read_slang -D FORMAL stk_pkg.sv stk_rfm_pkg.sv stk_fv_pkg.sv stk_fv_env.sv stk_ram_1r1w.sv stk_rfm_raa.sv stk_rfm_track.sv stk_rfm_chan.sv stk_rfm_chan_fv.sv --top stk_rfm_chan_fv -G LEVEL_MAX=6 -G WINDOW_LOG2_MAX=2 -G SERVE=1 -G SERVICE=3
prep -top stk_rfm_chan_fv

[files]
stk_pkg.sv         rtl/common/stk_pkg.sv
stk_rfm_pkg.sv     rtl/rfm/stk_rfm_pkg.sv
stk_fv_pkg.sv      dv/formal/stk_fv_pkg.sv
stk_fv_env.sv      dv/formal/stk_fv_env.sv
stk_ram_1r1w.sv    rtl/common/stk_ram_1r1w.sv
stk_rfm_raa.sv     rtl/rfm/stk_rfm_raa.sv
stk_rfm_track.sv   rtl/rfm/stk_rfm_track.sv
stk_rfm_chan.sv    rtl/rfm/stk_rfm_chan.sv
stk_rfm_chan_fv.sv dv/rfm/formal/stk_rfm_chan_fv.sv
