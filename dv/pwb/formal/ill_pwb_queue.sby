[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . --top ill_pwb_queue_formal ill_pwb_queue_formal.sv ill_pwb_regs.v ill_pwb_queue.v ill_fifo.v
prep -top ill_pwb_queue_formal

[files]
ill_pwb_queue_formal.sv
../../../rtl/ill_pwb_regs.v
../../../rtl/ill_pwb_queue.v
../../../rtl/ill_fifo.v
../../../rtl/ill_pwb_defs.vh
../../../rtl/ill_axi_defs.vh
