# Module ports through layout
# Run after the synthesized netlist is read with its hierarchy, before the
# first step that changes it. The setting is stored in the design, so every
# later step gives the kept modules no new ports and keeps buffers, clock
# trees and hold repair to one side of each port.
puts "pnr: keeping the ports of the netlist's modules"
set_opt_config -keep_module_ports 1
