CURVES_OUT := $(BUILD)/curves
MODEL_DEMOD_OUT := $(BUILD)/model_demod
CURVES_CC ?= cc
CURVES_CFLAGS ?= -std=c99 -O2 -Wall -Wextra -pedantic
# SciPy comes from the project's virtual environment when there is one
CURVES_PYTHON ?= $(if $(wildcard $(BUILD)/venv/bin/python),$(BUILD)/venv/bin/python,$(PYTHON))
CURVES_DRIVER := $(CURVES_OUT)/cbd_curves
# Processes of the curve runs; the jobs and seeds are fixed, so the figures do not depend on these
CURVES_JOBS ?= 6
CURVES_QUICK_JOBS ?= 3
CURVES_MODEL := $(addprefix $(MODEL_DEMOD_OUT)/,cbd_model.o cbd_model_scan.o cbd_model_alloc.o cbd_model_demod.o)

.PHONY: model-decode model-decode-oqpsk-timing model-decode-oqpsk-half-symbol curves-quick curves curves-short

TESTS += model-decode model-decode-oqpsk-timing model-decode-oqpsk-half-symbol
TESTS += curves-quick

# BUILD

$(MODEL_DEMOD_OUT)/%.o: dv/model/%.c $(wildcard dv/model/*.h)
	@mkdir -p $(@D)
	$(CURVES_CC) $(CURVES_CFLAGS) -Idv/model -c -o $@ $<

$(CURVES_OUT)/cbd_channel.o: dv/channel/cbd_channel.c dv/channel/cbd_channel.h
	@mkdir -p $(@D)
	$(CURVES_CC) $(CURVES_CFLAGS) -c -o $@ $<

# Every run program is one source file over the model and the channel
$(CURVES_OUT)/cbd_%: dv/curves/cbd_%.c dv/curves/cbd_curve_run.h $(CURVES_MODEL) $(CURVES_OUT)/cbd_channel.o
	@mkdir -p $(@D)
	$(CURVES_CC) $(CURVES_CFLAGS) -Idv/model -Idv/channel -Iinclude -o $@ $(filter-out %.h,$^) -lm

# RUNS

model-decode: $(CURVES_DRIVER)
	$(CURVES_DRIVER) decode | tee $(CURVES_OUT)/model-decode.txt

model-decode-oqpsk-timing: $(CURVES_DRIVER)
	$(CURVES_DRIVER) decode-oqpsk-timing | tee $(CURVES_OUT)/model-decode-oqpsk-timing.txt

model-decode-oqpsk-half-symbol: $(CURVES_DRIVER)
	$(CURVES_DRIVER) decode-oqpsk-half-symbol | tee $(CURVES_OUT)/model-decode-oqpsk-half-symbol.txt

# Start timing over one symbol in sixteenths, 100 bursts per step at 6 dB in every mode and rate, with at least
# 99% locked at the right place, rotation and pairing (about half a CPU minute)
.PHONY: model-timing-sweep
TESTS += model-timing-sweep
TIMING_SWEEP_BURSTS ?= 100
model-timing-sweep: $(CURVES_DRIVER)
	$(CURVES_DRIVER) timing-sweep $(TIMING_SWEEP_BURSTS) > $(CURVES_OUT)/model-timing-sweep.txt; \
		status=$$?; grep -v '^sweep ' $(CURVES_OUT)/model-timing-sweep.txt; exit $$status

# The signal jumps half a symbol ahead after lock. The OQPSK loops then sit on the other pairing without moving,
# which the slip watch cannot see, so the record stays OK with a wrong payload.
.PHONY: model-decode-oqpsk-timing-step
KNOWN_ISSUES += model-decode-oqpsk-timing-step
model-decode-oqpsk-timing-step: $(CURVES_DRIVER)
	$(CURVES_DRIVER) decode-oqpsk-timing-step | tee $(CURVES_OUT)/model-decode-oqpsk-timing-step.txt

curves-quick: $(CURVES_DRIVER)
	$(CURVES_PYTHON) dv/curves/run_curves.py quick --driver $(CURVES_DRIVER) --jobs $(CURVES_QUICK_JOBS) \
		--out $(CURVES_OUT)/curves-quick.txt
	$(CURVES_PYTHON) dv/curves/theory.py --make-target curves-quick $(CURVES_OUT)/curves-quick.txt \
		| tee $(CURVES_OUT)/curves-quick-report.txt

curves: $(CURVES_DRIVER)
	$(CURVES_PYTHON) dv/curves/run_curves.py full --driver $(CURVES_DRIVER) --jobs $(CURVES_JOBS) \
		--out $(CURVES_OUT)/curves.txt
	$(CURVES_PYTHON) dv/curves/theory.py --make-target curves $(CURVES_OUT)/curves.txt \
		| tee $(CURVES_OUT)/curves-report.txt

# Payloads of 16, 64 and 256 data symbols, which have no pilot block to catch a wrong lock (about 11 CPU minutes)
curves-short: $(CURVES_DRIVER)
	$(CURVES_PYTHON) dv/curves/run_curves.py short --driver $(CURVES_DRIVER) --jobs $(CURVES_JOBS) \
		--out $(CURVES_OUT)/curves-short.txt
	$(CURVES_PYTHON) dv/curves/theory.py --make-target curves-short $(CURVES_OUT)/curves-short.txt \
		| tee $(CURVES_OUT)/curves-short-report.txt

# False sync on noise only through the whole model: scanner, allocator and demodulation
FALSE_SYNC := $(CURVES_OUT)/cbd_false_sync

.PHONY: false-sync
TESTS += false-sync
false-sync: $(FALSE_SYNC)
	$(FALSE_SYNC) 20000 | tee $(CURVES_OUT)/false-sync.txt

# Thirty-two 4,800-baud bursts starting within three frames through the whole model, on the seed of
# test-top-capacity-close and 20 more. The variables give longer runs, other spreads and the comb.
CAPACITY_CLOSE := $(CURVES_OUT)/cbd_capacity_close
CAPACITY_SEEDS ?= 20
CAPACITY_SPREAD ?= 3
CAPACITY_SEED ?= top_capacity_close
CAPACITY_LAYOUT ?= grid

.PHONY: model-capacity-close
TESTS += model-capacity-close
model-capacity-close: $(CAPACITY_CLOSE)
	$(CAPACITY_CLOSE) $(CAPACITY_SEEDS) $(CAPACITY_SPREAD) $(CAPACITY_SEED) $(CAPACITY_LAYOUT) | tee $(CURVES_OUT)/model-capacity-close.txt

# The same with the starts spread over six frames, 201 seeds
.PHONY: model-capacity-spread
TESTS += model-capacity-spread
model-capacity-spread: $(CAPACITY_CLOSE)
	$(CAPACITY_CLOSE) 200 6 top_capacity | tee $(CURVES_OUT)/model-capacity-spread.txt

# Thirty-two bursts on a 900 Hz comb of mixed modes with first symbols within two frames at 15 dB,
# 201 seeds, so that BPSK carriers lie three bins from QPSK and OQPSK carriers of twice their power
.PHONY: model-capacity-two-frames
TESTS += model-capacity-two-frames
model-capacity-two-frames: $(CAPACITY_CLOSE)
	$(CAPACITY_CLOSE) 200 2 top_capacity_two_frames comb | tee $(CURVES_OUT)/model-capacity-two-frames.txt

# Two bursts 300 Hz and 600 Hz apart starting in the same frame, against the outcomes stated in
# the architecture note
ADJACENT := $(CURVES_OUT)/cbd_adjacent

.PHONY: model-adjacent
TESTS += model-adjacent
model-adjacent: $(ADJACENT)
	$(ADJACENT) | tee $(CURVES_OUT)/model-adjacent.txt

# Scanner peaks on noise alone after learning and in the steady state, on the model (about a
# minute, outside make test)
SCANNER_NOISE := $(CURVES_OUT)/cbd_scanner_noise

.PHONY: scanner-noise
scanner-noise: $(SCANNER_NOISE)
	$(SCANNER_NOISE) 4000 20 | tee $(CURVES_OUT)/scanner-noise.txt

# New carrier beside a tone that was on through learning, on the model
SCANNER_NEIGHBOUR := $(CURVES_OUT)/cbd_scanner_neighbour

.PHONY: scanner-neighbour
TESTS += scanner-neighbour
scanner-neighbour: $(SCANNER_NEIGHBOUR)
	$(SCANNER_NEIGHBOUR) | tee $(CURVES_OUT)/scanner-neighbour.txt

# A 2,400-baud burst whose lower preamble line falls in a 4,800-baud segment, on the model
LINE_SEGMENT := $(CURVES_OUT)/cbd_line_segment

.PHONY: model-line-segment
TESTS += model-line-segment
model-line-segment: $(LINE_SEGMENT)
	$(LINE_SEGMENT) | tee $(CURVES_OUT)/model-line-segment.txt

# One burst at a time through the whole model, in every mode and rate at 15 dB and 25 dB, 1,000 runs
# per case (about 95 CPU seconds)
LONE_BURSTS := $(CURVES_OUT)/cbd_lone_bursts
LONE_BURST_RUNS ?= 1000

.PHONY: model-lone-bursts
TESTS += model-lone-bursts
model-lone-bursts: $(LONE_BURSTS)
	$(LONE_BURSTS) $(LONE_BURST_RUNS) | tee $(CURVES_OUT)/model-lone-bursts.txt

# The same bursts with a UW setting they do not carry, so every context ends as NO_UW at the UW limit
# while its burst is still on air, 500 runs per case (about 50 CPU seconds)
LONE_NO_UW_RUNS ?= 500

.PHONY: model-lone-bursts-no-uw
TESTS += model-lone-bursts-no-uw
model-lone-bursts-no-uw: $(LONE_BURSTS)
	$(LONE_BURSTS) $(LONE_NO_UW_RUNS) no-uw | tee $(CURVES_OUT)/model-lone-bursts-no-uw.txt

# A second burst on the upper or lower preamble line of a short first one, starting from six frames
# before the line to eight after it, in every mode and rate (about 25 CPU seconds)
BUSY_LINE := $(CURVES_OUT)/cbd_busy_line

# A 2,400-baud OQPSK burst that starts late on the first burst's line can sink into its bin's floor,
# which the first burst's data spectrum has kept near a passing bin up to the freeze limit
.PHONY: model-busy-line
KNOWN_ISSUES += model-busy-line
model-busy-line: $(BUSY_LINE)
	$(BUSY_LINE) | tee $(CURVES_OUT)/model-busy-line.txt
