FRONT_MODEL_OUT = $(BUILD)/front_model
FRONT_MODEL_CASES := jobs full-scale void
FRONT_MODEL_C = dv/channel/cbd_channel.c $(addprefix $(MODEL_DIR)/,cbd_model.c cbd_model_scan.c cbd_model_alloc.c) $(MODEL_DEMOD_SRC)
FRONT_MODEL_ARGS = -f dv/unit/front_model/front_model.f $(FRONT_MODEL_C) --top tb_cbd_front_model

TESTS += test-front-model

.PHONY: test-front-model $(addprefix test-front-model-,$(FRONT_MODEL_CASES))

test-front-model:
	@mkdir -p $(FRONT_MODEL_OUT)
	status=0; \
	for name in $(FRONT_MODEL_CASES); do \
		$(SIM_RUN) $(FRONT_MODEL_ARGS) +case=$$name 2>&1 \
			| tee $(FRONT_MODEL_OUT)/$$name.log || status=1; \
	done; \
	exit $$status

$(addprefix test-front-model-,$(FRONT_MODEL_CASES)): test-front-model-%:
	@mkdir -p $(FRONT_MODEL_OUT)
	$(SIM_RUN) $(FRONT_MODEL_ARGS) +case=$* 2>&1 | tee $(FRONT_MODEL_OUT)/$*.log
