# Block instances as macro cells, checked against the run of each block

# Parameters of a block's run, as name and value pairs. A run made before the
# record existed counts as one at the defaults, which holds only for a block
# without parameter ports.
proc gsic_block_params {block} {
  set record [file join $::env(GSIC_BLOCK_DIR) $block.params]
  if {[file exists $record]} {
    set in [open $record r]
    set params [string trim [read $in]]
    close $in
    if {[llength $params] % 2 != 0} {
      error "gsic: parameters of the $block run are not name and value pairs: $params"
    }
    return $params
  }

  set source [file join $::env(GSIC_BLOCK_DIR) $block.rtl $block.v]
  set in [open $source r]
  set text [read $in]
  close $in
  if {[regexp "\\mmodule\\s+$block\\s*#" $text]} {
    error "gsic: $block has parameter ports and its run no record of its parameters ($record)"
  }
  return {}
}

# Parameters of every cell in a selection, as a list of cell name and a
# dict of parameter and value in RTLIL form. A partial dump leaves out the
# module names, so two cells of one name in different modules stay apart.
proc gsic_cell_params {selection} {
  set cells {}
  foreach line [split [tee -q -s result.string dump $selection] "\n"] {
    if {[regexp {^\s*cell \S+ (\S+)\s*$} $line -> name]} {
      lappend cells $name [dict create]
    } elseif {[llength $cells] > 0 && [regexp {^\s*parameter (?:signed |real )*\\(\S+) (.+?)\s*$} $line -> name value]} {
      lset cells end [dict replace [lindex $cells end] $name $value]
    }
  }
  return $cells
}

# Integer value of an RTLIL parameter, or the text as it is
proc gsic_parameter_value {value} {
  if {[regexp {^[0-9]+'([01]+)$} $value -> bits]} {
    set number 0
    foreach bit [split $bits {}] {
      set number [expr {2 * $number + $bit}]
    }
    return $number
  }
  return $value
}

# Ports of a module, one RTLIL wire declaration each without the port number,
# sorted
proc gsic_ports {module} {
  set ports {}
  foreach line [split [tee -q -s result.string dump =$module/x:*] "\n"] {
    if {[regexp {^\s*wire (.*)$} $line -> declaration]} {
      regsub {\m(input|output|inout) \d+\M} $declaration {\1} declaration
      lappend ports [string trim $declaration]
    }
  }
  if {[llength $ports] == 0} {
    error "gsic: no ports of $module"
  }
  return [lsort $ports]
}

# Parameters and ports of one instance of the block elaborated alone from the
# RTL of its run, as a list of the two
proc gsic_block_reference {block params} {
  set rtl [file join $::env(GSIC_BLOCK_DIR) $block.rtl]
  set overrides [lmap {name value} $params {format ".%s(%s)" $name $value}]
  set wrapper [file join $::env(OBJECTS_DIR) gsic_reference_$block.v]
  set out [open $wrapper w]
  puts $out "module gsic_reference;"
  if {[llength $overrides] > 0} {
    puts $out "  $block #([join $overrides {, }]) u_block ();"
  } else {
    puts $out "  $block u_block ();"
  }
  puts $out "endmodule"
  close $out

  # The reference is read beside the library cells only, which slang
  # black-boxes as in the flow's own read.
  design -push-copy
  delete =* =A:liberty_cell %d
  set slang_args [list -D SYNTHESIS --compat=vcs --ignore-assertions --top gsic_reference \
    -I$rtl {*}[env_var_or_empty VERILOG_DEFINES] $wrapper -y $rtl --libext .v \
    --blackboxed-module $block]
  foreach cell [get_liberty_cell_names] {
    lappend slang_args --blackboxed-module $cell
  }
  read_slang {*}$slang_args
  set cells [gsic_cell_params t:$block]
  set ports [gsic_ports $block]
  design -pop

  if {[llength $cells] != 2} {
    error "gsic: the reference elaboration of $block has [expr {[llength $cells] / 2}] instances"
  }
  set expected [lindex $cells 1]

  # slang takes an override of a parameter that a black box lacks without a
  # word, so every recorded value must show in the reference.
  foreach {name value} $params {
    if {![dict exists $expected $name]} {
      error "gsic: the $block run was laid out with $name, which $block does not have"
    }
    if {![regexp {^-?[0-9]+$} $value]} {
      error "gsic: the $block run was laid out with $name $value, which is no integer"
    }
    if {[gsic_parameter_value [dict get $expected $name]] != $value} {
      error "gsic: the reference of $block has $name [dict get $expected $name], not the recorded $value"
    }
  }
  return [list $expected $ports]
}

# A block is laid out once, from its own copy of the RTL and at the
# parameters of its run, which make pnr-hier leaves in GSIC_BLOCK_DIR. Every
# instance must carry exactly the parameters of the reference, and the block's
# ports in the unit must be exactly the reference's. That stops an instance at
# other parameters than the layout, a block laid out at a default where the
# unit passes another value, and a block whose ports changed since its run.
foreach block $::env(PNR_BLOCK) {
  set cells t:$block
  select -assert-min 1 $cells

  set params [gsic_block_params $block]
  lassign [gsic_block_reference $block $params] expected block_ports

  foreach {instance actual} [gsic_cell_params $cells] {
    dict for {name value} $expected {
      if {![dict exists $actual $name]} {
        error "gsic: $instance carries no parameter $name of the $block run"
      }
      if {[dict get $actual $name] ne $value} {
        error "gsic: $instance has $name [dict get $actual $name], the $block macro was laid out at $value"
      }
    }
    dict for {name value} $actual {
      if {![dict exists $expected $name]} {
        error "gsic: $instance carries $name, which the $block run does not have"
      }
    }
  }

  set instance_ports [gsic_ports $block]
  if {$instance_ports ne $block_ports} {
    set differences {}
    foreach port $instance_ports {
      if {$port ni $block_ports} {
        lappend differences "instances: $port"
      }
    }
    foreach port $block_ports {
      if {$port ni $instance_ports} {
        lappend differences "macro: $port"
      }
    }
    error "gsic: the $block macro does not fit its instances\n[join $differences \n]"
  }
  puts "gsic: [llength [tee -q -s result.string select -list $cells]] instances of $block fit the macro laid out at ([expr {[llength $params] ? $params : {defaults}}])"

  # slang puts every parameter that a black-boxed block declares (the shared
  # header's as well) on each instance, and a macro cell takes none.
  dict for {name value} $expected {
    setparam -unset $name $cells
  }
}
