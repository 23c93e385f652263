# LIBRARIES, NETLIST AND CLOCK

foreach lib $::env(POWER_LIBS) {
  read_liberty $lib
}
read_verilog $::env(POWER_NETLIST)
link_design cbd_top
read_sdc $::env(POWER_SDC)

# CLOCK PINS

# The netlist has no clock tree yet, so the clock port and each clock gate drive their whole domain
# from one pin, with transitions of several nanoseconds. OpenSTA caps the activity of a pin at the
# inverse of its transition, which would hold the clock far below its rate, so the clock pins of
# the cells and macros get the transition of a built tree instead. This must come before the
# activities are first evaluated.
set assumed_transition 0.2
set clock_pins [get_pins -hierarchical -quiet -filter "is_hierarchical == 0" \
  {*/CLK */GCLK */A_CLK */B_CLK}]
set_assigned_transition -rise -fall $assumed_transition $clock_pins
puts "POWER clock_pins [llength $clock_pins]"

# ACTIVITY

read_vcd -scope $::env(POWER_SCOPE) $::env(POWER_VCD)

# DESIGN REPORT

report_power -digits 4

puts "POWER annotation begin"
report_activity_annotation
puts "POWER annotation end"

# A pin whose activity sits at the cap of its transition lost part of its dump activity
set leaf_cells [get_cells -hierarchical -filter "is_hierarchical == 0" *]
set capped 0
foreach pin [get_pins -of_objects $leaf_cells] {
  lassign [get_property $pin activity] density duty origin
  if {$density <= 0.0} {
    continue
  }
  set slew [expr {min([get_property $pin slew_max_rise], [get_property $pin slew_max_fall])}]
  if {$slew > 0.0 && $density * $slew * 1e-9 >= 0.999} {
    incr capped
    if {$capped <= 10} {
      puts "POWER capped [get_full_name $pin] $density $slew"
    }
  }
}
puts "POWER capped_pins $capped"

# BREAKDOWN BY UNIT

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

set unit_of [dict create]
foreach inst [get_cells -filter "is_hierarchical == 1" *] {
  dict set unit_of [get_full_name $inst] [get_property $inst ref_name]
}

set scene [sta::cmd_scene]
set classes {clock sequential combinational macro}
set sums [dict create]
set cells 0
foreach inst $leaf_cells {
  set name [get_full_name $inst]
  set unit cbd_top
  set slash [string first / $name]
  if {$slash > 0 && [dict exists $unit_of [string range $name 0 [expr {$slash - 1}]]]} {
    set unit [dict get $unit_of [string range $name 0 [expr {$slash - 1}]]]
  }
  set key "$unit [cell_class [get_property $inst ref_name]]"
  set total [lindex [sta::instance_power $inst $scene] 3]
  dict set sums $key [expr {[dict exists $sums $key] ? [dict get $sums $key] + $total : $total}]
  incr cells
}

puts "POWER cells $cells"
foreach unit [lsort -unique [lmap key [dict keys $sums] {lindex $key 0}]] {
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
