--timescale 1ns/1ps
+incdir+rtl
+incdir+dv/tb
-f rtl/ill_ste_rf.f
rtl/ill_ste_bmode.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeregfile_128x64.v
dv/macros/fakeregfile_64x64.v
dv/checkers/ill_handshake_checker.sv
dv/checkers/ill_ste_corr_checker.sv
dv/checkers/ill_ste_stall_copy_checker.sv
dv/checkers/ill_ste_div_checker.sv
dv/checkers/ill_ste_dma_checker.sv
dv/checkers/ill_dma_rd_checker.sv
dv/checkers/ill_fifo_checker.sv
dv/checkers/ill_ste_peak_checker.sv
dv/checkers/ill_ste_pyramid_checker.sv
dv/checkers/ill_ste_regs_checker.sv
dv/checkers/ill_ste_queue_checker.sv
dv/checkers/ill_ste_seq_checker.sv
dv/checkers/ill_skid_checker.sv
dv/checkers/ill_ste_strain_checker.sv
dv/checkers/ill_ste_subpix_checker.sv
dv/checkers/ill_ste_tilebuf_checker.sv
dv/checkers/ill_common_binds.sv
dv/checkers/ill_ste_div_bind.sv
dv/checkers/ill_ste_corr_bind.sv
dv/checkers/ill_ste_stall_copy_bind.sv
dv/checkers/ill_ste_cover.sv
dv/checkers/ill_ste_dma_bind.sv
dv/checkers/ill_dma_rd_bind.sv
dv/checkers/ill_ste_peak_bind.sv
dv/checkers/ill_ste_pyramid_bind.sv
dv/checkers/ill_ste_regs_bind.sv
dv/checkers/ill_ste_queue_bind.sv
dv/checkers/ill_ste_seq_bind.sv
dv/checkers/ill_ste_strain_bind.sv
dv/checkers/ill_ste_subpix_bind.sv
dv/checkers/ill_ste_tilebuf_bind.sv
dv/tb/ill_tb_pkg.sv
dv/tb/ill_tb_axil.sv
dv/tb/ill_tb_axi_mem.sv
dv/tb/ill_tb_tests.sv
dv/tb/tb.sv
