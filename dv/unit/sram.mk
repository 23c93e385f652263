TESTS += test-sram test-sram-macros

SRAM_TB = dv/unit/tb_cbd_sram.sv

# Four-state run, then the same with the RAMs starting from random two-state contents
test-sram:
	$(SIM_RUN) -f $(RTL_LIST) $(SRAM_TB) --top tb_cbd_sram
	$(SIM_RUN) $(call sim_random_start,cbd_sram_1p cbd_sram_2p cbd_ram_row) -f $(RTL_LIST) $(SRAM_TB) --top tb_cbd_sram

test-sram-macros: $(PLAIN_CELL_MODELS)
	$(SIM_RUN) +define+CBD_SRAM_MACROS $(SIM_SRAM_MODELS) -f $(RTL_LIST) $(SRAM_TB) --top tb_cbd_sram
