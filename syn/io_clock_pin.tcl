# the clock pin at the middle of the bottom edge. the pin placer puts it near a corner, and its
# long wire to the clock tree's root adds to the clock latency that the hold repair must match on
# every input path.
set die [[ord::get_db_block] getDieArea]
set middle [expr {([$die xMin] + [$die xMax]) / 2000.0}]
set_io_pin_constraint -pin_names clk -region bottom:[expr {$middle - 2}]-[expr {$middle + 2}]
