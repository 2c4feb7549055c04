# Sequential equivalence of the sub-sample fit with a mutated divider done flag, from reset.
# @RTL@ and @GATE@ are filled in by scripts/mutants.py.

[gold]
read_verilog -I @RTL@ @RTL@/ill_ste_subpix.v @RTL@/ill_ste_div.v
prep -top ill_ste_subpix
flatten
sim -clock aclk -resetn aresetn -rstlen 1 -n 1 -w

[gate]
read_verilog -I @RTL@ @GATE@ @RTL@/ill_ste_div.v
prep -top ill_ste_subpix
flatten
sim -clock aclk -resetn aresetn -rstlen 1 -n 1 -w

# Leave the divide stage's valid and done flags unmatched, so they are compared as sequential
# state from their reset values and not cut apart
[match *]
gold-nomatch div_valid_reg
gold-nomatch div_done_a_reg
gold-nomatch div_done_l_reg

# Prove each matched signal whole, with the other matched signals as cut points. The flags then
# sit inside every partition that reads them.
[collect *]
join *

# Try temporal induction over loop-free paths first, and fall back to pdr for a partition it
# leaves open
[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
