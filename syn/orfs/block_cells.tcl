# Block instances as macro cells
# slang puts every parameter that a black-boxed block declares (the shared
# header's as well) on each instance, and a macro cell takes none, so we drop
# them. A block is laid out once, at the parameters of its own run, so first
# every instance must carry exactly those values in the block's parameter
# ports: the PNR_PARAMS recorded beside its abstract, or else the defaults.

# Parameter ports of a module and their defaults, from its source file
proc gsic_parameter_ports {module} {
  set file [file join $::env(GSIC_RTL_DIR) $module.v]
  set in [open $file r]
  set text [read $in]
  close $in
  regsub -all {//[^\n]*} $text {} text
  regsub -all {/\*.*?\*/} $text {} text

  set ports [dict create]
  if {![regexp -indices "module\\s+$module\\M\\s*(#\\s*\\()?" $text header]} {
    error "gsic: no module $module in $file"
  }
  if {![string match "*#*" [string range $text {*}$header]]} {
    return $ports
  }

  # Parameter list up to its closing parenthesis
  set depth 1
  set start [expr {[lindex $header 1] + 1}]
  for {set i $start} {$i < [string length $text] && $depth > 0} {incr i} {
    switch -- [string index $text $i] {
      ( { incr depth }
      ) { incr depth -1 }
    }
  }
  foreach item [split [string range $text $start [expr {$i - 2}]] ,] {
    if {[string trim $item] eq ""} {
      continue
    }
    if {![regexp {^\s*parameter\s+(?:(?:integer|signed|unsigned)\s+|\[[^]]*\]\s*)*(\w+)\s*=\s*(.*?)\s*$} $item -> name value]} {
      error "gsic: cannot read the parameter port '[string trim $item]' of $module"
    }
    dict set ports $name $value
  }
  return $ports
}

# Integer value of an RTLIL parameter, or the text as it is
proc gsic_parameter_value {value} {
  if {[regexp {^-?[0-9]+$} $value]} {
    return [expr {$value}]
  }
  if {[regexp {^[0-9]+'([01]+)$} $value -> bits]} {
    set number 0
    foreach bit [split $bits {}] {
      set number [expr {2 * $number + $bit}]
    }
    return $number
  }
  return $value
}

foreach block $::env(PNR_BLOCK) {
  set cells t:$block
  select -assert-min 1 $cells

  # Values the block was laid out with
  set expected [gsic_parameter_ports $block]
  set record [file join $::env(GSIC_BLOCK_DIR) $block.params]
  if {[file exists $record]} {
    set in [open $record r]
    set params [string trim [read $in]]
    close $in
  } elseif {[dict size $expected] > 0} {
    error "gsic: $block has parameter ports and no record of the parameters it was laid out with ($record)"
  } else {
    set params {}
  }
  dict for {name value} $params {
    if {![dict exists $expected $name]} {
      error "gsic: $block was laid out with $name, which is no parameter port of it"
    }
    dict set expected $name $value
  }
  dict for {name value} $expected {
    if {![regexp {^-?[0-9]+$} $value]} {
      error "gsic: cannot check $name of $block, whose value $value is no integer"
    }
  }

  # Values of every instance
  set text [tee -q -s result.string dump $cells]
  # Instance names repeat across modules, so each one is keyed by its count
  set instance ""
  set instances 0
  foreach line [split $text "\n"] {
    if {[regexp {^\s*cell \\(\S+) (\S+)} $line -> type name]} {
      set instance ""
      if {$type eq $block} {
        incr instances
        set instance "$instances $name"
        set seen($instance) {}
      }
    } elseif {$instance ne "" && [regexp {^\s*parameter (?:signed |real )*\\(\S+) (.+)$} $line -> name value]} {
      dict set seen($instance) $name [gsic_parameter_value [string trim $value]]
    }
  }
  if {$instances == 0} {
    error "gsic: no instance of $block in the dump"
  }
  foreach instance [array names seen] {
    dict for {name value} $expected {
      if {![dict exists $seen($instance) $name]} {
        error "gsic: instance $instance of $block has no parameter $name"
      }
      if {[dict get $seen($instance) $name] != $value} {
        error "gsic: instance $instance of $block has $name [dict get $seen($instance) $name], laid out with $value"
      }
    }
  }
  puts "gsic: $instances instances of $block at the parameters of its layout ($expected)"
  array unset seen

  foreach {line name} [regexp -all -inline -line {^\s*parameter (?:signed |real )*\\(\S+)} $text] {
    setparam -unset $name $cells
  }
}
