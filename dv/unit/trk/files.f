rtl/pkg/jpm_pkg.sv
rtl/core/jpm_trk_pkg.sv
rtl/core/jpm_coh_pkg.sv
rtl/core/jpm_trk_pick.sv
rtl/core/jpm_trk_list.sv
rtl/core/jpm_trk_share.sv
rtl/core/jpm_trk_alloc.sv
rtl/core/jpm_trk_check.sv
rtl/core/jpm_trk_ready.sv
rtl/core/jpm_trk_rsp.sv
rtl/core/jpm_trk_look.sv
rtl/core/jpm_trk_evq.sv
rtl/core/jpm_trk_errq.sv
rtl/core/jpm_trk_table.sv
rtl/core/jpm_trk_sweep.sv
rtl/core/jpm_trk.sv
dv/unit/trk/tb_trk.sv
formal/check/jpm_trk_share_check.sv
formal/check/jpm_trk_bind.sv
