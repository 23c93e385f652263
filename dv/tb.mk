# TOP-LEVEL TESTBENCH

TB_OUT := $(BUILD)/tb
TB_TOP := tb_cbd_top
TB_SOURCES := dv/tb/cbd_tb_pkg.sv dv/tb/cbd_axis_checker.sv dv/tb/tb_cbd_top.sv
TB_INCLUDES := +incdir+dv/tests

# The model fragment is read after this one, so these expand at run time
TB_MODEL_C = $(addprefix $(MODEL_DIR)/,cbd_model.c cbd_model_scan.c cbd_model_alloc.c) $(MODEL_DEMOD_SRC)
TB_C = dv/channel/cbd_channel.c $(TB_MODEL_C)
TB_SIM_ARGS = -f $(RTL_LIST) $(TB_INCLUDES) $(TB_SOURCES) $(TB_C) --top $(TB_TOP)

# Tests in make test, and known issues
TB_TESTS := modes-4800 modes-2400 moderate lost no-uw apb reset writes long-burst noise \
	backpressure oqpsk-timing drop nominal capacity capacity-close adjacent-bins ring-wrap band-edge \
	stop-early stall-ring reset-idle wake reset-traffic x-start slip
TB_TESTS += half-symbol
TB_TESTS += late-frames tone-full interrupts slip-record reset-tone-full tone-full-alloc
TB_TESTS += reset-overrun overrun
TB_TESTS += write-tick
TB_TESTS += uw-limit-low
TB_TESTS += capacity-two-frames shoulder-neighbour
TB_TESTS += lone-line busy-line

TB_KNOWN_ISSUES :=

# A test is named by its target; its seed name is the target with underscores, unless
# TB_SEED_<target> picks another
TB_SEED_capacity-two-frames := top_capacity_two_frames_1
# On these names the model without the allocator's screen confirms a lower preamble line in frame
# 34, on one of 151 names tried for lone-line and one of 41 for busy-line
TB_SEED_lone-line := top_lone_line_13
TB_SEED_busy-line := top_busy_line_27
tb_seed = $(or $(TB_SEED_$(1)),top_$(subst -,_,$(1)))

define tb_test_rule
.PHONY: test-top-$(1)
test-top-$(1): tb-dut
	@mkdir -p $$(TB_OUT)
	$$(SIM_RUN) $$(TB_SIM_ARGS) +TEST=$(subst -,_,$(1)) +SEED_NAME=$$(call tb_seed,$(1)) \
		2>&1 | tee $$(TB_OUT)/$(1).log
endef

$(foreach test,$(TB_TESTS) $(TB_KNOWN_ISSUES),$(eval $(call tb_test_rule,$(test))))

TESTS += $(addprefix test-top-,$(TB_TESTS))

# The half-symbol test on twenty more seed names, a longer run outside make test
TB_HALF_SYMBOL_SEEDS := $(shell seq 1 20)

define tb_half_symbol_rule
.PHONY: test-top-half-symbol-seed-$(1)
test-top-half-symbol-seed-$(1): tb-dut
	@mkdir -p $$(TB_OUT)
	$$(SIM_RUN) $$(TB_SIM_ARGS) +TEST=half_symbol +SEED_NAME=top_half_symbol_$(1) \
		2>&1 | tee $$(TB_OUT)/half-symbol-seed-$(1).log
endef

$(foreach seed,$(TB_HALF_SYMBOL_SEEDS),$(eval $(call tb_half_symbol_rule,$(seed))))

.PHONY: test-top-half-symbol-seeds
test-top-half-symbol-seeds: $(addprefix test-top-half-symbol-seed-,$(TB_HALF_SYMBOL_SEEDS))

# The same tests with every clock gate forced open. Each must match the model and send exactly the
# records of its gated run, which it reads from that run's log.
TB_OPEN_TESTS := capacity noise
TB_DIGEST = grep -o "record digest [0-9a-f]* over [0-9]* records"

