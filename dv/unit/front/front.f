rtl/cbd_pkg.sv
rtl/cbd_clock_gate.sv
rtl/cbd_tables_pkg.sv
rtl/cbd_ram_row.sv
rtl/cbd_sram_2p.sv
rtl/cbd_front_lane.sv
rtl/cbd_front.sv
dv/unit/front/tb_cbd_front.sv
