+incdir+rtl
rtl/ill_fifo.v
rtl/ill_skid.v
rtl/ill_ram_sp.v
rtl/ill_ram_1r1w.v
rtl/ill_dma_rd.v
rtl/ill_dma_realign.v