define tb_open_rule
.PHONY: test-top-$(1)-open
test-top-$(1)-open: test-top-$(1)
	@mkdir -p $$(TB_OUT)
	$$(SIM_RUN) $$(TB_SIM_ARGS) +TEST=$(subst -,_,$(1)) +SEED_NAME=top_$(subst -,_,$(1)) +GATES_OPEN \
		2>&1 | tee $$(TB_OUT)/$(1)-open.log
	gated="$$$$($$(TB_DIGEST) $$(TB_OUT)/$(1).log)"; open="$$$$($$(TB_DIGEST) $$(TB_OUT)/$(1)-open.log)"; \
	test -n "$$$$gated" && test "$$$$gated" = "$$$$open" || \
		{ echo "test-top-$(1)-open: records differ from the gated run ($$$$open, gated $$$$gated)"; exit 1; }
endef

$(foreach test,$(TB_OPEN_TESTS),$(eval $(call tb_open_rule,$(test))))

TESTS += $(addprefix test-top-,$(addsuffix -open,$(TB_OPEN_TESTS)))

# Reduced builds, each against the model reset with the same options
TB_BUILD_TESTS := modes-4800 moderate
TB_REDUCED_BUILDS := no_qpsk no_esn0
TB_BUILD_TARGETS :=

define tb_build_rule
.PHONY: test-top-$(subst _,-,$(1))-$(2)
test-top-$(subst _,-,$(1))-$(2): tb-dut
	@mkdir -p $$(TB_OUT)
	$$(SIM_RUN) $$(DEFINES_$(1)) $$(TB_SIM_ARGS) +TEST=$(subst -,_,$(2)) \
		+SEED_NAME=top_$(subst -,_,$(2)) 2>&1 | tee $$(TB_OUT)/$(subst _,-,$(1))-$(2).log
TB_BUILD_TARGETS += test-top-$(subst _,-,$(1))-$(2)
endef

$(foreach build,$(TB_REDUCED_BUILDS),$(foreach test,$(TB_BUILD_TESTS),$(eval $(call tb_build_rule,$(build),$(test)))))

# Tests of BPSK alone, also run in the build without QPSK
TB_NO_QPSK_TESTS := uw-limit-low
$(foreach test,$(TB_NO_QPSK_TESTS),$(eval $(call tb_build_rule,no_qpsk,$(test))))

TESTS += $(TB_BUILD_TARGETS)

# Every RTL module starts from random two-state values, flops and RAMs alike
TB_RANDOM_MODULES = $(filter-out %_pkg,$(basename $(notdir $(shell cat $(RTL_LIST)))))

.PHONY: test-top-random-start
test-top-random-start: tb-dut
	@mkdir -p $(TB_OUT)
	$(SIM_RUN) $(call sim_random_start,$(TB_RANDOM_MODULES)) $(TB_SIM_ARGS) +TEST=random_start \
		+SEED_NAME=top_random_start 2>&1 | tee $(TB_OUT)/random-start.log

TESTS += test-top-random-start
KNOWN_ISSUES += $(addprefix test-top-,$(TB_KNOWN_ISSUES))

# Tests on the PDK's SRAM macro models. Only there do the two-port RAMs leave a read of the
# address being written undefined and check for it, so these runs catch such collisions.
TB_MACRO_TESTS := modes-4800 modes-2400 capacity

define tb_macro_rule
.PHONY: test-top-macros-$(1)
test-top-macros-$(1): tb-dut $$(PLAIN_CELL_MODELS)
	@mkdir -p $$(TB_OUT)
	$$(SIM_RUN) +define+CBD_SRAM_MACROS $$(SIM_SRAM_MODELS) $$(TB_SIM_ARGS) +TEST=$(subst -,_,$(1)) \
		+SEED_NAME=top_$(subst -,_,$(1)) 2>&1 | tee $$(TB_OUT)/macros-$(1).log
endef

$(foreach test,$(TB_MACRO_TESTS),$(eval $(call tb_macro_rule,$(test))))

# With a clock gate cell on every register bank the runs on the macro models are the longest of the
# top-level runs (12 minutes for the modes test at 4,800 baud and 105 for the capacity test on a
# loaded machine), so they run as test-macros, outside make test.
.PHONY: test-macros
test-macros: $(addprefix test-top-macros-,$(TB_MACRO_TESTS))

.PHONY: tb-dut tb-verilator tb-verilator-run

# The testbench needs the integrated top level, so a missing one fails the test
tb-dut:
	@test -f rtl/cbd_top.sv || { echo "test-top: rtl/cbd_top.sv does not exist"; exit 1; }


