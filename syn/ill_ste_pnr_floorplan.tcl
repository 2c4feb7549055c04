# Signals of the module ports

# The floorplan step removes logic that drives nothing right after this
# hook. With the hierarchy kept, that cut the outputs of units and parts that
# their parents do not read, and the inputs that a unit does not read, from
# their nets, so such a module could no longer be proved on its own. The
# removal is skipped, which leaves some 2,900 cells in rf that drive nothing.
puts "pnr: keeping logic that drives nothing, so that each module keeps its ports' signals"
rename eliminate_dead_logic ill_eliminate_dead_logic
proc eliminate_dead_logic {} {}
