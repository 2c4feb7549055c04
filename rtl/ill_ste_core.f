+incdir+rtl
-f rtl/ill_common.f
rtl/ill_ste_div.v
rtl/ill_ste_regs.v
rtl/ill_ste_entry.v
rtl/ill_ste_queue.v
rtl/ill_ste_seq.v
rtl/ill_ste_seq_job.v
rtl/ill_ste_seq_geom.v
rtl/ill_ste_seq_plan.v
rtl/ill_ste_seq_fetch.v
rtl/ill_ste_seq_kdesc.v
rtl/ill_ste_seq_field.v
rtl/ill_ste_seq_median.v
rtl/ill_ste_dma.v
rtl/ill_ste_dma_wr.v
rtl/ill_ste_pyramid.v
rtl/ill_ste_pyramid_unpack.v
rtl/ill_ste_pyramid_mean.v
rtl/ill_ste_pyramid_insert.v
rtl/ill_ste_halfband.v
rtl/ill_ste_pyramid_writer.v
rtl/ill_ste_tilebuf.v
rtl/ill_ste_corr.v
rtl/ill_ste_corr_ctrl.v
rtl/ill_ste_corr_align.v
rtl/ill_ste_corr_lane.v
rtl/ill_ste_corr_energy.v
rtl/ill_ste_corr_outbuf.v
rtl/ill_ste_peak.v
rtl/ill_ste_peak_prep.v
rtl/ill_ste_peak_cmp.v
rtl/ill_ste_peak_exact.v
rtl/ill_ste_csa_reduce.v
rtl/ill_ste_peak_tree.v
rtl/ill_ste_peak_best.v
rtl/ill_ste_peak_ring.v
rtl/ill_ste_peak_nbr.v
rtl/ill_ste_peak_ncc.v
rtl/ill_ste_rsqrt.v
rtl/ill_ste_subpix.v
rtl/ill_ste_strain.v
rtl/ill_ste_top.v
