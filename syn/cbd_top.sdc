# CLOCK

create_clock -name clk -period 15.625 [get_ports clk_i]

# Jitter of the payload's clock source, kept apart from the skew that the clock tree adds later
set_clock_uncertainty -setup 0.15 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

set clock_period 15.625

# PORT ENVIRONMENT

set_driving_cell -lib_cell sg13g2_buf_2 -pin X [all_inputs]
set_load 0.01 [all_outputs]

# INPUT DELAYS

# Sample stream, launched by a flop of the channelizer and routed across the payload
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk [get_ports {s_axis_tvalid_i s_axis_tdata_i*}]
# The same flop at its fastest clock-to-output
set_input_delay -min 0.20 -clock clk [get_ports {s_axis_tvalid_i s_axis_tdata_i*}]

# Record sink ready, which may come through the sink's own logic in the same cycle
set_input_delay -max [expr {0.40 * $clock_period}] -clock clk [get_ports m_axis_tready_i]
set_input_delay -min 0.20 -clock clk [get_ports m_axis_tready_i]

# APB request, decoded from the address by the bridge before it reaches the block
set_input_delay -max [expr {0.40 * $clock_period}] -clock clk [get_ports {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set_input_delay -min 0.20 -clock clk [get_ports {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]

# Reset from the payload's reset controller, asynchronous to the clock
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk [get_ports rst_ni]
set_input_delay -min 0.20 -clock clk [get_ports rst_ni]

# OUTPUT DELAYS

# Sample ready, used by the channelizer's flow control in the same cycle
set_output_delay -max [expr {0.40 * $clock_period}] -clock clk [get_ports s_axis_tready_o]
# Hold time of the capturing flop on the far side, for every output
set_output_delay -min -0.10 -clock clk [get_ports s_axis_tready_o]

# Record stream, captured by the downlink formatter after its input register
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk [get_ports {m_axis_tvalid_o m_axis_tdata_o* m_axis_tlast_o}]
set_output_delay -min -0.10 -clock clk [get_ports {m_axis_tvalid_o m_axis_tdata_o* m_axis_tlast_o}]

# APB response, which passes the bridge's read multiplexer before its capture flop
set_output_delay -max [expr {0.40 * $clock_period}] -clock clk [get_ports {pready_o prdata_o* pslverr_o}]
set_output_delay -min -0.10 -clock clk [get_ports {pready_o prdata_o* pslverr_o}]

# Interrupt, synchronized by the interrupt controller
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk [get_ports irq_o]
set_output_delay -min -0.10 -clock clk [get_ports irq_o]

# RESET

# The reset port only clears the two flops of the synchronizer, which releases it on the clock.
set_false_path -from [get_ports rst_ni]

# Before placement only data pins are timed. The synchronized reset reaches every flop's clear
# pin unbuffered until the layout builds its tree, so recovery and removal checks are cut here.
# Set cbd_reset_tree_built to 1 before this file is read to time them once the tree exists.
if {![info exists cbd_reset_tree_built] || !$cbd_reset_tree_built} {
  set_false_path -to [get_pins -hierarchical */RESET_B]
}
