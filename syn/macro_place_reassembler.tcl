# the 16 buffer macros in two rows of four back-to-back pairs with their pins outward, and a
# channel of standard-cell rows beside every pin side. the macro placer had packed them along the
# core edge with their pins facing the next macro's halo, where the hold buffers of the write
# data found no row within the legal displacement. a pair holds the two macros of one buffer,
# and the line buffer of an engine sits below its replay buffer.
set site_x 0.054
set row_y 0.27
set width 8.36
set halo 2.0
set edge_channel 6.0
set pair_channel 8.0
set core [[ord::get_db_block] getCoreArea]
set core_x [expr {[$core xMin] / 1000.0}]
set core_y [expr {[$core yMin] / 1000.0}]
set pair_pitch [expr {2 * $width + 4 * $halo + $pair_channel}]
set row_offset {8.0 65.6}

proc snap {origin offset pitch} {
  return [expr {$origin + ceil($offset / $pitch - 1e-6) * $pitch}]
}

foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  regexp {g_buffer\\?\[([0-9]+)\\?\].*g_row\\?\[([0-9]+)\\?\]} [$inst getName] match buffer half
  set engine [expr {$buffer % 4}]
  set context [expr {$buffer / 4}]
  set offset_x [expr {$edge_channel + $halo + $engine * $pair_pitch + $half * ($width + 2 * $halo)}]
  set x [snap $core_x $offset_x $site_x]
  set y [snap $core_y [lindex $row_offset $context] $row_y]
  set orientation [expr {$half == 0 ? "R0" : "MY"}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
}
