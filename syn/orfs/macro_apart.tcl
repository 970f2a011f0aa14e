# Check of a macro placement: every macro inside the core, and no two closer
# than gap_x and gap_y (in dbu) to each other
proc gsic_check_macros_apart {macros gap_x gap_y} {
  set core [[ord::get_db_block] getCoreArea]
  set boxes {}
  foreach inst $macros {
    set box [$inst getBBox]
    set edges [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
    lassign $edges x0 y0 x1 y1
    if {$x0 < [$core xMin] || $y0 < [$core yMin] || $x1 > [$core xMax] || $y1 > [$core yMax]} {
      error "gsic: [$inst getName] is placed outside the core"
    }
    foreach other $boxes {
      lassign $other name ox0 oy0 ox1 oy1
      if {$x0 < $ox1 + $gap_x && $ox0 < $x1 + $gap_x && $y0 < $oy1 + $gap_y && $oy0 < $y1 + $gap_y} {
        error "gsic: [$inst getName] overlaps $name or is too close to it"
      }
    }
    lappend boxes [list [$inst getName] {*}$edges]
  }
}
