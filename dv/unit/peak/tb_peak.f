--timescale 1ns/1ps
-Irtl
rtl/ill_ste_peak.v
rtl/ill_ste_peak_cmp.v
rtl/ill_ste_peak_exact.v
rtl/ill_ste_csa_reduce.v
rtl/ill_ste_peak_tree.v
rtl/ill_ste_peak_best.v
rtl/ill_ste_peak_nbr.v
rtl/ill_ste_peak_ncc.v
rtl/ill_ste_peak_prep.v
rtl/ill_ste_peak_ring.v
rtl/ill_ste_rsqrt.v
rtl/ill_fifo.v
rtl/ill_skid.v
rtl/ill_ram_sp.v
rtl/ill_ram_1r1w.v
rtl/ill_ste_div.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeregfile_128x64.v
dv/macros/fakeregfile_64x64.v
dv/checkers/ill_handshake_checker.sv
dv/checkers/ill_fifo_checker.sv
dv/checkers/ill_skid_checker.sv
dv/checkers/ill_ste_div_checker.sv
dv/checkers/ill_common_binds.sv
dv/checkers/ill_ste_div_bind.sv
dv/checkers/ill_ste_peak_checker.sv
dv/checkers/ill_ste_peak_bind.sv
dv/unit/peak/tb_peak.sv
