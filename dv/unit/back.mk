TESTS += test-back-4800 test-back-2400 test-back-no-qpsk test-back-random-ram test-back-timing-stress
TESTS += test-back-freq-truth test-back-oqpsk-half

BACK_OUT = $(BUILD)/back
BACK_FILES = dv/unit/back/back.f
BACK_HALF_OFFSETS = 0.4 0.5 0.55

.PHONY: test-back-4800 test-back-2400 test-back-no-qpsk test-back-random-ram test-back-timing-stress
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
	$(SIM_RUN) $(call sim_random_start,cbd_sram_1p cbd_ram_row) -f $(BACK_FILES) --top tb_cbd_back \
		+rate2400 | tee $(BACK_OUT)/$@.log

# Timing gains far above the register values drive tau both ways
test-back-timing-stress:
	@mkdir -p $(BACK_OUT)
	$(SIM_RUN) -f $(BACK_FILES) --top tb_cbd_back +timing_stress | tee $(BACK_OUT)/$@.log
	$(SIM_RUN) -f $(BACK_FILES) --top tb_cbd_back +timing_stress +rate2400 \
		| tee -a $(BACK_OUT)/$@.log

# The frequency estimate must be within 2 Hz of the offset applied, at both rates
test-back-freq-truth:
	@mkdir -p $(BACK_OUT)
	@rm -f $(BACK_OUT)/$@.log
	status=0; \
	for rate in +rate4800 +rate2400; do \
		$(SIM_RUN) -f $(BACK_FILES) --top tb_cbd_back +freq_truth $$rate \
			| tee -a $(BACK_OUT)/$@.log || status=1; \
	done; \
	exit $$status

# OQPSK bursts near half a symbol of timing offset, where the loops can settle in either alignment
test-back-oqpsk-half:
	@mkdir -p $(BACK_OUT)
	@rm -f $(BACK_OUT)/$@.log
	status=0; \
	for rate in +rate4800 +rate2400; do \
		for offset in $(BACK_HALF_OFFSETS); do \
			$(SIM_RUN) -f $(BACK_FILES) --top tb_cbd_back +oqpsk_timing=$$offset $$rate \
				| tee -a $(BACK_OUT)/$@.log || status=1; \
		done; \
	done; \
	exit $$status
