rtl/cbd_pkg.sv
rtl/cbd_clock_gate.sv
rtl/cbd_tables_pkg.sv
rtl/cbd_ram_row.sv
rtl/cbd_sram_1p.sv
rtl/cbd_log2.sv
rtl/cbd_esn0.sv
rtl/cbd_sync_correlator.sv
rtl/cbd_frame_sync.sv
dv/unit/frame_sync/tb_cbd_frame_sync.sv
