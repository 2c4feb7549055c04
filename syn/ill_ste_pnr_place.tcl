# Synthesis buffers before global placement

# The placement step removes the buffers of synthesis right after this hook.
# With the hierarchy kept, that removal cut output bits of units and parts
# that their parents do not read from their drivers, so such a module could
# no longer be proved on its own. The buffers are kept, and the timing repair
# of the later steps resizes or removes them inside their modules.
puts "pnr: keeping the buffers of synthesis, so that each module keeps its ports' signals"
rename remove_buffers ill_remove_buffers
proc remove_buffers {args} {}
