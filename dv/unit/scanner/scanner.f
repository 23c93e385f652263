rtl/cbd_pkg.sv
rtl/cbd_tables_pkg.sv
rtl/cbd_ram_row.sv
rtl/cbd_sram_1p.sv
rtl/cbd_clock_gate.sv
rtl/cbd_divider.sv
rtl/cbd_sample_ring.sv
rtl/cbd_scanner_fft.sv
rtl/cbd_scanner_bins.sv
rtl/cbd_scanner.sv
dv/unit/scanner/tb_cbd_scanner.sv
