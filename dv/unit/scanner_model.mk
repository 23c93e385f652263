SCANNER_MODEL_OUT = $(BUILD)/scanner_model
SCANNER_MODEL_CASES := tones noise adjacent carriers burst cw settings shoulder
SCANNER_MODEL_C = dv/channel/cbd_channel.c $(addprefix $(MODEL_DIR)/,cbd_model.c cbd_model_scan.c cbd_model_alloc.c) $(MODEL_DEMOD_SRC)
SCANNER_MODEL_ARGS = -f dv/unit/scanner_model/scanner_model.f $(SCANNER_MODEL_C) --top tb_cbd_scanner_model

TESTS += test-scanner-model

.PHONY: test-scanner-model $(addprefix test-scanner-model-,$(SCANNER_MODEL_CASES))

test-scanner-model:
	@mkdir -p $(SCANNER_MODEL_OUT)
	status=0; \
	for name in $(SCANNER_MODEL_CASES); do \
		$(SIM_RUN) $(SCANNER_MODEL_ARGS) +case=$$name 2>&1 \
			| tee $(SCANNER_MODEL_OUT)/$$name.log || status=1; \
	done; \
	exit $$status

$(addprefix test-scanner-model-,$(SCANNER_MODEL_CASES)): test-scanner-model-%:
	@mkdir -p $(SCANNER_MODEL_OUT)
	$(SIM_RUN) $(SCANNER_MODEL_ARGS) +case=$* 2>&1 | tee $(SCANNER_MODEL_OUT)/$*.log
