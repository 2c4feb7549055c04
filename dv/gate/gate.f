--timescale 1ns/1ps
+incdir+rtl
+incdir+dv/tb
dv/macros/fakeram7_256x256.v
dv/macros/fakeram7_2048x39.v
dv/macros/fakeram7_64x256.v
dv/macros/fakeregfile_128x64.v
dv/macros/fakeregfile_64x64.v
dv/tb/ill_tb_pkg.sv
dv/tb/ill_tb_axil.sv
dv/tb/ill_tb_axi_mem.sv
dv/tb/ill_tb_tests.sv
dv/tb/tb.sv
dv/gate/ill_gate_checks.sv
