# RAM macros in columns along the bottom and top edges of the core

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set halo [ord::microns_to_dbu 2]
set channel [ord::microns_to_dbu 18]
set site_width [ord::microns_to_dbu 0.054]
set row_height [ord::microns_to_dbu 0.27]

# Pin edges go halfway between the M5 strap pairs of the platform's grid
# (pitch 5.4 um, offset 0.3 um from the core's left edge). Within about 1 um
# of a strap the register file's pins, 0.144 um apart, cannot all be reached.
set strap_pitch [ord::microns_to_dbu 5.4]
set pin_slot [expr {[$core xMin] + [ord::microns_to_dbu 3.096]}]

proc snap {value step} {
  return [expr {(($value + $step - 1) / $step) * $step}]
}

# Tallest first, then by name
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend macros [list [$master getHeight] [$master getWidth] [$inst getName]]
  }
}
set macros [lsort -index 2 $macros]
set macros [lsort -integer -decreasing -index 0 $macros]

# Columns: one tall RAM or a stack of short ones of one width
set columns {}
if {[llength $macros] > 0} {
  set column_height [lindex $macros 0 0]
  set column {}
  set stack_height 0
  foreach macro $macros {
    lassign $macro height width
    if {[llength $column] > 0 &&
        ($width != [lindex $column 0 1] || $stack_height + $height > $column_height)} {
      lappend columns $column
      set column {}
      set stack_height 0
    }
    lappend column $macro
    set stack_height [expr {$stack_height + $height + 2 * $halo}]
  }
  lappend columns $column
}

# We place the macros ourselves because the automatic placer left pin edges
# facing each other 2 um apart, where the router could not reach the pins.
# Each column is mirrored so that its pins face the channel on its right,
# which is wide enough for tapped rows. The first half of the columns stands
# on the bottom edge and the rest hangs from the top edge, so that the logic
# between them is reached from both sides.
set bottom_count [expr {([llength $columns] + 1) / 2}]
foreach band {bottom top} {
  if {$band eq "bottom"} {
    set band_columns [lrange $columns 0 [expr {$bottom_count - 1}]]
  } else {
    set band_columns [lrange $columns $bottom_count end]
  }
  set x [snap [expr {[$core xMin] + $halo}] $site_width]
  set previous_width 0

  foreach column $band_columns {
    set width [lindex $column 0 1]
    if {$previous_width > 0} {
      set x [snap [expr {$x + $previous_width + $channel}] $site_width]
    }
    set steps [expr {($x + $width - $pin_slot + $strap_pitch - 1) / $strap_pitch}]
    set x [expr {$pin_slot + $steps * $strap_pitch - $width}]
    if {$x + $width + $channel > [$core xMax]} {
      error "macro columns and their channels need more than the core width: lower CORE_UTILIZATION"
    }

    if {$band eq "bottom"} {
      set y [snap [expr {[$core yMin] + $halo}] $row_height]
    } else {
      set y [expr {(([$core yMax] - $halo) / $row_height) * $row_height}]
    }
    foreach macro $column {
      lassign $macro height width name
      if {$band eq "top"} {
        set y [expr {(($y - $height) / $row_height) * $row_height}]
      }
      place_macro -macro_name $name -orientation MY \
        -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]]

      # The router put the vias of adjacent register file pins, 0.144 um
      # apart, on the one M5 track at the pin edge, where their line ends
      # broke the keep-out rule. We block M5 from 0.1 um inside to 0.3 um
      # outside that edge, so the pins leave on M4 and the vias land in the halo.
      set inst [$block findInst $name]
      if {[string match fakeregfile* [[$inst getMaster] getName]]} {
        set box [$inst getBBox]
        set pin_edge [expr {double([$box xMax]) / $dbu}]
        create_obstruction -layer M5 -region [list [expr {$pin_edge - 0.1}] \
          [expr {double([$box yMin]) / $dbu}] [expr {$pin_edge + 0.3}] [expr {double([$box yMax]) / $dbu}]]
      }

      if {$band eq "bottom"} {
        set y [snap [expr {$y + $height + 2 * $halo}] $row_height]
      } else {
        set y [expr {$y - 2 * $halo}]
      }
    }
    set previous_width $width
  }
}
