[tasks]
trk16
cover

[options]
trk16: mode prove
trk16: depth 3
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
!python3 sva_single.py jpm_trk_share.sv
read_slang --top jpm_trk_share -G HOST_TRACKERS=16 -G HOST_RESERVED=1 -G HOST_CAP=8 -G HOST_HEADROOM=2 -G HOLD_CYCLES=3 jpm_pkg.sv jpm_trk_share.sv jpm_trk_share_check.sv bind_formal.sv
prep -top jpm_trk_share

[files]
../sva_single.py
../../rtl/pkg/jpm_pkg.sv
../../rtl/core/jpm_trk_share.sv
../check/jpm_trk_share_check.sv
bind_formal.sv
