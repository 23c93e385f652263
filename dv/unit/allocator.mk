TESTS += test-allocator

ALLOCATOR_FILES = dv/unit/allocator/files.f
ALLOCATOR_TESTS := thirty_two_tones drop_thirty_third preamble_lines confirm_window \
	two_peaks_a_frame near_slow_segment enable_mid_carrier out_of_band merge_rule \
	strongest_sighting busy_line segment_commit late_peaks release_rule release_with_marker expiry \
	tone_full start_sample frame_wrap
ALLOCATOR_TESTS += screen_reach_4800 screen_reach_2400 screen_power screen_wide \
	screen_entries screen_same_frame screen_release screen_two_contexts screen_mixed_rates \
	screen_rate_commit screen_line_burst screen_counters screen_dropped screen_end_4800 \
	screen_end_2400 screen_end_commit screen_ignored screen_out_of_band screen_gap \
	screen_table_full screen_wrap screen_refresh entry_ageing_4800 entry_ageing_2400 \
	screen_same_tone screen_ignored_sightings screen_enable_mid_carrier steady_tone \
	screen_outlives_entry ignored_tones_stop random

allocator_comma := ,
allocator_space := $(subst ,, )
allocator_list = $(subst $(allocator_space),$(allocator_comma),$(strip $(1)))

.PHONY: test-allocator

test-allocator:
	mkdir -p $(BUILD)/allocator
	$(SIM_RUN) -f $(ALLOCATOR_FILES) --top tb_cbd_allocator \
		+TESTS=$(call allocator_list,$(ALLOCATOR_TESTS)) 2>&1 | tee $(BUILD)/allocator/test.log
