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
read_slang -D FORMAL -I . --top ill_ste_dma_abort_formal ill_ste_dma_abort_formal.sv ill_ste_dma.v ill_dma_rd.v ill_dma_realign.v ill_ste_dma_wr.v ill_fifo.v ill_ram_1r1w.v
prep -top ill_ste_dma_abort_formal

[files]
ill_ste_dma_abort_formal.sv
../../rtl/ill_ste_dma.v
../../rtl/ill_dma_rd.v
../../rtl/ill_dma_realign.v
../../rtl/ill_ste_dma_wr.v
../../rtl/ill_fifo.v
../../rtl/ill_ram_1r1w.v
../../rtl/ill_ste_defs.vh
../../rtl/ill_axi_defs.vh
