# ============================================================================
# reset_timing.tcl : time the reset once it is buffered
# ============================================================================

# The SDC cuts the reset until repair_design has built its buffer tree. From
# here on it is timed with the input delays that the SDC gives it.
unset_path_exceptions -from [get_ports rst_n]
puts "reset_timing: paths from rst_n are timed"
