# Layout constraints of the speckle-tracking engine

# Times are in picoseconds and capacitances in femtofarads, the units of the
# ASAP7 cell libraries.
set clock_period 2780

# Port budgets
# Both buses are driven and captured by registers next to the engine. The
# 500 ps maximum (a little under a fifth of the period) covers their
# clock-to-output or setup time and the wire to the pins. An input's 30 ps
# minimum is a little under the 37 ps that a small register takes from clock
# to output at the fast corner, so its old value is held at least that long
# after the edge. An output's -25 ps minimum holds it for 25 ps after the
# edge, the hold time of such a register at the slow corner, which is the
# longer of the two corners.
set port_max_delay 500
set port_min_input_delay 30
set port_min_output_delay -25

# Margins and port loads
# These values are the same in the synthesis constraints, so that synthesis
# and layout time the same thing.
# The setup uncertainty of 60 ps holds 30 ps of cycle-to-cycle jitter of the
# chip's clock at 360 MHz and 30 ps for variation along the clock tree, which
# the timing runs see without a derate. The hold uncertainty of 20 ps is for
# variation between branches of the tree only, because hold compares two
# paths from the same edge and sees no jitter.
# Each input is driven by a BUFx2, about the strength of the output of a
# small register next to the engine. Each output carries 4 fF, one register
# input (0.5 fF) and about 20 um of wire at the platform's 0.17 fF per um.
set setup_uncertainty 60
set hold_uncertainty 20
set port_driver BUFx2_ASAP7_75t_R
set port_load 4

# Clock
create_clock -name aclk -period $clock_period [get_ports aclk]
set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold $hold_uncertainty [all_clocks]

# Port drivers and loads
set_driving_cell -lib_cell $port_driver -pin Y [all_inputs]
set_load $port_load [all_outputs]

# Clock of the registers next to the engine
# They hang on the same clock tree as the engine's own registers, so their
# edge comes one tree latency after the edge at the aclk pin. The port
# budgets therefore count from the clock at one of the engine's registers,
# the read-address ready of the register slave, through -reference_pin.
# From clock tree synthesis on, that is the tree's own latency at each
# corner, and before it the ideal edge, as at every other register. A source
# latency on aclk would not do, because the timer adds it to the port
# delays as well as to the registers, and one fixed latency on a virtual
# clock would fit only one corner.
set reference_pin [get_pins {u_top/u_regs/ar_ready_reg*/CLK}]

# Data inputs and outputs
set data_inputs [delete_from_list [all_inputs] [get_ports {aclk aresetn}]]
set_input_delay -max $port_max_delay -clock aclk -reference_pin $reference_pin $data_inputs
set_input_delay -min $port_min_input_delay -clock aclk -reference_pin $reference_pin $data_inputs
set_output_delay -max $port_max_delay -clock aclk -reference_pin $reference_pin [all_outputs]
set_output_delay -min $port_min_output_delay -clock aclk -reference_pin $reference_pin [all_outputs]

# Reset
# The synchronous reset reaches nearly every register and is one unbuffered
# net until placement builds its tree, so its paths are cut until then to
# keep that single net from steering placement. The hook run before clock
# tree synthesis removes this exception, and every later step times and
# repairs the reset at both corners.
set_input_delay -max $port_max_delay -clock aclk -reference_pin $reference_pin [get_ports aresetn]
set_input_delay -min $port_min_input_delay -clock aclk -reference_pin $reference_pin [get_ports aresetn]
set_false_path -from [get_ports aresetn]

# Design rules
set_max_fanout 16 [current_design]
