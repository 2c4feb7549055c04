[tasks]
depth2_prove
depth4_prove
depth8_prove
depth4_cover
ram4_prove
ram8_prove
ram_bmc

[options]
depth2_prove: mode prove
depth4_prove: mode prove
depth8_prove: mode prove
depth4_cover: mode cover
depth4_cover: depth 16
ram4_prove: mode prove
ram8_prove: mode prove
ram_bmc: mode bmc
ram_bmc: depth 12

[engines]
depth2_prove: abc pdr
depth4_prove: abc pdr
depth8_prove: abc pdr
depth4_cover: smtbmc yices
ram4_prove: abc pdr
ram8_prove: abc pdr
ram_bmc: smtbmc yices

[script]
depth2_prove: read_slang -D FORMAL -G WIDTH=4 -G DEPTH=2 --top ill_fifo_formal ill_fifo_formal.sv ill_fifo.v ill_ram_1r1w.v
depth4_prove: read_slang -D FORMAL -G WIDTH=4 -G DEPTH=4 --top ill_fifo_formal ill_fifo_formal.sv ill_fifo.v ill_ram_1r1w.v
depth4_cover: read_slang -D FORMAL -G WIDTH=4 -G DEPTH=4 --top ill_fifo_formal ill_fifo_formal.sv ill_fifo.v ill_ram_1r1w.v
depth8_prove: read_slang -D FORMAL -G WIDTH=4 -G DEPTH=8 --top ill_fifo_formal ill_fifo_formal.sv ill_fifo.v ill_ram_1r1w.v
ram4_prove: read_slang -D FORMAL -G WIDTH=1025 -G DEPTH=4 -G COLOUR=1 --top ill_fifo_formal ill_fifo_formal.sv ill_fifo.v ill_ram_1r1w_model.v
ram8_prove: read_slang -D FORMAL -G WIDTH=513 -G DEPTH=8 -G COLOUR=1 --top ill_fifo_formal ill_fifo_formal.sv ill_fifo.v ill_ram_1r1w_model.v
ram_bmc: read_slang --ignore-initial -D FORMAL -G WIDTH=65 -G DEPTH=64 -G COLOUR=1 --top ill_fifo_formal ill_fifo_formal.sv ill_fifo.v ill_ram_1r1w.v fakeregfile_64x64.v
prep -top ill_fifo_formal

[files]
ill_fifo_formal.sv
../../rtl/ill_fifo.v
ill_ram_1r1w_model.v
../../rtl/ill_ram_1r1w.v
ram_bmc: ../../dv/macros/fakeregfile_64x64.v
