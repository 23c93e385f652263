rtl/cbd_pkg.sv
rtl/cbd_tables_pkg.sv
rtl/cbd_sram_1p.sv
rtl/cbd_sram_2p.sv
rtl/cbd_clock_gate.sv
rtl/cbd_reset_sync.sv
