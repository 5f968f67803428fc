# the clock enters at the middle of the left edge, half a die from the root of its tree
set die [ord::get_die_area]
set middle [expr {([lindex $die 1] + [lindex $die 3]) / 2.0}]
set_io_pin_constraint -pin_names clk -region left:[expr {$middle - 1}]-[expr {$middle + 1}]
