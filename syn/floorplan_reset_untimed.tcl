# the reset reaches every flop through one unbuffered net until placement buffers it, so its
# paths are left out of the floorplan's timing repair. floorplan_reset_timed.tcl removes the
# exception before the floorplan writes its sdc, and every later stage times the reset.
# the survivor unit has no reset
if { [llength [get_ports -quiet rst_n]] > 0 } {
  set_false_path -from [get_ports rst_n]
}
