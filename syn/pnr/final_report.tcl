# SLACK BY CORNER

set report [file join $::env(REPORTS_DIR) 6_corners.rpt]
set out [open $report w]
foreach corner $::env(CORNERS) {
  puts $out [format "corner %s setup_ws %.4f hold_ws %.4f" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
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
