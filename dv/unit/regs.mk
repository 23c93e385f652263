TESTS += test-regs

REGS_FILES = dv/unit/regs/files.f

# Default build, then the build without QPSK, where segment modes 1 and 2 read back as BPSK, then
# the default build with every bank gate open and the bank hold checks
test-regs:
	mkdir -p $(BUILD)/regs
	$(SIM_RUN) -f $(REGS_FILES) --top tb_cbd_regs 2>&1 | tee $(BUILD)/regs/test.log
	$(SIM_RUN) $(DEFINES_no_qpsk) -f $(REGS_FILES) --top tb_cbd_regs 2>&1 | \
		tee $(BUILD)/regs/test_no_qpsk.log
	$(SIM_RUN) +define+CBD_GATES_OPEN -f $(REGS_FILES) --top tb_cbd_regs 2>&1 | \
		tee $(BUILD)/regs/test_gates_open.log

