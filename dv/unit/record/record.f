rtl/cbd_pkg.sv
rtl/cbd_clock_gate.sv
rtl/cbd_ram_row.sv
rtl/cbd_sram_1p.sv
rtl/cbd_sram_2p.sv
rtl/cbd_record_out.sv
dv/unit/record/tb_cbd_record_out.sv
