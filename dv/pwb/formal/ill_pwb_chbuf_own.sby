# Channel buffer ownership, unbounded with abc pdr. The sequencer's fill and pass issue and the
# tap array's pass, release and bank logic are the RTL. The DMA and the delay generator are
# models that follow their interface rules in the harness. The tap array's track, window, tap
# and tree instances are cut to free outputs, and so are its output-queue room and the banks'
# round-robin pointers, which only pick among requests that are free already. Without those two
# cuts the proof takes about four minutes rather than one.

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
read_slang -D FORMAL -I . --blackboxed-module ill_pwb_taps_track --blackboxed-module ill_pwb_taps_window --blackboxed-module ill_pwb_taps_tap --blackboxed-module ill_pwb_taps_tree --top ill_pwb_chbuf_own_formal ill_pwb_chbuf_own_formal.sv ill_pwb_seq_order.v ill_pwb_taps.v ill_pwb_taps_bank.v ill_pwb_taps_track.v ill_pwb_taps_window.v ill_pwb_taps_tap.v ill_pwb_taps_tree.v ill_skid.v ill_fifo.v ill_ram_1r1w.v
prep -top ill_pwb_chbuf_own_formal
cutpoint -blackbox
flatten
cutpoint w:*.room_reg w:u_taps.g_bank*.u_bank.pointer_reg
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
ill_pwb_chbuf_own_formal.sv
../../../rtl/ill_pwb_seq_order.v
../../../rtl/ill_pwb_taps.v
../../../rtl/ill_pwb_taps_bank.v
../../../rtl/ill_pwb_taps_track.v
../../../rtl/ill_pwb_taps_window.v
../../../rtl/ill_pwb_taps_tap.v
../../../rtl/ill_pwb_taps_tree.v
../../../rtl/ill_skid.v
../../../rtl/ill_fifo.v
../../../rtl/ill_ram_1r1w.v
../../../rtl/ill_pwb_defs.vh
../../../rtl/ill_axi_defs.vh
