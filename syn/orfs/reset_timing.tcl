# Reset timing around the floorplan repair
# rst_n reaches every control flop and stays unbuffered until placement, so we
# take it out of timing while the floorplan repairs setup, then put it back
# before the floorplan constraints are written for the later stages.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] == 0} {
  return
}
if {[info exists ::gsic_reset_untimed]} {
  unset_path_exceptions -from $reset_port
  unset ::gsic_reset_untimed
} else {
  set_false_path -from $reset_port
  set ::gsic_reset_untimed 1
}
