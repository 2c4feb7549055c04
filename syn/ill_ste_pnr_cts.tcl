# Reset timing from the clock tree on

# Time the reset tree
# Placement has buffered the reset by now, so its paths are real and are
# repaired at both corners from this step to the end of the flow.
puts "pnr: timing the reset from aresetn"
unset_path_exceptions -from [get_ports aresetn]
