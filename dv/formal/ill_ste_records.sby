[tasks]
strain_bmc
writer_bmc
strain_cover
writer_cover

[options]
strain_bmc: mode bmc
strain_bmc: depth 22
writer_bmc: mode bmc
writer_bmc: depth 15
strain_cover: mode cover
strain_cover: depth 22
writer_cover: mode cover
writer_cover: depth 15

[engines]
strain_bmc: abc bmc3
writer_bmc: abc bmc3
strain_cover: smtbmc yices
writer_cover: smtbmc yices

[script]
strain_bmc: read_slang -D FORMAL -I . -G USE_WRITER=0 --top ill_ste_records_formal ill_ste_records_formal.sv ill_ste_strain.v ill_ste_div.v ill_skid.v ill_ste_dma_wr.v ill_fifo.v ill_ram_1r1w.v
strain_cover: read_slang -D FORMAL -I . -G USE_WRITER=0 --top ill_ste_records_formal ill_ste_records_formal.sv ill_ste_strain.v ill_ste_div.v ill_skid.v ill_ste_dma_wr.v ill_fifo.v ill_ram_1r1w.v
writer_bmc: read_slang -D FORMAL -I . -G USE_STRAIN=0 --top ill_ste_records_formal ill_ste_records_formal.sv ill_ste_strain.v ill_ste_div.v ill_skid.v ill_ste_dma_wr.v ill_fifo.v ill_ram_1r1w.v
writer_cover: read_slang -D FORMAL -I . -G USE_STRAIN=0 --top ill_ste_records_formal ill_ste_records_formal.sv ill_ste_strain.v ill_ste_div.v ill_skid.v ill_ste_dma_wr.v ill_fifo.v ill_ram_1r1w.v
prep -top ill_ste_records_formal

[files]
ill_ste_records_formal.sv
../../rtl/ill_ste_strain.v
../../rtl/ill_ste_div.v
../../rtl/ill_skid.v
../../rtl/ill_ste_dma_wr.v
../../rtl/ill_fifo.v
../../rtl/ill_ram_1r1w.v
../../rtl/ill_ste_defs.vh
../../rtl/ill_axi_defs.vh
