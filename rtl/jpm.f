rtl/pkg/jpm_pkg.sv
rtl/core/jpm_ecc_pkg.sv
rtl/core/jpm_mem_pkg.sv
rtl/core/jpm_csr_pkg.sv
rtl/core/jpm_trk_pkg.sv
rtl/core/jpm_coh_pkg.sv
rtl/common/jpm_ram_1rw.sv
rtl/common/jpm_ram_1r1w.sv
rtl/common/jpm_secded_enc.sv
rtl/common/jpm_secded_dec.sv
rtl/common/jpm_fifo.sv
rtl/link/jpm_lane_pkg.sv
rtl/link/jpm_lane_rx.sv
rtl/link/jpm_lane_tx.sv
rtl/link/jpm_lane.sv
rtl/link/jpm_ltsm_train.sv
rtl/link/jpm_ltsm_monitor.sv
rtl/link/jpm_ltsm_record.sv
rtl/link/jpm_ltsm.sv
rtl/link/jpm_frx.sv
rtl/link/jpm_ftx.sv
rtl/core/jpm_msg_rx.sv
rtl/core/jpm_msg_ingress.sv
rtl/core/jpm_msg_wdb.sv
rtl/core/jpm_msg_tx.sv
rtl/core/jpm_msg.sv
rtl/port/jpm_port.sv
rtl/core/jpm_dec_host.sv
rtl/core/jpm_dec.sv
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
rtl/core/jpm_ecc.sv
rtl/core/jpm_mem_alloc.sv
rtl/core/jpm_mem_arb.sv
rtl/core/jpm_mem_idlist.sv
rtl/core/jpm_mem_rrb.sv
rtl/core/jpm_mem_rdtab.sv
rtl/core/jpm_mem_wrsp.sv
rtl/core/jpm_mem_issue.sv
rtl/core/jpm_mem_wdata.sv
rtl/core/jpm_mem_rdata.sv
rtl/core/jpm_mem_port.sv
rtl/core/jpm_mem.sv
rtl/core/jpm_scrub_wbq.sv
rtl/core/jpm_scrub.sv
rtl/core/jpm_coh_rules.sv
rtl/core/jpm_coh_slice.sv
rtl/core/jpm_coh_snoop.sv
rtl/core/jpm_coh.sv
rtl/core/jpm_csr_errq.sv
rtl/core/jpm_csr_regs.sv
rtl/core/jpm_csr_ext.sv
rtl/core/jpm_csr_count.sv
rtl/core/jpm_csr.sv
rtl/jpm_top.sv
rtl/link/jpm_crc16.sv
rtl/link/jpm_crc64.sv
