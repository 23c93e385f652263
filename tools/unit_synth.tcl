# Synthesis of one unit by gatesyn for layout and the equivalence check.
# Words: name=value pairs for top, rtl_list, defines, sdc, out, stages, threads, corner and provable.

array set opt {threads 1 defines {} provable 0}
foreach word $argv {
  set pair [split $word =]
  set opt([lindex $pair 0]) [join [lrange $pair 1 end] =]
}
foreach key {top rtl_list sdc out stages corner} {
  if {![info exists opt($key)]} {
    puts stderr "unit_synth.tcl: missing word $key=..."
    exit 2
  }
}

set pdk $::env(PDK_ROOT)/ihp-sg13g2/libs.ref
set_thread_count $opt(threads)

# LIBRARIES

read_liberty $pdk/sg13g2_stdcell/lib/sg13g2_stdcell_$opt(corner).lib
foreach lib [lsort [glob $pdk/sg13g2_sram/lib/*_$opt(corner).lib]] {
  read_liberty $lib
}
read_lef -tech $pdk/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $pdk/sg13g2_stdcell/lef/sg13g2_stdcell.lef
foreach lef [lsort [glob $pdk/sg13g2_sram/lef/*.lef]] {
  read_lef $lef
}

# The layout platform bars these cells. The clock gate wrapper places sg13g2_slgcp_1 by hand,
# and a placed cell stays.
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
set_tie_cells -high {sg13g2_tiehi L_HI} -low {sg13g2_tielo L_LO}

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
set_design_rules -same_polarity

read_sdc $opt(sdc)

# BUILD AND REPORTS

set build_options {}
if {$opt(provable)} {
  lappend build_options -provable
}
synthesize -stages $opt(stages) {*}$build_options
report_results > $opt(out)/results.rpt
report_cell_usage > $opt(out)/cells.rpt
report_estimate > $opt(out)/estimate.rpt
write_netlist -flat $opt(out)/$opt(top).v

# CLOCKED REGISTERS

source [file join [file dirname [info script]] clock_count.tcl]
write_clock_count $opt(out)/clocks.rpt
