SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:
.DEFAULT_GOAL := all

BUILD ?= build
TOP ?= cbd_top
RTL_LIST ?= rtl/cbd.f
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang

# Until the top level exists, lint and elaboration run on the shared wrappers
WRAPPER_TOPS := cbd_sram_1p cbd_sram_2p cbd_clock_gate cbd_reset_sync
LINT_TOPS ?= $(if $(wildcard rtl/$(TOP).sv),$(TOP),$(WRAPPER_TOPS))
# The clock gate holds the one latch and is a black box to the elaboration check, so it is no top there
ELAB_TOPS ?= $(filter-out cbd_clock_gate,$(LINT_TOPS))

# BUILDS

BUILDS := default no_qpsk no_esn0 no_qpsk_esn0
DEFINES_default :=
DEFINES_no_qpsk := +define+CBD_NO_QPSK
DEFINES_no_esn0 := +define+CBD_NO_ESN0
DEFINES_no_qpsk_esn0 := +define+CBD_NO_QPSK +define+CBD_NO_ESN0

# PDK MODELS

PDK_ROOT ?= /opt/pdk
SRAM_MODEL_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
SRAM_CORE_MODELS = $(addprefix $(SRAM_MODEL_DIR)/, \
	RM_IHPSG13_1P_core_behavioral.v \
	RM_IHPSG13_1P_core_behavioral_bm_bist.v \
	RM_IHPSG13_2P_core_behavioral_ideal.v \
	RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v)
CELL_MODEL_SOURCE = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_stdcell.v

# RTL runs on the macro models take this copy of the cell models without specify blocks. The
# module paths of the clock gate cell, though all of zero delay, made those runs many times slower.
PLAIN_CELL_MODELS = $(BUILD)/models/sg13g2_stdcell_plain.v

$(PLAIN_CELL_MODELS): $(CELL_MODEL_SOURCE) scripts/plain_cell_models.py
	@mkdir -p $(@D)
	$(PYTHON) scripts/plain_cell_models.py $< --out $@ --require sg13g2_slgcp_1

# TESTS

# Each fragment adds its targets to TESTS, or to KNOWN_ISSUES for a test that is known to fail
TESTS :=
KNOWN_ISSUES :=

include syn/synth.mk
include syn/pnr/pnr.mk
include tools/tools.mk
include $(sort $(wildcard dv/*.mk dv/*/*.mk))

.PHONY: all lint test elab synth tables tables-check clean

all: lint test elab

# LINT

VERILATOR_LINT = $(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt
SLANG_LINT = $(SLANG) --quiet -Wextra -Werror

define lint_rules
.PHONY: lint-verilator-$(1)-$(2) lint-slang-$(1)-$(2)
lint-verilator-$(1)-$(2):
	$$(VERILATOR_LINT) $$(DEFINES_$(1)) -f $$(RTL_LIST) --top-module $(2)
lint-slang-$(1)-$(2):
	$$(SLANG_LINT) $$(DEFINES_$(1)) -f $$(RTL_LIST) --top $(2)
LINT_TARGETS += lint-verilator-$(1)-$(2) lint-slang-$(1)-$(2)
endef

LINT_TARGETS :=
$(foreach build,$(BUILDS),$(foreach top,$(LINT_TOPS),$(eval $(call lint_rules,$(build),$(top)))))

lint: tables-check $(LINT_TARGETS)

# ELABORATION CHECK

define elab_rules
.PHONY: elab-$(1)-$(2)
elab-$(1)-$(2): TOP = $(2)
elab-$(1)-$(2): ELAB_DEFINES = $(DEFINES_$(1))
elab-$(1)-$(2):
	$$(ELAB_CMD)
ELAB_TARGETS += elab-$(1)-$(2)
endef

ELAB_TARGETS :=
$(foreach build,$(BUILDS),$(foreach top,$(ELAB_TOPS),$(eval $(call elab_rules,$(build),$(top)))))

elab: $(ELAB_TARGETS)

# SIMULATION TESTS

test: $(TESTS)
	@test -n "$(strip $(TESTS))" || { echo "test: no tests listed"; exit 1; }
	@failed=0; \
	for known in $(KNOWN_ISSUES); do \
		if $(MAKE) --no-print-directory $$known; then \
			echo "test: known issue $$known now passes"; \
		else \
			echo "test: known issue $$known fails"; failed=$$((failed + 1)); \
		fi; \
	done; \
	echo "test: $$failed of $(words $(KNOWN_ISSUES)) known issues failing"; \
	echo "test: $(words $(TESTS)) passed, 0 failed"

# CONSTANT TABLES

tables:
	$(PYTHON) scripts/gen_tables.py

tables-check:
	rm -rf $(BUILD)/tables
	$(PYTHON) scripts/gen_tables.py --root $(BUILD)/tables
	diff -u rtl/cbd_tables_pkg.sv $(BUILD)/tables/rtl/cbd_tables_pkg.sv
	diff -u dv/model/cbd_tables.h $(BUILD)/tables/dv/model/cbd_tables.h

clean:
	rm -rf $(BUILD)
