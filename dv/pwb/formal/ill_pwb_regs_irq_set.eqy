# Equivalence of the register unit with a mutated default of its interrupt causes.
# @RTL@ and @GATE@ are filled in by scripts/mutants.py.

[gold]
read_verilog -I @RTL@ @RTL@/ill_pwb_regs.v @RTL@/ill_pwb_queue.v @RTL@/ill_fifo.v
prep -top ill_pwb_regs

[gate]
read_verilog -I @RTL@ @GATE@ @RTL@/ill_pwb_queue.v @RTL@/ill_fifo.v
prep -top ill_pwb_regs

[strategy sat]
use sat
depth 5
