# Macro pins between the M5 tracks

# Every macro has its signal pins on one vertical edge, on M4, 24 nm wide,
# between its own wide M4 supply rails. The macro placer puts each pin on
# an M4 track in y, but leaves its x to chance. Where an M5 track runs
# through the middle of a pin column, the router stops on spacing faults
# and shorts to those rails at nearly every pin of the edge: the one
# register file of the peak unit that the router could not clear in rf had
# its pin centres 5 nm from such a track, the three in bmode 6 nm. A lone
# fakeregfile_128x64 with all its pins wired routed with 350 to 400
# violations wherever its pin centres lay on an M5 track or 5 nm from one,
# and with none where they lay halfway between two tracks, in each of the
# four orientations. So each macro is moved sideways, by at most half an M5
# pitch, until the middle of its pin column lies halfway between two M5
# tracks, and its pins are checked to be on M4 tracks.

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]

proc ill_track_grid {block tech layer axis} {
  set grid [$block findTrackGrid [$tech findLayer $layer]]
  set lines [expr {$axis eq "x" ? [$grid getGridX] : [$grid getGridY]}]
  return [list [lindex $lines 0] [expr {[lindex $lines 1] - [lindex $lines 0]}]]
}

lassign [ill_track_grid $block $tech M5 x] m5_origin m5_pitch
lassign [ill_track_grid $block $tech M4 y] m4_origin m4_pitch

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
  # Move so that the pin centre is half an M5 pitch from the nearest track
  set centre [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
  set phase [expr {($centre - $m5_origin) % $m5_pitch}]
  set shift [expr {$m5_pitch / 2 - $phase}]
  # Check that the pin lies on an M4 track
  set middle [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
  if {($middle - $m4_origin) % $m4_pitch != 0} {
    puts "pnr: WARNING [$inst getName] has its pins off the M4 tracks"
  }
  if {$shift == 0} {
    continue
  }
  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "pnr: [[$inst getMaster] getName] [$inst getName] moved by $shift nm"
}
