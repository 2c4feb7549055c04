# Compounder angle order, unbounded by k-induction. The harness shrinks the accumulator to
# 8 words a lane through its two depth macros and keeps 4 rows a word, because the word width
# sets the bank slices. The 8-word ill_ram_sp is built from flops, and its data takes no part
# in the proof. The invariants at the end of the harness make the proof inductive at depth 3,
# and abc pdr did not converge on this design in six minutes.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -I . --single-unit --top ill_pwb_compound_order_formal ill_pwb_compound_order_formal.sv ill_pwb_compound.v ill_skid.v ill_fifo.v ill_ram_sp.v ill_ram_1r1w.v
prep -top ill_pwb_compound_order_formal
flatten
opt_clean
memory_map
opt -fast
simplemap t:$dff t:$dffe t:$sdff t:$sdffe t:$sdffce
opt_clean
splitcells
opt_clean
splitcells
opt_clean
techmap t:$shiftx
setundef -anyseq
opt -fast

[files]
ill_pwb_compound_order_formal.sv
../../../rtl/ill_pwb_compound.v
../../../rtl/ill_skid.v
../../../rtl/ill_fifo.v
../../../rtl/ill_ram_sp.v
../../../rtl/ill_ram_1r1w.v
../../../rtl/ill_pwb_defs.vh
../../../rtl/ill_axi_defs.vh
