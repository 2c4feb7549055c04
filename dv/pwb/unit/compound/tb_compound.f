--timescale 1ns/1ps
-Irtl
rtl/ill_pwb_compound.v
rtl/ill_fifo.v
rtl/ill_skid.v
rtl/ill_ram_sp.v
dv/macros/fakeram7_2048x39.v
dv/checkers/ill_handshake_checker.sv
dv/checkers/ill_fifo_checker.sv
dv/checkers/ill_skid_checker.sv
dv/checkers/ill_common_binds.sv
dv/pwb/checkers/ill_pwb_compound_checker.sv
dv/pwb/checkers/ill_pwb_compound_bind.sv
dv/pwb/unit/compound/tb_compound.sv
