TESTS += test-allocator

ALLOCATOR_FILES = dv/unit/allocator/files.f

# Every test of the testbench's list runs, in its order
test-allocator:
	mkdir -p $(BUILD)/allocator
	$(SIM_RUN) -f $(ALLOCATOR_FILES) --top tb_cbd_allocator 2>&1 | tee $(BUILD)/allocator/test.log
