# Timing constraints of the plane-wave beamformer

# Times are in picoseconds, the unit of the ASAP7 cell libraries.
set clock_period 2780

# Port budgets
# The register bus and the memory bus are driven and captured by registers
# next to the beamformer. The 500 ps maximum (a little under a fifth of the
# period) covers their clock-to-output or setup time and the wire to the
# pins. The 50 ps minimum is the least time such a register holds its old
# value after the edge, and hold is repaired against it after placement.
set port_max_delay 500
set port_min_delay 50

# Clock
create_clock -name aclk -period $clock_period [get_ports aclk]

# Data inputs and outputs
set data_inputs [delete_from_list [all_inputs] [get_ports {aclk aresetn}]]
set_input_delay -max $port_max_delay -clock aclk $data_inputs
set_input_delay -min $port_min_delay -clock aclk $data_inputs
set_output_delay -max $port_max_delay -clock aclk [all_outputs]
set_output_delay -min $port_min_delay -clock aclk [all_outputs]

# Reset
# The synchronous reset reaches nearly every register and stays one
# unbuffered net until placement builds its tree, so a path from it timed
# before then would only show that net's load. It is cut here, and the reset
# tree must be timed after it is built.
set_input_delay -max $port_max_delay -clock aclk [get_ports aresetn]
set_input_delay -min $port_min_delay -clock aclk [get_ports aresetn]
set_false_path -from [get_ports aresetn]

# Design rules
# Nets are buffered to at most 16 loads, which keeps the timing read before
# placement close to what buffering after placement gives.
set_max_fanout 16 [current_design]
