# Count of register clock pins that no clock reaches, shared by both synthesis scripts.

# A register that no clock reaches is never timed. Clock pins tied to a constant, such as the BIST
# clocks of the SRAM macros, are counted apart.
proc write_clock_count {path} {
  set clock_pins [all_registers -clock_pins]
  set unclocked 0
  set tied 0
  foreach pin $clock_pins {
    if {[llength [get_property $pin clocks]] > 0} {
      continue
    }
    set drivers [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction == output"]
    set constant [expr {[llength $drivers] > 0}]
    foreach driver $drivers {
      if {![string match "sg13g2_tie*" [get_property [get_cells -of_objects $driver] ref_name]]} {
        set constant 0
      }
    }
    if {$constant} {
      incr tied
    } else {
      incr unclocked
    }
  }
  set report [open $path w]
  puts $report "registers [llength $clock_pins] unclocked $unclocked tied $tied"
  close $report
}
