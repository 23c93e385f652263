TESTS += test-frame-sync

FRAME_SYNC_OUT := $(BUILD)/frame_sync
FRAME_SYNC_ARGS = -f dv/unit/frame_sync/frame_sync.f --top tb_cbd_frame_sync

# Every shipped build on flop RAMs, then the default build on the SRAM macro models
.PHONY: test-frame-sync
test-frame-sync: $(PLAIN_CELL_MODELS)
	@mkdir -p $(FRAME_SYNC_OUT)
	$(foreach build,$(BUILDS),$(SIM_RUN) $(DEFINES_$(build)) $(FRAME_SYNC_ARGS) \
		2>&1 | tee $(FRAME_SYNC_OUT)/$(build).log;)
	$(SIM_RUN) +define+CBD_SRAM_MACROS $(SIM_SRAM_MODELS) $(FRAME_SYNC_ARGS) \
		2>&1 | tee $(FRAME_SYNC_OUT)/macros.log
