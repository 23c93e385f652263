TESTS += test-record

RECORD_OUT := $(BUILD)/record
RECORD_ARGS = -f dv/unit/record/record.f --top tb_cbd_record_out

# Every shipped build on flop RAMs, then the default build on the SRAM macro models
.PHONY: test-record
test-record: $(PLAIN_CELL_MODELS)
	@mkdir -p $(RECORD_OUT)
	$(foreach build,$(BUILDS),$(SIM_RUN) $(DEFINES_$(build)) $(RECORD_ARGS) \
		2>&1 | tee $(RECORD_OUT)/$(build).log;)
	$(SIM_RUN) +define+CBD_SRAM_MACROS $(SIM_SRAM_MODELS) $(RECORD_ARGS) \
		2>&1 | tee $(RECORD_OUT)/macros.log
