# SLACK BY CORNER

set report [file join $::env(REPORTS_DIR) 6_corners.rpt]
set out [open $report w]
foreach corner $::env(CORNERS) {
  puts $out [format "corner %s setup_ws %.4f hold_ws %.4f" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
}

# CLOCKED REGISTERS AND CONSTRAINED ENDPOINTS

# Worst slack passes a unit in which a register has no clock or an endpoint no required time,
# because such paths are never timed. The unclocked registers are counted twice, by check_setup
# and from every register clock pin, and the summary fails when the two differ or when the counts
# disagree with the result of check_setup.
with_output_to_variable check_text {
  set check_clean [check_setup -verbose -no_clock -unconstrained_endpoints]
}
set unclocked 0
set unconstrained 0
set listing [open [file join $::env(REPORTS_DIR) 6_unclocked.rpt] w]
foreach line [split $check_text "\n"] {
  if {[string trim $line] eq ""} {
    continue
  }
  puts $listing $line
  if {[string index $line 0] eq " "} {
    continue
  }
  if {[regexp {There (?:is|are) (\d+) unclocked register} $line -> count]} {
    set unclocked $count
  } elseif {[regexp {There (?:is|are) (\d+) unconstrained endpoint} $line -> count]} {
    set unconstrained $count
  } else {
    puts $out "timing_check_unknown $line"
  }
}
close $listing
puts $out "check_setup unclocked_registers $unclocked unconstrained_endpoints $unconstrained clean $check_clean"

set clock_pins [all_registers -clock_pins]
set no_clock 0
foreach pin $clock_pins {
  if {[llength [get_property $pin clocks]] == 0} {
    incr no_clock
  }
}
puts $out "registers [llength $clock_pins] unclocked $no_clock"

# CLOCK TREES

# Each clock port is followed through buffers, inverters and clock gates to the register and
# memory clock pins it reaches. The widest net is the largest number of loads on one net of the
# tree, which stays in the hundreds where no tree was built. Placement buffers a net that carries
# no clock as it would data, so the nets that the clock tree step marked as clock nets are
# counted apart.
proc clock_tree {root} {
  set sinks 0
  set buffers 0
  set gates 0
  set others 0
  set widest 0
  set nets 0
  set clock_nets 0
  set queue [get_nets $root]
  array set seen {}
  while {[llength $queue]} {
    set net [lindex $queue 0]
    set queue [lrange $queue 1 end]
    set name [get_full_name $net]
    if {[info exists seen($name)]} {
      continue
    }
    set seen($name) 1
    incr nets
    if {[[sta::sta_to_db_net $net] getSigType] eq "CLOCK"} {
      incr clock_nets
    }
    set loads [get_pins -quiet -of_objects $net -filter "direction == input"]
    set widest [expr {max($widest, [llength $loads])}]
    foreach pin $loads {
      set cell [get_cells -of_objects $pin]
      set lib_cell [get_lib_cells -of_objects $cell]
      if {[get_property $pin is_register_clock] || [get_property $lib_cell is_memory]} {
        incr sinks
        continue
      }
      if {[get_property $lib_cell is_buffer] || [get_property $lib_cell is_inverter]} {
        incr buffers
      } elseif {[get_property $pin is_clock]} {
        incr gates
      } else {
        incr others
        continue
      }
      foreach output [get_pins -quiet -of_objects $cell -filter "direction == output"] {
        lappend queue {*}[get_nets -quiet -of_objects $output]
      }
    }
  }
  return [format "sinks %d buffers %d gates %d others %d widest %d nets %d clock_nets %d" \
    $sinks $buffers $gates $others $widest $nets $clock_nets]
}

set block [ord::get_db_block]
foreach port {clk_i free_clk_i} {
  set bterm [$block findBTerm $port]
  if {$bterm eq "NULL"} {
    continue
  }
  set clock_names {}
  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      if {[get_full_name $source] eq $port} {
        lappend clock_names [get_name $clock]
      }
    }
  }
  if {$clock_names eq ""} {
    set clock_names none
  }
  # An input that the netlist leaves unconnected has no net (free_clk_i of the frame sync).
  if {[$bterm getNet] eq "NULL"} {
    set tree unconnected
  } else {
    set tree [clock_tree [[$bterm getNet] getName]]
  }
  puts $out "clock_port $port clock [join $clock_names ,] $tree"
}

# ROUTED NETS

# A signal net with two or more pins must hold wires after the router. Nets of one pin, power
# and ground are left out.
set block [ord::get_db_block]
set signal 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts $out "unrouted [$net getName]"
  }
}
puts $out "nets signal $signal unrouted $unrouted"

# CELLS

set cells 0
set area 0.0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP}} {
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  if {[$master isBlock]} {
    incr macros
  }
}
puts $out [format "cells %d macros %d area_um2 %.1f" $cells $macros $area]
close $out

# WORST PATHS

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set paths [file join $::env(REPORTS_DIR) 6_paths_${corner}_${delay}.rpt]
    report_checks -path_delay $delay -corner $corner -group_path_count 20 -endpoint_path_count 1 > $paths
  }
}
