create_clock -name clk -period 15.625 [get_ports clk_i]
