# Synthesis of the default build with the SRAM macros, timed at the slow corner

SYNTH_TOP := cbd_top
SYNTH_DEFINES := CBD_SRAM_MACROS
SYNTH_SDC := syn/cbd_top.sdc
SYNTH_CORNER := slow_1p08V_125C

# Modules kept whole in the netlist, so that area and flops can be given by unit
SYNTH_UNITS := cbd_sample_ring cbd_scanner cbd_allocator cbd_regs cbd_idle_ctrl cbd_scheduler \
	cbd_front cbd_back cbd_frame_sync cbd_record_out
