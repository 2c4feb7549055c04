[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . --top ill_ste_queue_formal ill_ste_queue_formal.sv ill_ste_queue.v
prep -top ill_ste_queue_formal

[files]
ill_ste_queue_formal.sv
../../rtl/ill_ste_queue.v
../../rtl/ill_ste_defs.vh
../../rtl/ill_axi_defs.vh
