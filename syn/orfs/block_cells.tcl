# Block instances as macro cells

# Parameters of a block's own run, as name and value pairs
proc gsic_block_params {block} {
  set file [open [file join $::env(GSIC_BLOCK_DIR) $block.params] r]
  set params [string trim [read $file]]
  close $file
  if {[llength $params] % 2 != 0} {
    error "gsic: parameters of $block are not name and value pairs: $params"
  }
  return $params
}

# Ports of a module as a sorted list of name, direction and width
proc gsic_ports {module} {
  set text [tee -q -s result.string dump =$module/x:*]
  set ports {}
  foreach {line width direction name} [regexp -all -inline -line \
    {^\s*wire (?:width (\d+) )?(input|output|inout) \d+ \\(\S+)\s*$} $text] {
    lappend ports [list $name $direction [expr {$width eq "" ? 1 : $width}]]
  }
  if {[llength $ports] == 0} {
    error "gsic: no ports of $module"
  }
  return [lsort $ports]
}

# Every instance must carry the values that the block was laid out at. The
# block is then elaborated again from the RTL of its run, at those values,
# and slang's black box, which has the ports of the instances, must have the
# same ports. That catches a block laid out at its default where the unit
# passes another value.
proc gsic_check_block {block params} {
  set text [tee -q -s result.string dump t:$block]
  foreach chunk [lrange [split [string map [list "\n  cell " "\x01"] $text] "\x01"] 1 end] {
    regexp {^\S+ (\S+)} $chunk -> instance
    foreach {name value} $params {
      if {![regexp -line "^\\s*parameter \\\\$name (\\S+)\\s*$" $chunk -> actual]} {
        error "gsic: $instance carries no parameter $name of the $block run"
      }
      if {$actual ne $value} {
        error "gsic: $instance has $name $actual, the $block macro was laid out at $value"
      }
    }
  }

  set rtl [file join $::env(GSIC_BLOCK_DIR) $block.rtl]
  set slang_args [list -D SYNTHESIS --compat=vcs --ignore-assertions --top $block \
    -I$rtl {*}[env_var_or_empty VERILOG_DEFINES] [file join $rtl $block.v] \
    -y $rtl --libext .v]
  foreach {name value} $params {
    lappend slang_args -G "$name=$value"
  }
  foreach cell [get_liberty_cell_names] {
    lappend slang_args --blackboxed-module $cell
  }

  # The block is read in place of the black box and the design then restored
  set instance_ports [gsic_ports $block]
  design -save gsic_unit
  delete =$block
  read_slang {*}$slang_args
  set block_ports [gsic_ports $block]
  design -load gsic_unit
  design -delete gsic_unit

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
  puts "gsic: [llength [tee -q -s result.string select -list t:$block]] instances of $block at ($params) fit the macro"
}

# slang puts every parameter that a black-boxed block declares (the shared
# header's as well) on each instance, and a macro cell takes none, so we drop
# them once checked.
foreach block $::env(PNR_BLOCK) {
  set cells t:$block
  select -assert-min 1 $cells
  gsic_check_block $block [gsic_block_params $block]

  set text [tee -q -s result.string dump $cells]
  foreach {line name} [regexp -all -inline -line {^\s*parameter \\(\S+)} $text] {
    setparam -unset $name $cells
  }
}
