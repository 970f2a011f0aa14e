# Clock insertion on the propagated tree, read from OpenSTA's own reports

# Text of one report command
proc gsic_report_text {args} {
  sta::redirect_string_begin
  set failed [catch {uplevel 1 $args} message]
  set text [sta::redirect_string_end]
  if {$failed} {
    error $message
  }
  return $text
}

# Least and greatest rising-edge insertion over every sink at one corner, in
# ps, as a dict of min, min_pin, max and max_pin. The least comes from the
# early (hold) analysis and the greatest from the late one.
proc gsic_clock_insertion {scene} {
  set text [gsic_report_text report_clock_latency -clocks core_clock \
    -scenes $scene -digits 3]
  set rise [lindex [split [string map {"fall -> fall" "\x01"} $text] "\x01"] 0]
  set insertion [dict create]
  foreach line [split $rise "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s{2,}network latency (\S+)\s*$} $line -> value pin]} {
      dict set insertion min $value
      dict set insertion min_pin $pin
    } elseif {[regexp {^\s*(-?[0-9.]+) network latency (\S+)\s*$} $line -> value pin]} {
      dict set insertion max $value
      dict set insertion max_pin $pin
    }
  }
  if {![string match "*rise -> rise*" $rise] || [dict size $insertion] != 4} {
    error "gsic: no propagated insertion of core_clock at $scene:\n$text"
  }
  return $insertion
}

# Early and late rising-edge clock arrival at one pin and corner, in ps
proc gsic_clock_arrival {pin scene} {
  set text [gsic_report_text report_arrival -scene $scene -digits 3 $pin]
  if {![regexp {\(core_clock \^\) r (-?[0-9.]+):(-?[0-9.]+)} $text -> early late]} {
    error "gsic: no core_clock arrival at $pin at $scene:\n$text"
  }
  return [list $early $late]
}

# Least and greatest early arrival over the clock pins of the unit's own
# registers and RAM macros at one corner, block macros left out, in the
# dict form of gsic_clock_insertion. A block's pin is no sink of ours: its
# flops sit behind its own tree (min_clock_tree_path in its Liberty), and the
# clock tree stage brings the pin in early by that much.
proc gsic_sink_insertion {scene blocks} {
  set insertion [dict create]
  foreach pin [all_registers -clock_pins] {
    if {[get_property [get_cells -of_objects $pin] ref_name] in $blocks} {
      continue
    }
    set early [lindex [gsic_clock_arrival [get_full_name $pin] $scene] 0]
    if {![dict exists $insertion min] || $early < [dict get $insertion min]} {
      dict set insertion min $early
      dict set insertion min_pin [get_full_name $pin]
    }
    if {![dict exists $insertion max] || $early > [dict get $insertion max]} {
      dict set insertion max $early
      dict set insertion max_pin [get_full_name $pin]
    }
  }
  if {[dict size $insertion] != 4} {
    error "gsic: no sink of core_clock outside $blocks at $scene"
  }
  return $insertion
}

# Least insertion over every sink at one corner with the blocks' own trees
# counted, in ps, and the pin whose network latency it starts from
proc gsic_internal_insertion {scene} {
  set text [gsic_report_text report_clock_latency -clocks core_clock \
    -scenes $scene -include_internal_latency -digits 3]
  set rise [lindex [split [string map {"fall -> fall" "\x01"} $text] "\x01"] 0]
  set pin ""
  set total ""
  foreach line [split $rise "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s{2,}network latency (\S+)\s*$} $line -> value name]} {
      set pin $name
    } elseif {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency\s*$} $line -> value]} {
      set total $value
    }
  }
  if {$pin eq "" || $total eq ""} {
    error "gsic: no internal insertion of core_clock at $scene:\n$text"
  }
  return [list $total $pin]
}
