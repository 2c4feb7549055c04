# Buffers held through global placement

# Release them, so that the timing repair of the later steps may resize them.
puts "pnr: releasing [llength $::ill_held_buffers] buffers held through global placement"
foreach inst $::ill_held_buffers {
  $inst setDoNotTouch 0
}
