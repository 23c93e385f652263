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
	stop-early stall-ring reset-idle wake reset-traffic x-start

TB_KNOWN_ISSUES :=

# A test is named by its target; its seed name is the target with underscores
define tb_test_rule
.PHONY: test-top-$(1)
test-top-$(1): tb-dut
	@mkdir -p $$(TB_OUT)
	$$(SIM_RUN) $$(TB_SIM_ARGS) +TEST=$(subst -,_,$(1)) +SEED_NAME=top_$(subst -,_,$(1)) \
		2>&1 | tee $$(TB_OUT)/$(1).log
endef

$(foreach test,$(TB_TESTS) $(TB_KNOWN_ISSUES),$(eval $(call tb_test_rule,$(test))))

TESTS += $(addprefix test-top-,$(TB_TESTS))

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
test-top-macros-$(1): tb-dut
	@mkdir -p $$(TB_OUT)
	$$(SIM_RUN) +define+CBD_SRAM_MACROS $$(SIM_SRAM_MODELS) $$(TB_SIM_ARGS) +TEST=$(subst -,_,$(1)) \
		+SEED_NAME=top_$(subst -,_,$(1)) 2>&1 | tee $$(TB_OUT)/macros-$(1).log
endef

$(foreach test,$(TB_MACRO_TESTS),$(eval $(call tb_macro_rule,$(test))))

TESTS += $(addprefix test-top-macros-,$(TB_MACRO_TESTS))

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

# Line and branch coverage of the RTL from every top-level test in the Verilator build. The build
# takes about a quarter of an hour, so this target is not part of make test.
TB_COVERAGE_TESTS := $(subst -,_,$(TB_TESTS))

.PHONY: coverage
coverage:
	$(MAKE) --no-print-directory tb-verilator TB_COVERAGE=1
	@mkdir -p $(TB_OUT)/coverage
	for test in $(TB_COVERAGE_TESTS); do \
		$(TB_VERILATOR_DIR)/V$(TB_TOP) +TEST=$$test +SEED_NAME=top_$$test +verilator+seed+$(SEED) \
			+verilator+coverage+file+$(TB_OUT)/coverage/$$test.dat > $(TB_OUT)/coverage/$$test.log 2>&1 || \
			{ echo "coverage: test $$test failed"; exit 1; }; \
	done
	verilator_coverage --write-info $(TB_OUT)/coverage/merged.info $(TB_OUT)/coverage/*.dat
	$(PYTHON) scripts/coverage_summary.py $(TB_OUT)/coverage/merged.info | tee $(TB_OUT)/coverage/summary.txt
