# Register file macros in back-to-back pairs, spread over the core with every pin edge inward

# Every pin of the macro sits on its left edge. Pairs put their backs together, so each pin
# edge faces an open channel of standard cells and never the core boundary or another pin edge.
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($micron)}]
set core_ly [expr {[$core yMin] / double($micron)}]
set core_w [expr {[$core dx] / double($micron)}]
set core_h [expr {[$core dy] / double($micron)}]

set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} [find_macros]]
set count [llength $macros]

if {$count > 0} {
  set master [[lindex $macros 0] getMaster]
  set macro_w [expr {[$master getWidth] / double($micron)}]
  set macro_h [expr {[$master getHeight] / double($micron)}]

  # GRID OF PAIRS
  set pairs [expr {($count + 1) / 2}]
  set columns [expr {int(ceil(sqrt($pairs)))}]
  set rows [expr {($pairs + $columns - 1) / $columns}]
  set cell_w [expr {$core_w / $columns}]
  set cell_h [expr {$core_h / $rows}]
  if {$cell_w < 2 * $macro_w || $cell_h < $macro_h} {
    error "macro_place: $count macros do not fit a core of $core_w by $core_h um"
  }

  # TRACK ALIGNMENT
  # The pins are 24 nm stubs on M4 with the macro's wide M4 blockage 76 nm inside them. A via
  # dropped on a pin reaches within the 72 nm that wide metal needs, and all the pins of one
  # edge then share one M5 track, so the router left hundreds of spacing faults and shorts
  # there. Each macro is placed with its pins midway between two M5 tracks, so they are reached
  # on M4 from outside, and with its bottom edge on a multiple of the row height and of the M4
  # pitch, which keeps the pins on M4 tracks.
  set m5_pitch 0.048
  set m5_offset 0.012
  set pin_half 0.012
  set y_step 2.16

  # PLACEMENT
  # The left macro of a pair keeps its pins on the left, the right one is mirrored and sits
  # at the first aligned place past the back of the left one.
  for {set index 0} {$index < $count} {incr index} {
    set pair [expr {$index / 2}]
    set center_x [expr {$core_lx + ($pair % $columns + 0.5) * $cell_w}]
    set center_y [expr {$core_ly + ($pair / $columns + 0.5) * $cell_h}]
    set y [expr {round(($center_y - $macro_h / 2) / $y_step) * $y_step}]
    if {$index % 2 == 0} {
      set shift [expr {$m5_offset - $pin_half + $m5_pitch / 2}]
      set x [expr {round(($center_x - $macro_w - $shift) / $m5_pitch) * $m5_pitch + $shift}]
      set orientation R0
      set back [expr {$x + $macro_w}]
    } else {
      set shift [expr {$m5_offset + $pin_half + $m5_pitch / 2 - $macro_w}]
      set x [expr {ceil(($back - $shift) / $m5_pitch - 1e-6) * $m5_pitch + $shift}]
      set orientation MY
    }
    place_macro -macro_name [[lindex $macros $index] getName] -location [list $x $y] \
      -orientation $orientation -exact
  }
}
