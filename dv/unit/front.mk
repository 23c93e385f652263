TESTS += test-front test-front-macros

FRONT_BUILD = $(BUILD)/front
FRONT_FILES = dv/unit/front/front.f

# Four-state run, the same with the RAMs starting from random two-state contents, and a run on
# the SRAM macro models
test-front:
	mkdir -p $(FRONT_BUILD)
	$(SIM_RUN) -f $(FRONT_FILES) --top tb_cbd_front | tee $(FRONT_BUILD)/test-front.log
	$(SIM_RUN) $(call sim_random_start,cbd_sram_2p cbd_ram_row) -f $(FRONT_FILES) --top tb_cbd_front \
		| tee $(FRONT_BUILD)/test-front-random.log

test-front-macros: $(PLAIN_CELL_MODELS)
	mkdir -p $(FRONT_BUILD)
	$(SIM_RUN) +define+CBD_SRAM_MACROS $(SIM_SRAM_MODELS) -f $(FRONT_FILES) --top tb_cbd_front \
		| tee $(FRONT_BUILD)/test-front-macros.log
