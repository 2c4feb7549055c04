--timescale 1ns/1ps
-Irtl
rtl/ill_pwb_chbuf.v
rtl/ill_pwb_taps.v
rtl/ill_pwb_taps_track.v
rtl/ill_pwb_taps_window.v
rtl/ill_pwb_taps_bank.v
rtl/ill_pwb_taps_tap.v
rtl/ill_pwb_taps_tree.v
rtl/ill_fifo.v
rtl/ill_skid.v
rtl/ill_ram_sp.v
rtl/ill_ram_1r1w.v
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_64x256.v
dv/checkers/ill_handshake_checker.sv
dv/checkers/ill_fifo_checker.sv
dv/checkers/ill_skid_checker.sv
dv/checkers/ill_common_binds.sv
dv/pwb/checkers/ill_pwb_taps_checker.sv
dv/pwb/checkers/ill_pwb_taps_bank_checker.sv
dv/pwb/checkers/ill_pwb_taps_window_checker.sv
dv/pwb/checkers/ill_pwb_taps_bind.sv
dv/pwb/checkers/ill_pwb_chbuf_checker.sv
dv/pwb/unit/taps/tb_pwb_taps.sv
