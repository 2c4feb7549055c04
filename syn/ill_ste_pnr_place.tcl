# Synthesis buffers before global placement

# The placement step removes the buffers of synthesis right after this hook,
# and timing-driven placement drops more buffers of its own accord. With the
# hierarchy kept, both cut output bits of units and parts that their parents
# do not read from their drivers, so such a module could no longer be proved
# on its own. Keeping every buffer left the fanout of the tile buffer's half
# select to a chain of 60 inverters, 1.6 ns over the clock. So the buffers on
# nets that cross a module port are held until global placement ends, and
# the others are removed as before.
rename remove_buffers ill_remove_buffers
set ::ill_held_buffers {}

proc ill_port_buffers {} {
  set kept {}
  foreach inst [[ord::get_db_block] getInsts] {
    set master [$inst getMaster]
    if {![string match BUF* [$master getName]]} {
      continue
    }
    foreach iterm [$inst getITerms] {
      if {![$iterm isInputSignal] && ![$iterm isOutputSignal]} {
        continue
      }
      set modnet [$iterm getModNet]
      if {$modnet eq "NULL" || $modnet eq ""} {
        continue
      }
      if {[llength [$modnet getModBTerms]] > 0 || [llength [$modnet getModITerms]] > 0} {
        lappend kept $inst
        break
      }
    }
  }
  return $kept
}

proc remove_buffers {args} {
  set kept [ill_port_buffers]
  puts "pnr: holding [llength $kept] buffers on nets at module ports, removing the other buffers of synthesis"
  foreach inst $kept {
    $inst setDoNotTouch 1
  }
  ill_remove_buffers {*}$args
  set ::ill_held_buffers $kept
}