# VERILATOR BUILD

# C goes through the C compiler, because Verilator compiles .c files as C++
TB_C_FLAGS := -std=c99 -O2 -Wall -Wextra -pedantic
TB_VERILATOR_DIR := $(TB_OUT)/verilator
TB_VERILATOR_FLAGS ?= --binary --timing --assert --timescale 1ns/1ps -O2 -j 2
TB_COVERAGE ?=
TB_TEST ?= modes_4800

$(TB_OUT)/c/libcbd_tb.a: dv/channel/cbd_channel.c $(wildcard dv/model/*.c dv/model/*.h)
	@mkdir -p $(@D)
	rm -f $@ $(@D)/*.o
	for source in $(TB_C); do \
		$(CC) $(TB_C_FLAGS) -Idv/channel -I$(MODEL_DIR) -c -o $(@D)/$$(basename $$source .c).o $$source; \
	done
	ar rcs $@ $(@D)/*.o

tb-verilator: $(TB_OUT)/c/libcbd_tb.a
	$(VERILATOR) $(TB_VERILATOR_FLAGS) $(if $(TB_COVERAGE),--coverage-line --coverage-user) \
		-Mdir $(TB_VERILATOR_DIR) --top-module $(TB_TOP) rtl/lint_waivers.vlt -f $(RTL_LIST) $(TB_INCLUDES) \
		$(TB_SOURCES) $(abspath $<) -LDFLAGS -lm

tb-verilator-run:
	$(TB_VERILATOR_DIR)/V$(TB_TOP) +TEST=$(TB_TEST) +SEED_NAME=top_$(TB_TEST) +verilator+seed+$(SEED) +verilator+error+limit+200

# COVERAGE

# Line and branch coverage of the RTL and the cover points of cbd_tb_cover.sv, from every
# top-level test of the default build, in a Verilator build of its own. Each test is a make job
# of its own, so make -j runs them side by side.
COVERAGE_OUT := $(BUILD)/coverage
COVERAGE_BUILD := $(COVERAGE_OUT)/verilator
COVERAGE_MINIMUM := 90
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.tsv
COVERAGE_CONTROL := dv/tb/cbd_tb_coverage.vlt
COVERAGE_SOURCES := dv/tb/cbd_tb_cover.sv $(TB_SOURCES)

# The testbench starts the reset synchronizer at one (see tb_cbd_top.sv), which Verilator reports
# as a second driver of it.
COVERAGE_VERILATOR_FLAGS := -Wno-MULTIDRIVEN

# The block's model is compiled with optimization. The start-up code and the files that hold only
# test processes are compiled without it, because they run seldom and take most of the compile time.
# Those files skip the precompiled header, which GCC refuses at another optimization level.
COVERAGE_CXX_FLAGS := OPT_FAST=-O2 OPT_GLOBAL=-O2 OPT_SLOW=
COVERAGE_PROCESS_FILES = awk '/^[A-Za-z_].*\) \{$$/ { if ($$1 == "VlCoroutine") processes++; else others++ } \
	END { exit !(processes && !others) }'

# The random start is not run here, because Verilator draws random initial values for the
# testbench's own variables as well as for the block's. The longest runs are listed first, so that
# make -j starts them first.
COVERAGE_LONG_TESTS := stall-ring capacity nominal drop capacity-close slip
COVERAGE_LONG_TESTS += interrupts
COVERAGE_TESTS := $(COVERAGE_LONG_TESTS) $(filter-out $(COVERAGE_LONG_TESTS),$(TB_TESTS))

# The C library is built inside this recipe rather than as a prerequisite, so that make -j starts
# the long build as its first job instead of after the slots have filled. The C++ compile is a
# sub-make, so it takes its jobs from the slots of the calling make.
$(COVERAGE_BUILD)/V$(TB_TOP): $(wildcard dv/channel/*.[ch] dv/model/*.[ch]) $(shell cat $(RTL_LIST)) \
		$(COVERAGE_SOURCES) $(wildcard dv/tests/*.svh) rtl/lint_waivers.vlt $(COVERAGE_CONTROL)
	rm -rf $(COVERAGE_BUILD)
	@mkdir -p $(COVERAGE_OUT)
	$(MAKE) --no-print-directory $(TB_OUT)/c/libcbd_tb.a
	$(VERILATOR) --cc --exe --main --timing --assert --timescale 1ns/1ps -O2 $(COVERAGE_VERILATOR_FLAGS) \
		--coverage-line --coverage-user +define+CBD_TB_COVER -Mdir $(COVERAGE_BUILD) \
		--top-module $(TB_TOP) rtl/lint_waivers.vlt $(COVERAGE_CONTROL) -f $(RTL_LIST) $(TB_INCLUDES) \
		$(COVERAGE_SOURCES) $(abspath $(TB_OUT)/c/libcbd_tb.a) -LDFLAGS -lm > $(COVERAGE_OUT)/build.log 2>&1 \
		|| { tail -n 30 $(COVERAGE_OUT)/build.log; exit 1; }
	for source in $(COVERAGE_BUILD)/V$(TB_TOP)___024root__*.cpp; do \
		if $(COVERAGE_PROCESS_FILES) $$source; then \
			echo "$$(basename $$source .cpp).o: override OPT_FAST = -O0"; \
			echo "$$(basename $$source .cpp).o: override VK_PCH_I_FAST = -include V$(TB_TOP)__pch.h"; \
		fi; \
	done > $(COVERAGE_BUILD)/processes.mk
	$(MAKE) --no-print-directory -C $(COVERAGE_BUILD) -f V$(TB_TOP).mk -f processes.mk $(COVERAGE_CXX_FLAGS) \
		V$(TB_TOP) >> $(COVERAGE_OUT)/build.log 2>&1 || { tail -n 30 $(COVERAGE_OUT)/build.log; exit 1; }

# A run passes only with a zero exit and the testbench's closing PASSED line
$(COVERAGE_OUT)/%.dat: $(COVERAGE_BUILD)/V$(TB_TOP)
	rm -f $@ $(COVERAGE_OUT)/$*.part
	$< +TEST=$(subst -,_,$*) +SEED_NAME=$(call tb_seed,$*) +verilator+seed+$(SEED) \
		+verilator+error+limit+200 +verilator+coverage+file+$(COVERAGE_OUT)/$*.part \
		> $(COVERAGE_OUT)/$*.log 2>&1 \
		&& grep -q "tb_cbd_top: $(subst -,_,$*): PASSED" $(COVERAGE_OUT)/$*.log \
		|| { tail -n 20 $(COVERAGE_OUT)/$*.log; echo "coverage: test-top-$* failed in the Verilator build"; exit 1; }
	mv $(COVERAGE_OUT)/$*.part $@

# Points that the model never counts, or counts only in its start-up code, are left out of the
# figures and listed with their number
$(COVERAGE_OUT)/unmeasured.tsv: $(COVERAGE_BUILD)/V$(TB_TOP) scripts/coverage_uncounted.py
	$(PYTHON) scripts/coverage_uncounted.py $(COVERAGE_BUILD) > $@

COVERAGE_DATA := $(addprefix $(COVERAGE_OUT)/,$(addsuffix .dat,$(COVERAGE_TESTS)))

# Cover points that may stay unhit, each with its reason or the test that is to hit it
COVERAGE_UNHIT := dv/coverage_unhit.tsv

# make runs the goals of one call in order and starts the runs of a model built during the call only
# after every other goal has its jobs out, so .ci/run builds the model in a call of its own
.PHONY: coverage coverage-model
coverage-model: $(COVERAGE_BUILD)/V$(TB_TOP)

coverage: $(COVERAGE_DATA) $(COVERAGE_OUT)/unmeasured.tsv
	verilator_coverage --write $(COVERAGE_OUT)/merged.dat $(COVERAGE_DATA)
	$(PYTHON) scripts/coverage_summary.py $(COVERAGE_OUT)/merged.dat --exclusions $(COVERAGE_EXCLUSIONS) \
		--cover dv/tb/cbd_tb_cover.sv --unhit $(COVERAGE_UNHIT) --tests "$(addprefix test-top-,$(COVERAGE_TESTS))" \
		--minimum $(COVERAGE_MINIMUM) --unmeasured $(COVERAGE_OUT)/unmeasured.tsv \
		--uncovered $(COVERAGE_OUT)/uncovered.txt | tee $(COVERAGE_OUT)/summary.txt
