# POWER

# The netlist of make synth runs in the top-level testbench as in make gatesim and dumps every cell
# pin over a window of samples. OpenSTA reads each dump and reports the power at the typical corner.
POWER_OUT := $(BUILD)/power
POWER_NETLIST ?= $(GATESIM_NETLIST)
POWER_CORNER ?= typ_1p20V_25C
POWER_SDC ?= $(SYNTH_SDC)
POWER_PYTHON ?= $(PYTHON)
STA ?= sta

POWER_LIB_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref
POWER_LIBS = $(POWER_LIB_DIR)/sg13g2_stdcell/lib/sg13g2_stdcell_$(POWER_CORNER).lib \
	$(wildcard $(POWER_LIB_DIR)/sg13g2_sram/lib/*_$(POWER_CORNER).lib)

# The empty band may draw at most this share of the 32-burst load
POWER_RATIO_MAX ?= 0.20

# CASES

# The load: from 1,024 samples after the first BUSY poll with all 32 contexts busy, 256 samples
# (two scanner frames). The empty band: samples 1,024 to 2,943 of the capacity test, at the
# nominal rate, before its first burst starts and after the scanner has filled its moving sums.
# The stress case is the same window of the noise test, which runs near the scanner rate. Each
# run goes on past its window until a record has matched the model.
POWER_load_TEST := capacity
POWER_load_WINDOW := +VCD_BUSY=32 +VCD_FROM=1024 +VCD_SAMPLES=256
POWER_empty_TEST := capacity
POWER_empty_WINDOW := +VCD_FROM=1024 +VCD_SAMPLES=1920
POWER_stress_TEST := noise
POWER_stress_WINDOW := +VCD_FROM=1024 +VCD_SAMPLES=1920
POWER_CASES := load empty stress

# The dumps take a functional model of the clock gate cell, because the nets inside the PDK's
# model toggle with the clock in each of the 702 gate cells and would swell every dump.
# make power-gate-model compares the two models at the cell pins.
POWER_GATE_MODEL := dv/models/sg13g2_slgcp_1.sv
POWER_NETLIST_SIM_ARGS = $(subst $(GATESIM_NETLIST),$(POWER_NETLIST),$(GATESIM_SIM_ARGS))
POWER_SIM_INPUTS = $(POWER_NETLIST) $(POWER_GATE_MODEL) $(TB_SOURCES) $(TB_C) \
	$(wildcard dv/tests/*.svh dv/model/*.h dv/channel/*.h)

.PHONY: power power-vcd power-gate-model

# Arguments: case, models ahead of the netlist's, test, window. The simulator stamps the end of the
# run after the closed dump, and OpenSTA would take that stamp as the end of the window, so it is
# cut off.
define power_sim_rule
$$(POWER_OUT)/$(1).vcd: $$(POWER_SIM_INPUTS) | gatesim-check-netlist
	@mkdir -p $$(POWER_OUT)
	$$(SIM_RUN) $(2) $$(POWER_NETLIST_SIM_ARGS) +TEST=$(3) +SEED_NAME=top_$(3) +VCD=$$@.part \
		$(4) +VCD_STOP 2>&1 | tee $$(POWER_OUT)/$(1).sim.log
	grep -q "activity dump closes" $$(POWER_OUT)/$(1).sim.log
	grep -q "stopped after the activity dump" $$(POWER_OUT)/$(1).sim.log
	last=$$$$(tail -n 1 $$@.part); if [[ $$$$last == \#* ]]; then truncate -s -$$$$(( $$$${#last} + 1 )) $$@.part; fi
	test "$$$$(tail -n 1 $$@.part)" = '$$$$end'
	mv $$@.part $$@
endef

define power_rules
$$(eval $$(call power_sim_rule,$(1),$$(POWER_GATE_MODEL),$$(POWER_$(1)_TEST),$$(POWER_$(1)_WINDOW)))

$$(POWER_OUT)/$(1).power.txt: $$(POWER_OUT)/$(1).vcd scripts/power.tcl $$(POWER_SDC)
	POWER_LIBS="$$(POWER_LIBS)" POWER_NETLIST=$$(POWER_NETLIST) POWER_SDC=$$(POWER_SDC) \
		POWER_VCD=$$< POWER_SCOPE=$$(TB_TOP)/u_dut \
		$$(STA) -no_init -no_splash -exit scripts/power.tcl > $$@.part 2>&1 || \
		{ tail -20 $$@.part; exit 1; }
	grep -q "^POWER end" $$@.part || { tail -20 $$@.part; exit 1; }
	mv $$@.part $$@
endef

$(foreach case,$(POWER_CASES),$(eval $(call power_rules,$(case))))

# CLOCK GATE MODEL

# The noise test over two scanner frames near the scanner rate, in which the engine runs, once with
# each model of the clock gate cell. Every gate's pins must carry the same waveforms.
POWER_GATE_CHECK_WINDOW := +VCD_FROM=1024 +VCD_SAMPLES=256
$(eval $(call power_sim_rule,gate-functional,$(POWER_GATE_MODEL),noise,$(POWER_GATE_CHECK_WINDOW)))
$(eval $(call power_sim_rule,gate-pdk,,noise,$(POWER_GATE_CHECK_WINDOW)))

power-gate-model: $(POWER_OUT)/gate-pdk.vcd $(POWER_OUT)/gate-functional.vcd scripts/gate_model_compare.py
	$(POWER_PYTHON) scripts/gate_model_compare.py $(POWER_OUT)/gate-pdk.vcd \
		$(POWER_OUT)/gate-functional.vcd | tee $(POWER_OUT)/gate-model.txt

power-vcd: $(foreach case,$(POWER_CASES),$(POWER_OUT)/$(case).vcd)

power: $(foreach case,$(POWER_CASES),$(POWER_OUT)/$(case).power.txt)
	rm -f $(POWER_OUT)/summary.rst
	$(POWER_PYTHON) scripts/power_report.py --ratio-max $(POWER_RATIO_MAX) \
		$(foreach case,$(POWER_CASES),--$(case) $(POWER_OUT)/$(case).power.txt $(POWER_OUT)/$(case).sim.log) \
		--out $(POWER_OUT)/summary.rst
