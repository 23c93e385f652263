SCANNER_TESTS := tone-centre tone-between learning silence freeze late late-edge tones noise
SCANNER_TARGETS := $(addprefix test-scanner-,$(SCANNER_TESTS))
SCANNER_LIST = dv/unit/scanner/scanner.f
DIVIDER_LIST = dv/unit/scanner/divider.f

TESTS += $(SCANNER_TARGETS) test-divider

.PHONY: $(SCANNER_TARGETS) test-divider
$(SCANNER_TARGETS): test-scanner-%:
	@mkdir -p $(BUILD)/scanner
	$(SIM_RUN) -f $(SCANNER_LIST) --top tb_cbd_scanner +test=$* | tee $(BUILD)/scanner/$*.log

test-divider:
	@mkdir -p $(BUILD)/scanner
	$(SIM_RUN) -f $(DIVIDER_LIST) --top tb_cbd_divider | tee $(BUILD)/scanner/divider.log

# Macro build: the RAM macro models and the clock-gate cell
TESTS += test-scanner-macros

.PHONY: test-scanner-macros
test-scanner-macros: $(PLAIN_CELL_MODELS)
	@mkdir -p $(BUILD)/scanner
	$(SIM_RUN) +define+CBD_SRAM_MACROS $(SIM_SRAM_MODELS) -f $(SCANNER_LIST) --top tb_cbd_scanner +test=tones | tee $(BUILD)/scanner/macros.log
