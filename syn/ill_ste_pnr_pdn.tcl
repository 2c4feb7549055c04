# No M5 vias just inside the macro pins

# A macro's M4 pins end 24 nm from the edge, and its own wide M4 supply
# rails start 48 nm from it, between the pins. The macros block M1 to M3
# and M4 from 100 nm in, but not M5, so the router may reach a pin through
# a via on the first M5 track inside the edge; that via's M4 pad and patch
# then touch the rails. Every one of the 23 faults left in rf once the pins
# lay between M5 tracks was such a via. The hook blocks M5 over that strip,
# from the inner end of the pins to 100 nm in, so each pin is reached from
# outside the macro. It runs after the supply grid has been drawn, so the
# grid's M5 straps are not cut by it, and the flow deletes these
# obstructions before it writes the final DEF.

set block [ord::get_db_block]
set m5 [[[ord::get_db] getTech] findLayer M5]
set strips 0

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set pin_box {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin_box [$iterm getBBox]
      break
    }
  }
  if {$pin_box eq {}} {
    continue
  }
  set box [$inst getBBox]
  if {[$pin_box xMin] == [$box xMin]} {
    set x0 [$pin_box xMax]
    set x1 [expr {[$box xMin] + 100}]
  } else {
    set x0 [expr {[$box xMax] - 100}]
    set x1 [$pin_box xMin]
  }
  odb::dbObstruction_create $block $m5 $x0 [$box yMin] $x1 [$box yMax]
  incr strips
}
puts "pnr: M5 blocked along the pin edge of $strips macros"
