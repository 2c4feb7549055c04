--timescale 1ns/1ps
-Irtl
rtl/ill_pwb_delay.v
rtl/ill_pwb_delay_steps.v
rtl/ill_pwb_delay_gen.v
rtl/ill_pwb_isqrt.v
dv/checkers/ill_handshake_checker.sv
dv/pwb/checkers/ill_pwb_delay_checker.sv
dv/pwb/checkers/ill_pwb_delay_bind.sv
dv/pwb/unit/delay/tb_pwb_delay.sv
