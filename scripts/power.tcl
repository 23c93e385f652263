# LIBRARIES, NETLIST AND CLOCK

foreach lib $::env(POWER_LIBS) {
  read_liberty $lib
}
read_verilog $::env(POWER_NETLIST)
link_design cbd_top
read_sdc $::env(POWER_SDC)

# GATED CLOCK NETS

# The netlist has no clock tree yet, so each clock gate drives its whole domain from one pin. The
# transition OpenSTA computes there caps the activity it allows on the net, which then holds the
# gated clock far below the clock rate. These nets get the transition of a built tree instead.
# This must come before the activities are first evaluated.
set assumed_transition 0.2
foreach cell [get_cells -quiet -filter "ref_name =~ sg13g2_*lgcp*" *] {
  foreach output [get_pins -quiet -of_objects $cell -filter "direction == output"] {
    set net [get_nets -quiet -of_objects $output]
    if {[llength $net] == 1} {
      set_assigned_transition -rise -fall $assumed_transition [get_pins -of_objects $net]
    }
  }
}

# ACTIVITY

# The mapping script gives densities in transitions per second, the unit OpenSTA keeps inside,
# so they go to the low-level commands without the user-unit scaling of set_power_activity.
set scene [sta::cmd_scene]
set missing 0
set annotated {}

proc power_pin {name density duty} {
  global missing
  set pin [sta::find_pin $name]
  if {$pin eq "" || $pin eq "NULL"} {
    incr missing
    if {$missing <= 10} {
      puts "POWER no pin $name"
    }
    return
  }
  sta::set_power_pin_activity $pin $density $duty
  lappend ::annotated [list $pin $density]
}

proc power_port {name density duty} {
  global missing
  set port [get_ports -quiet $name]
  if {[llength $port] != 1} {
    incr missing
    puts "POWER no port $name"
    return
  }
  sta::set_power_input_port_activity $port $density $duty
}

source $::env(POWER_ACTIVITY)
puts "POWER window_s $power_window_seconds"
puts "POWER missing_pins $missing"

# DESIGN REPORT

report_power -digits 4
# OpenSTA lowers an activity that its transition time cannot carry, and it never carries
# activity from a macro's clock to its outputs, so the read data of a macro keeps none. Pins that
# hold less activity than the dump are counted, the macro outputs apart.
set capped 0
set macro_outputs 0
foreach entry $annotated {
  lassign $entry pin density
  set applied [lindex [get_property $pin activity] 0]
  if {$applied < 0.99 * $density} {
    set ref [get_property [get_cells -of_objects $pin] ref_name]
    if {[string match "RM_IHPSG13*" $ref] && [get_property $pin direction] eq "output"} {
      incr macro_outputs
      continue
    }
    incr capped
    if {$capped <= 10} {
      puts "POWER capped [get_full_name $pin] $density $applied"
    }
  }
}
puts "POWER capped_pins $capped"
puts "POWER macro_outputs_without_activity $macro_outputs"

puts "POWER annotation begin"
report_activity_annotation
puts "POWER annotation end"

# BREAKDOWN BY UNIT

set unit_of [dict create]
set stream [open $::env(POWER_UNITS)]
while {[gets $stream line] >= 0} {
  dict set unit_of [lindex $line 0] [lindex $line 1]
}
close $stream

proc cell_class {ref} {
  if {[string match "sg13g2_*lgcp*" $ref]} {
    return clock
  }
  if {[string match "sg13g2_df*" $ref] || [string match "sg13g2_sdf*" $ref]
      || [string match "sg13g2_dl*" $ref]} {
    return sequential
  }
  if {[string match "RM_IHPSG13*" $ref]} {
    return macro
  }
  return combinational
}

set classes {clock sequential combinational macro}
set sums [dict create]
set cells 0
set unassigned 0
foreach inst [get_cells *] {
  set name [string map {\\/ /} [get_full_name $inst]]
  if {[dict exists $unit_of $name]} {
    set unit [dict get $unit_of $name]
  } else {
    set unit top
    incr unassigned
  }
  set class [cell_class [get_property $inst ref_name]]
  set total [lindex [sta::instance_power $inst $scene] 3]
  if {![dict exists $sums "$unit $class"]} {
    dict set sums "$unit $class" 0.0
  }
  dict set sums "$unit $class" [expr {[dict get $sums "$unit $class"] + $total}]
  incr cells
}

puts "POWER cells $cells"
puts "POWER cells_without_unit $unassigned"
set units [lsort -unique [lmap key [dict keys $sums] {lindex $key 0}]]
foreach unit $units {
  set row "POWER unit $unit"
  foreach class $classes {
    if {[dict exists $sums "$unit $class"]} {
      append row [format " %.6e" [dict get $sums "$unit $class"]]
    } else {
      append row " 0"
    }
  }
  puts $row
}
puts "POWER end"
