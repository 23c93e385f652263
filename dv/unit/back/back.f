rtl/cbd_pkg.sv
rtl/cbd_clock_gate.sv
rtl/cbd_tables_pkg.sv
rtl/cbd_ram_row.sv
rtl/cbd_sram_1p.sv
rtl/cbd_divider.sv
rtl/cbd_cordic.sv
rtl/cbd_matched_filter.sv
rtl/cbd_timing.sv
rtl/cbd_carrier_estimate.sv
rtl/cbd_carrier.sv
rtl/cbd_back_datapath.sv
rtl/cbd_back.sv
dv/unit/back/cbd_back_model_pkg.sv
dv/unit/back/tb_cbd_back.sv
