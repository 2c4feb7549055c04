[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -I . --top ill_dma_rd_formal ill_dma_rd_formal.sv ill_dma_rd.v ill_fifo.v ill_ram_1r1w.v
prep -top ill_dma_rd_formal

[files]
ill_dma_rd_formal.sv
../../rtl/ill_dma_rd.v
../../rtl/ill_fifo.v
../../rtl/ill_ram_1r1w.v
../../rtl/ill_axi_defs.vh
