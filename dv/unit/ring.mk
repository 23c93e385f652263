RING_TESTS := reset back-to-back wrap race both lapped carry random
RING_TARGETS := $(addprefix test-ring-,$(RING_TESTS))
RING_LIST = dv/unit/ring/ring.f

TESTS += $(RING_TARGETS)

.PHONY: $(RING_TARGETS)
$(RING_TARGETS): test-ring-%:
	@mkdir -p $(BUILD)/ring
	$(SIM_RUN) -f $(RING_LIST) --top tb_cbd_sample_ring +test=$* | tee $(BUILD)/ring/$*.log

# The RAM through the PDK's behavioural macro model
TESTS += test-ring-macros

.PHONY: test-ring-macros
test-ring-macros: $(PLAIN_CELL_MODELS)
	@mkdir -p $(BUILD)/ring
	$(SIM_RUN) +define+CBD_SRAM_MACROS $(SIM_SRAM_MODELS) -f $(RING_LIST) --top tb_cbd_sample_ring +test=random | tee $(BUILD)/ring/macros.log
