rtl/cbd_pkg.sv
rtl/cbd_clock_gate.sv
rtl/cbd_tables_pkg.sv
rtl/cbd_ram_row.sv
rtl/cbd_sram_1p.sv
rtl/cbd_sample_ring.sv
dv/unit/ring/tb_cbd_sample_ring.sv
