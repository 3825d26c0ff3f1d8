+define+LCR_ASAP7
rtl/asap7/lcr_fakeram_model.sv
rtl/asap7/fakeram_256x64.sv
rtl/asap7/fakeram_512x8.sv
rtl/asap7/fakeram7_64x256.sv
rtl/asap7/fakeram7_64x28.sv
rtl/asap7/fakeram_64x20.sv
rtl/asap7/fakeram7_256x32.sv
rtl/lcr_pkg.sv
rtl/lcr_ecc_pkg.sv
rtl/lcr_ecc_enc.sv
rtl/lcr_ecc_dec.sv
rtl/lcr_sram_1p.sv
rtl/lcr_agu.sv
rtl/lcr_issue.sv
rtl/lcr_pmp_cfg.sv
rtl/lcr_pmp.sv
rtl/lcr_pma.sv
rtl/lcr_ldpipe_pkg.sv
rtl/lcr_ldpipe_front.sv
rtl/lcr_ldpipe_result.sv
rtl/lcr_ldpipe.sv
rtl/lcr_stpipe.sv
rtl/lcr_dtlb_walk.sv
rtl/lcr_dtlb.sv
rtl/lcr_replay.sv
rtl/lcr_ord.sv
rtl/lcr_lq_ring.sv
rtl/lcr_lq.sv
rtl/lcr_fault.sv
rtl/lcr_sq_fwd.sv
rtl/lcr_sq_ring.sv
rtl/lcr_sq_move.sv
rtl/lcr_sq_commit.sv
rtl/lcr_sq.sv
rtl/lcr_csb_search.sv
rtl/lcr_csb.sv
rtl/lcr_dc_tag.sv
rtl/lcr_dc_data.sv
rtl/lcr_dc_ctrl.sv
rtl/lcr_dc_drain_window.sv
rtl/lcr_dc_drain.sv
rtl/lcr_dc_fill.sv
rtl/lcr_dc_hold.sv
rtl/lcr_dc_mshr.sv
rtl/lcr_dc_wbb.sv
rtl/lcr_dc_cbuf.sv
rtl/lcr_dc_repair.sv
rtl/lcr_dc_link.sv
rtl/lcr_dc_amo.sv
rtl/lcr_dc.sv
rtl/lcr_sync.sv
rtl/lcr_errlog.sv
rtl/lcr_uncached.sv
rtl/lcr_amo.sv
rtl/lcr_vseq_pkg.sv
rtl/lcr_vseq_lane.sv
rtl/lcr_prefix_add.sv
rtl/lcr_vseq_gen_elem.sv
rtl/lcr_vseq_gen_vrf.sv
rtl/lcr_vseq_gen.sv
rtl/lcr_vseq_grp_old.sv
rtl/lcr_vseq_grp.sv
rtl/lcr_vseq_gst.sv
rtl/lcr_vseq_access.sv
rtl/lcr_vseq_ctrl.sv
rtl/lcr_vseq.sv
rtl/lcr_lsu.sv
