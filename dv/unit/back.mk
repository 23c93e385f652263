TESTS += test-back-4800 test-back-2400 test-back-no-qpsk test-back-random-ram
KNOWN_ISSUES += test-back-freq-truth test-back-oqpsk-half

BACK_OUT = $(BUILD)/back
BACK_FILES = dv/unit/back/back.f

.PHONY: test-back-4800 test-back-2400 test-back-no-qpsk test-back-random-ram
.PHONY: test-back-freq-truth test-back-oqpsk-half

test-back-4800:
	@mkdir -p $(BACK_OUT)
	$(SIM_RUN) -f $(BACK_FILES) --top tb_cbd_back | tee $(BACK_OUT)/$@.log

test-back-2400:
	@mkdir -p $(BACK_OUT)
	$(SIM_RUN) -f $(BACK_FILES) --top tb_cbd_back +rate2400 | tee $(BACK_OUT)/$@.log

# QPSK and OQPSK bursts run as BPSK in this build
test-back-no-qpsk:
	@mkdir -p $(BACK_OUT)
	$(SIM_RUN) +define+CBD_NO_QPSK -f $(BACK_FILES) --top tb_cbd_back | tee $(BACK_OUT)/$@.log
	$(SIM_RUN) +define+CBD_NO_QPSK -f $(BACK_FILES) --top tb_cbd_back +rate2400 \
		| tee -a $(BACK_OUT)/$@.log

# The RAMs start from random contents instead of unknowns
test-back-random-ram:
	@mkdir -p $(BACK_OUT)
	$(SIM_RUN) $(call sim_random_start,cbd_sram_1p) -f $(BACK_FILES) --top tb_cbd_back +rate2400 \
		| tee $(BACK_OUT)/$@.log

# The estimate lands near 0.894 of the offset with the K of the architecture note
test-back-freq-truth:
	@mkdir -p $(BACK_OUT)
	$(SIM_RUN) -f $(BACK_FILES) --top tb_cbd_back +freq_truth | tee $(BACK_OUT)/$@.log

# OQPSK half a symbol off the MF grid locks to the wrong half symbol on the preamble
test-back-oqpsk-half:
	@mkdir -p $(BACK_OUT)
	$(SIM_RUN) -f $(BACK_FILES) --top tb_cbd_back +oqpsk_timing=0.5 | tee $(BACK_OUT)/$@.log
