--timescale 1ns/1ps
+incdir+rtl
+incdir+dv/pwb/tb
-f rtl/ill_pwb.f
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeregfile_128x64.v
dv/macros/fakeregfile_64x64.v
dv/checkers/ill_handshake_checker.sv
dv/checkers/ill_fifo_checker.sv
dv/checkers/ill_skid_checker.sv
dv/checkers/ill_dma_rd_checker.sv
dv/checkers/ill_common_binds.sv
dv/checkers/ill_dma_rd_bind.sv
dv/pwb/checkers/ill_pwb_regs_checker.sv
dv/pwb/checkers/ill_pwb_regs_bind.sv
dv/pwb/checkers/ill_pwb_compound_checker.sv
dv/pwb/checkers/ill_pwb_compound_bind.sv
dv/pwb/checkers/ill_pwb_top_checker.sv
dv/pwb/checkers/ill_pwb_top_bind.sv
dv/pwb/checkers/ill_pwb_seq_checker.sv
dv/pwb/checkers/ill_pwb_seq_bind.sv
dv/pwb/checkers/ill_pwb_dma_checker.sv
dv/pwb/checkers/ill_pwb_dma_bind.sv
dv/pwb/checkers/ill_pwb_delay_checker.sv
dv/pwb/checkers/ill_pwb_delay_bind.sv
dv/pwb/checkers/ill_pwb_taps_checker.sv
dv/pwb/checkers/ill_pwb_taps_bank_checker.sv
dv/pwb/checkers/ill_pwb_taps_window_checker.sv
dv/pwb/checkers/ill_pwb_taps_bind.sv
dv/pwb/checkers/ill_pwb_chbuf_checker.sv
dv/pwb/checkers/ill_pwb_chbuf_bind.sv
dv/pwb/checkers/ill_pwb_cover.sv
dv/pwb/checkers/ill_pwb_cover_gen.sv
dv/pwb/checkers/ill_pwb_cover_bind.sv
dv/pwb/tb/ill_pwb_tb_pkg.sv
dv/pwb/tb/ill_pwb_tb_axil.sv
dv/pwb/tb/ill_pwb_tb_mem.sv
dv/pwb/tb/tb_pwb.sv
