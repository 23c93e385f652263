`verilator_config

// Only the block and the cover points are counted
coverage_off -file "*dv/tb/tb_cbd_top.sv"
coverage_off -file "*dv/tb/cbd_tb_pkg.sv"
coverage_off -file "*dv/tb/cbd_axis_checker.sv"
coverage_off -file "*dv/tests/*"
