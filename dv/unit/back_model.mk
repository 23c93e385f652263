BACK_MODEL_OUT = $(BUILD)/back_model
BACK_MODEL_CASES := modes offsets timing phase step low-snr
BACK_MODEL_C = dv/channel/cbd_channel.c $(addprefix $(MODEL_DIR)/,cbd_model.c cbd_model_scan.c cbd_model_alloc.c) $(MODEL_DEMOD_SRC)
BACK_MODEL_ARGS = -f dv/unit/back_model/back_model.f $(BACK_MODEL_C) --top tb_cbd_back_model

TESTS += test-back-model

# Every case on the default build, then the modes case on the build without QPSK, where the
# model and the back run QPSK and OQPSK bursts as BPSK
.PHONY: test-back-model $(addprefix test-back-model-,$(BACK_MODEL_CASES))

test-back-model:
	@mkdir -p $(BACK_MODEL_OUT)
	status=0; \
	for name in $(BACK_MODEL_CASES); do \
		$(SIM_RUN) $(BACK_MODEL_ARGS) +case=$$name 2>&1 \
			| tee $(BACK_MODEL_OUT)/$$name.log || status=1; \
	done; \
	$(SIM_RUN) $(DEFINES_no_qpsk) $(BACK_MODEL_ARGS) +case=modes 2>&1 \
		| tee $(BACK_MODEL_OUT)/modes-no-qpsk.log || status=1; \
	exit $$status

$(addprefix test-back-model-,$(BACK_MODEL_CASES)): test-back-model-%:
	@mkdir -p $(BACK_MODEL_OUT)
	$(SIM_RUN) $(BACK_MODEL_ARGS) +case=$* 2>&1 | tee $(BACK_MODEL_OUT)/$*.log
