`verilator_config

lint_off -rule PINCONNECTEMPTY -file "*rtl/cbd_top.sv"  // the scanner's observation port and the units' spare status outputs serve unit testbenches only and are removed by synthesis
lint_off -rule SYNCASYNCNET -file "*rtl/cbd_sample_ring.sv"  // tready is the synchronized reset itself, so that no sample is accepted while the ring is in reset
