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
  # dropped on a pin from an M3 or M5 track reaches within the 72 nm that wide metal needs, and
  # the router left hundreds of spacing faults and shorts there. The M3 and M5 tracks repeat
  # every 144 nm, and a pin centred 132 nm into that period is crossed by neither, so it is
  # reached on M4 from outside. The bottom edge sits on a multiple of the row height and of the
  # M4 pitch, which keeps the pins on M4 tracks.
  set track_period 0.144
  set pin_phase 0.132
  set pin_half 0.012
  set y_step 2.16

  # The blockages of a pair's backs are wide metal on M1 to M4, so they either touch or keep
  # the 72 nm that wide metal needs. Touching is off the pin period, so they keep the gap.
  set back_gap 0.072

  # PLACEMENT
  # The left macro of a pair keeps its pins on the left, the right one is mirrored and sits
  # at the first aligned place clear of the back of the left one.
  for {set index 0} {$index < $count} {incr index} {
    set pair [expr {$index / 2}]
    set center_x [expr {$core_lx + ($pair % $columns + 0.5) * $cell_w}]
    set center_y [expr {$core_ly + ($pair / $columns + 0.5) * $cell_h}]
    set y [expr {round(($center_y - $macro_h / 2) / $y_step) * $y_step}]
    if {$index % 2 == 0} {
      set shift [expr {$pin_phase - $pin_half}]
      set x [expr {round(($center_x - $macro_w - $shift) / $track_period) * $track_period + $shift}]
      set orientation R0
      set back [expr {$x + $macro_w}]
    } else {
      set shift [expr {$pin_phase + $pin_half - $macro_w}]
      set x [expr {ceil(($back + $back_gap - $shift) / $track_period - 1e-6) * $track_period + $shift}]
      set orientation MY
    }
    place_macro -macro_name [[lindex $macros $index] getName] -location [list $x $y] \
      -orientation $orientation -exact
  }
}
