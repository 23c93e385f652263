`verilator_config

lint_off -rule PINCONNECTEMPTY -file "*rtl/cbd_top.sv"  // the scanner's observation port and the units' spare status outputs serve unit testbenches only and are removed by synthesis
lint_off -rule SYNCASYNCNET -file "*rtl/cbd_sample_ring.sv"  // tready is the synchronized reset itself, so that no sample is accepted while the ring is in reset
lint_off -rule UNOPTFLAT -file "*rtl/cbd_scanner.sv"  // the shared multiplier takes its operands from whichever half runs, a loop only at word level: the synthesis check finds no combinational loop at bit level
lint_off -rule SYNCASYNCNET -file "*rtl/cbd_reset_sync.sv"  // the reset assertion samples the asynchronous reset at the clock edge on purpose
