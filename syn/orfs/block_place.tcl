# Block macros of a unit along the bottom and top edges of the core
#
# The macro placer had not placed the three blocks of gsic_rd after half an
# hour of breaking its flat netlist into clusters, so we place them here.
# Blocks go in PNR_BLOCK order along the bottom edge, the first in the left
# corner and the last in the right, and those that do not fit there go along
# the top edge from the right corner.

source [file join $::env(GSIC_ORFS_DIR) macro_apart.tcl]

proc gsic_place_blocks {} {
  set dbu [[ord::get_db_block] getDbUnitsPerMicron]
  set core [[ord::get_db_block] getCoreArea]
  lassign [list [$core xMin] [$core yMin] [$core xMax] [$core yMax]] core_x0 core_y0 core_x1 core_y1

  # Blocks keep two halos apart
  lassign [lmap halo $::env(MACRO_PLACE_HALO) {expr {2 * round($halo * $dbu)}}] gap_x gap_y

  # Block instances in PNR_BLOCK order
  set macros {}
  foreach name $::env(PNR_BLOCK) {
    foreach inst [find_macros] {
      if {[[$inst getMaster] getName] eq $name} {
        lappend macros $inst
      }
    }
  }
  if {[llength $macros] != [llength [find_macros]]} {
    error "gsic: [llength [find_macros]] macros, of which [llength $macros] are blocks of PNR_BLOCK"
  }

  # place_macro moves a macro by up to one pin track to put its pins on the
  # tracks, so the right and top edges keep the widest pitch of the pin
  # layers free.
  set snap 0
  foreach inst $macros {
    foreach mterm [[$inst getMaster] getMTerms] {
      foreach mpin [$mterm getMPins] {
        foreach box [$mpin getGeometry] {
          set layer [$box getTechLayer]
          if {$layer ne "NULL" && [$layer getType] eq "ROUTING"} {
            set snap [expr {max($snap, [$layer getPitch])}]
          }
        }
      }
    }
  }
  set x_max [expr {$core_x1 - $snap}]
  set y_max [expr {$core_y1 - $snap}]

  # Bottom row, and the top row for the rest
  set sites {}
  set bottom {}
  set top {}
  set width 0
  foreach inst $macros {
    set next [expr {$width + [[$inst getMaster] getWidth] + ([llength $bottom] > 0 ? $gap_x : 0)}]
    if {[llength $top] == 0 && $next <= $x_max - $core_x0} {
      lappend bottom $inst
      set width $next
    } else {
      lappend top $inst
    }
  }

  # The bottom row spreads its spare width over the gaps between its blocks
  set spare [expr {$x_max - $core_x0 - $width}]
  set gaps [expr {max([llength $bottom] - 1, 1)}]
  set x $core_x0
  set bottom_height 0
  foreach inst $bottom {
    set master [$inst getMaster]
    lappend sites [list $inst $x $core_y0]
    set x [expr {$x + [$master getWidth] + $gap_x + $spare / $gaps}]
    set bottom_height [expr {max($bottom_height, [$master getHeight])}]
  }
  set x $x_max
  foreach inst $top {
    set master [$inst getMaster]
    set x [expr {$x - [$master getWidth]}]
    set y [expr {$y_max - [$master getHeight]}]
    if {$x < $core_x0 || $y < $core_y0 + $bottom_height + $gap_y} {
      error "gsic: block [$inst getName] does not fit beside the others"
    }
    lappend sites [list $inst $x $y]
    set x [expr {$x - $gap_x}]
  }

  foreach site $sites {
    lassign $site inst x y
    place_macro -macro_name [$inst getName] \
      -location [list [expr {$x / double($dbu)}] [expr {$y / double($dbu)}]] -orientation R0
    puts [format "gsic block: %s at %.2f %.2f" [$inst getName] [expr {$x / double($dbu)}] \
      [expr {$y / double($dbu)}]]
  }

  # Placed inside the core and apart
  gsic_check_macros_apart $macros $gap_x $gap_y
}

gsic_place_blocks
