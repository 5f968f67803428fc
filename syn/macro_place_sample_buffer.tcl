# the 14 sample macros in two rows of seven, with channels of standard-cell rows between them and
# along the core edge. the macro placer had put one row on the core edge, where the clock tree's
# leaf buffer at the macros' clock pins found no row within its legal displacement.
set pitch_x 41.25
set origin_x 10.0
set row_y {15.0 130.0}
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  regexp {g_row\\?\[([0-9]+)\\?\]} [$inst getName] match index
  set column [expr {$index % 7}]
  set row [expr {$index / 7}]
  place_macro -macro_name [$inst getName] \
    -location [list [expr {$origin_x + $column * $pitch_x}] [lindex $row_y $row]] -orientation R0
}
