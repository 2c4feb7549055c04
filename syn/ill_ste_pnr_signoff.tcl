# Sign-off figures of the routed engine

set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
puts "pnr: writing the sign-off figures to $signoff_file"

proc signoff_section {name} {
  upvar 1 signoff_file signoff_file
  set handle [open $signoff_file a]
  puts $handle "### report $name"
  close $handle
}

proc signoff_line {text} {
  upvar 1 signoff_file signoff_file
  set handle [open $signoff_file a]
  puts $handle $text
  close $handle
}

close [open $signoff_file w]

# Worst setup and hold path at each corner
foreach corner $::env(CORNERS) {
  signoff_section "setup $corner"
  report_checks -path_delay max -corner $corner -digits 1 >> $signoff_file
  signoff_section "hold $corner"
  report_checks -path_delay min -corner $corner -digits 1 >> $signoff_file
}

# Failing endpoints at either corner
signoff_section "failing setup"
report_checks -path_delay max -slack_max 0 -group_path_count 100 \
    -endpoint_path_count 1 -format end -digits 1 >> $signoff_file
signoff_section "failing hold"
report_checks -path_delay min -slack_max 0 -group_path_count 100 \
    -endpoint_path_count 1 -format end -digits 1 >> $signoff_file

# Area and utilization
signoff_section area
report_design_area >> $signoff_file

# Count cells by kind
# Fillers, decaps and taps carry no logic and are counted apart.
set block [ord::get_db_block]
set logic_cells 0
set physical_cells 0
set macro_cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macro_cells
  } elseif {[regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} {
    incr physical_cells
  } else {
    incr logic_cells
  }
}
signoff_section cells
signoff_line "logic cells $logic_cells"
signoff_line "macros $macro_cells"
signoff_line "physical cells $physical_cells"

# Count signal nets left without wires
set unrouted 0
set unrouted_names {}
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    if {[llength $unrouted_names] < 20} {
      lappend unrouted_names [$net getName]
    }
  }
}
signoff_section unrouted
signoff_line "unrouted nets $unrouted"
foreach name $unrouted_names {
  signoff_line "unrouted net $name"
}
signoff_section end
