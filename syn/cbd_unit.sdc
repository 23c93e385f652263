# CLOCK

set clock_period 15.625

# The bank and row gates run on free_clk_i, which cbd_top ties to the clock ahead of the gate
# that drives the unit's clk_i. Both ports are given one clock, so paths between the two domains
# are timed with the edges and uncertainty they have at the top. The ring, register file and
# scanner have no free_clk_i.
set clock_ports [get_ports clk_i]
if {[llength [get_ports -quiet free_clk_i]] > 0} {
  lappend clock_ports [get_ports free_clk_i]
}
create_clock -name clk -period $clock_period $clock_ports

# Jitter of the payload's clock source, as in cbd_top.sdc
set_clock_uncertainty -setup 0.15 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# PORT ENVIRONMENT

set_driving_cell -lib_cell sg13g2_buf_2 -pin X [all_inputs -no_clocks]
set_load 0.01 [all_outputs]

# INPUT DELAYS

# Most unit ports are launched from a flop of the next unit or captured by one, so inputs and
# outputs get the share that cbd_top.sdc gives the sample and record streams. A handshake that
# passes logic in both units is timed whole only by the top-level synthesis.
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk [all_inputs -no_clocks]
# Clock-to-output of the launching flop on the same clock tree
set_input_delay -min 0.20 -clock clk [all_inputs -no_clocks]

# OUTPUT DELAYS

# Wire to the next unit and that unit's input logic
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk [all_outputs]
# Hold time of the capturing flop on the far side
set_output_delay -min -0.10 -clock clk [all_outputs]

# RESET

# Inside the block the reset comes from the synchronizer flop and is timed as data. Before
# placement the clear pins are reached unbuffered, so recovery and removal are cut until the
# layout has built the reset tree, as in cbd_top.sdc.
if {![info exists cbd_reset_tree_built] || !$cbd_reset_tree_built} {
  set_false_path -to [get_pins -hierarchical */RESET_B]
}
