# Synthesis of the top level by gatesyn, with reports for tools/synth_report.py.
# Words: name=value pairs for top, rtl_list, defines, sdc, units, out, threads and corner.

array set opt {threads 1 defines {} units {}}
foreach word $argv {
  set pair [split $word =]
  set opt([lindex $pair 0]) [join [lrange $pair 1 end] =]
}
foreach key {top rtl_list sdc out corner} {
  if {![info exists opt($key)]} {
    puts stderr "synth.tcl: missing word $key=..."
    exit 2
  }
}

set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set_thread_count $opt(threads)

# LIBRARIES

# The cell library comes first, because it sets the time unit. Every SRAM macro of the PDK is
# read, and the wrappers pick among them.
read_liberty $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_$opt(corner).lib
foreach lib [lsort [glob $pdk/sg13g2_sram/lib/*_$opt(corner).lib]] {
  read_liberty $lib
}
read_lef -tech $pdk/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $pdk/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach lef [lsort [glob $pdk/sg13g2_sram/lef/*.lef]] {
  read_lef $lef
}

# SOURCES

set files {}
set list_file [open $opt(rtl_list)]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend files $line
  }
}
close $list_file

set define_words {}
foreach define $opt(defines) {
  lappend define_words -define $define
}
read_rtl -top $opt(top) {*}$define_words {*}$files

# Units stay as modules in place, so area and flops can be told by unit.
if {[llength $opt(units)] > 0} {
  set_keep_hierarchy -in_place {*}$opt(units)
}
set_design_rules -same_polarity

read_sdc $opt(sdc)

# BUILD AND REPORTS

synthesize
report_results > $opt(out)/results.rpt
report_cell_usage > $opt(out)/cells.rpt
report_memories > $opt(out)/memories.rpt
report_estimate > $opt(out)/estimate.rpt
report_checks -path_count 1000000 -slack_max 0 -format end > $opt(out)/endpoints.rpt
report_checks -path_count 1000000 -slack_max 0 > $opt(out)/paths.rpt
write_register_record -flat $opt(out)/registers.tsv

# CLOCKED REGISTERS

source [file join [file dirname [info script]] clock_count.tcl]
write_clock_count $opt(out)/clocks.rpt

write_netlist $opt(out)/$opt(top).v
write_netlist -flat -paths $opt(out)/$opt(top)_flat.v
