[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -I . --top ill_ste_progress_formal ill_ste_progress_formal.sv ill_ste_queue.v ill_ste_seq_job.v ill_skid.v
prep -top ill_ste_progress_formal

[files]
ill_ste_progress_formal.sv
../../rtl/ill_ste_queue.v
../../rtl/ill_ste_seq_job.v
../../rtl/ill_skid.v
../../rtl/ill_ste_defs.vh
../../rtl/ill_axi_defs.vh
