# Die, cells and macro placement of a unit after the floorplan stage
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_floorplan.odb 2_floorplan.sdc

set report_file $::env(REPORTS_DIR)/gsic_floorplan.txt
set out [open $report_file w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

proc gsic_um {value} {
  upvar dbu dbu
  return [format "%.2f" [expr {double($value) / $dbu}]]
}

# Cells and macros, tap cells left out
set cells 0
set macros {}
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if {$type eq "BLOCK"} {
    lappend macros $inst
  } elseif {![string match "CORE_*" $type] || $type eq "CORE"} {
    if {![string match "ENDCAP*" $type]} {
      incr cells
    }
  }
}
puts $out "cells $cells"
puts $out "macros [llength $macros]"

# Die and core outlines, in um
set die [$block getDieArea]
set core [$block getCoreArea]
puts $out "die_um [gsic_um [$die dx]] x [gsic_um [$die dy]]"
puts $out "core_um [gsic_um [$core dx]] x [gsic_um [$core dy]]"
puts $out "ports [llength [$block getBTerms]]"

# Supply vias of the power grid, per supply net
set vias {}
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND}} {
    continue
  }
  foreach swire [$net getSWires] {
    foreach sbox [$swire getWires] {
      if {[$sbox isVia]} {
        lappend vias [list [$net getName] [$sbox xMin] [$sbox yMin] [$sbox xMax] [$sbox yMax]]
      }
    }
  }
}

# Every macro must be placed inside the core, apart from the others, and
# reached by a via of each supply net
set faults 0
set boxes {}
foreach inst [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros] {
  set box [$inst getBBox]
  lassign [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]] x0 y0 x1 y1
  set status [$inst getPlacementStatus]
  set inside [expr {$x0 >= [$core xMin] && $y0 >= [$core yMin] && $x1 <= [$core xMax] && $y1 <= [$core yMax]}]
  set overlaps 0
  foreach other $boxes {
    lassign $other ox0 oy0 ox1 oy1
    if {$x0 < $ox1 && $ox0 < $x1 && $y0 < $oy1 && $oy0 < $y1} {
      incr overlaps
    }
  }
  lappend boxes [list $x0 $y0 $x1 $y1]
  set supplied [dict create]
  foreach via $vias {
    lassign $via net vx0 vy0 vx1 vy1
    if {$vx0 >= $x0 && $vy0 >= $y0 && $vx1 <= $x1 && $vy1 <= $y1} {
      dict incr supplied $net
    }
  }
  if {$status in {NONE UNPLACED} || !$inside || $overlaps > 0 || [dict size $supplied] < 2} {
    incr faults
  }
  puts $out [format "macro %s %s at %s %s %s %s inside %d overlaps %d supply_vias %s" \
    [$inst getName] [[$inst getMaster] getName] [gsic_um $x0] [gsic_um $y0] \
    [$inst getOrient] $status $inside $overlaps [expr {[dict size $supplied] ? $supplied : "none"}]]
}
puts $out "macro_faults $faults"
close $out

set out [open $report_file a]
if {$faults == 0} {
  puts $out "placed $::env(DESIGN_NAME)"
} else {
  puts $out "FAIL $::env(DESIGN_NAME): $faults macros unplaced, outside the core, overlapping or without supply"
}
close $out
puts "gsic floorplan: see $report_file"
