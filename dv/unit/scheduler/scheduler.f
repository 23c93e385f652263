rtl/cbd_pkg.sv
rtl/cbd_tables_pkg.sv
rtl/cbd_ram_row.sv
rtl/cbd_sram_2p.sv
rtl/cbd_clock_gate.sv
rtl/cbd_scheduler.sv
rtl/cbd_front_lane.sv
rtl/cbd_front.sv
rtl/cbd_idle_ctrl.sv
dv/unit/scheduler/tb_cbd_scheduler.sv
