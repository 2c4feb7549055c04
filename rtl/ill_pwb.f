+incdir+rtl
-f rtl/ill_common.f
rtl/ill_pwb_regs.v
rtl/ill_pwb_queue.v
rtl/ill_pwb_seq.v
rtl/ill_pwb_seq_entry.v
rtl/ill_pwb_seq_divide.v
rtl/ill_pwb_seq_plan.v
rtl/ill_pwb_seq_receive.v
rtl/ill_pwb_seq_order.v
rtl/ill_pwb_dma.v
rtl/ill_pwb_dma_request.v
rtl/ill_pwb_dma_route.v
rtl/ill_pwb_dma_aw.v
rtl/ill_pwb_dma_w.v
rtl/ill_pwb_dma_pack.v
rtl/ill_pwb_chbuf.v
rtl/ill_pwb_delay.v
rtl/ill_pwb_delay_steps.v
rtl/ill_pwb_delay_gen.v
rtl/ill_pwb_isqrt.v
rtl/ill_pwb_taps.v
rtl/ill_pwb_taps_track.v
rtl/ill_pwb_taps_window.v
rtl/ill_pwb_taps_tap.v
rtl/ill_pwb_taps_bank.v
rtl/ill_pwb_taps_tree.v
rtl/ill_pwb_compound.v
rtl/ill_pwb_top.v
