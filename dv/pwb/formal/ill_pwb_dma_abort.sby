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
read_slang -D FORMAL -I . --top ill_pwb_dma_abort_formal ill_pwb_dma_abort_formal.sv ill_pwb_dma.v ill_pwb_dma_request.v ill_pwb_dma_route.v ill_pwb_dma_pack.v ill_pwb_dma_aw.v ill_pwb_dma_w.v ill_dma_rd.v ill_dma_realign.v ill_fifo.v ill_ram_1r1w_model.v
prep -top ill_pwb_dma_abort_formal
# The aiger flow takes no x bits, so the undefined results of part selects past a vector's end
# become free values
prove: techmap -map +/techmap.v t:$shift t:$shiftx
prove: setundef -anyseq

[files]
ill_pwb_dma_abort_formal.sv
../../../rtl/ill_pwb_dma.v
../../../rtl/ill_pwb_dma_request.v
../../../rtl/ill_pwb_dma_route.v
../../../rtl/ill_pwb_dma_pack.v
../../../rtl/ill_pwb_dma_aw.v
../../../rtl/ill_pwb_dma_w.v
../../../rtl/ill_dma_rd.v
../../../rtl/ill_dma_realign.v
../../../rtl/ill_fifo.v
../../formal/ill_ram_1r1w_model.v
../../../rtl/ill_pwb_defs.vh
../../../rtl/ill_axi_defs.vh
