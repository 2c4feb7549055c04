[tasks]
rf_prove
bmode_prove
cover

[options]
rf_prove: mode prove
bmode_prove: mode prove
cover: mode cover
cover: depth 30

[engines]
rf_prove: abc pdr
bmode_prove: abc pdr
cover: smtbmc yices

[script]
rf_prove: read_slang -D FORMAL -I . -G BMODE=0 --top ill_ste_tile_own_formal ill_ste_tile_own_formal.sv ill_ste_seq_fetch.v ill_ste_corr_ctrl.v ill_fifo.v ill_ram_1r1w.v
cover: read_slang -D FORMAL -I . -G BMODE=0 --top ill_ste_tile_own_formal ill_ste_tile_own_formal.sv ill_ste_seq_fetch.v ill_ste_corr_ctrl.v ill_fifo.v ill_ram_1r1w.v
bmode_prove: read_slang -D FORMAL -I . -G BMODE=1 --top ill_ste_tile_own_formal ill_ste_tile_own_formal.sv ill_ste_seq_fetch.v ill_ste_corr_ctrl.v ill_fifo.v ill_ram_1r1w.v
prep -top ill_ste_tile_own_formal

[files]
ill_ste_tile_own_formal.sv
../../rtl/ill_ste_seq_fetch.v
../../rtl/ill_ste_corr_ctrl.v
../../rtl/ill_fifo.v
../../rtl/ill_ram_1r1w.v
../../rtl/ill_ste_defs.vh
../../rtl/ill_axi_defs.vh
