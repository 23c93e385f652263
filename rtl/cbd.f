rtl/cbd_pkg.sv
rtl/cbd_tables_pkg.sv
rtl/cbd_ram_row.sv
rtl/cbd_sram_1p.sv
rtl/cbd_sram_2p.sv
rtl/cbd_clock_gate.sv
rtl/cbd_reset_sync.sv
rtl/cbd_divider.sv
rtl/cbd_cordic.sv
rtl/cbd_log2.sv
rtl/cbd_sample_ring.sv
rtl/cbd_scanner_fft.sv
rtl/cbd_scanner_bins.sv
rtl/cbd_scanner.sv
rtl/cbd_allocator.sv
rtl/cbd_regs.sv
rtl/cbd_idle_ctrl.sv
rtl/cbd_scheduler.sv
rtl/cbd_front_lane.sv
rtl/cbd_front.sv
rtl/cbd_matched_filter.sv
rtl/cbd_timing.sv
rtl/cbd_carrier_estimate.sv
rtl/cbd_carrier.sv
rtl/cbd_back_datapath.sv
rtl/cbd_back.sv
rtl/cbd_esn0.sv
rtl/cbd_sync_correlator.sv
rtl/cbd_frame_sync.sv
rtl/cbd_record_out.sv
rtl/cbd_top.sv
