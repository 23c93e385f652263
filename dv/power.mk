# POWER

# Activity comes from the RTL simulation of two top-level tests in the macro build, over a window
# each, and is mapped by name onto the netlist of make synth. OpenSTA reports the power of each
# case at the typical corner.
POWER_OUT := $(BUILD)/power
POWER_NETLIST ?= $(BUILD)/synth/cbd_top_flat.v
POWER_CORNER ?= typ_1p20V_25C
POWER_SDC ?= $(SYNTH_SDC)
POWER_PYTHON ?= $(PYTHON)
STA ?= sta

POWER_LIB_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref
POWER_LIBS = $(POWER_LIB_DIR)/sg13g2_stdcell/lib/sg13g2_stdcell_$(POWER_CORNER).lib \
	$(wildcard $(POWER_LIB_DIR)/sg13g2_sram/lib/*_$(POWER_CORNER).lib)

# At most this share of the state nets (register, macro, clock gate and port) may lack activity
# from the dump
POWER_UNMAPPED_MAX ?= 0.005
# The empty band may draw at most this share of the 32-burst load
POWER_RATIO_MAX ?= 0.20

# The load: from 1,024 samples after the first BUSY poll with all 32 contexts busy, 256 samples
# (two scanner frames, 213,248 cycles). The empty band: samples 1,024 to 2,943 of the noise
# test, before its first burst starts and after the scanner has filled its moving sums. Each run
# ends when its window closes, once the records sent so far have matched the model, so a power
# run does not stand for a pass of its test.
POWER_load_TEST := capacity
POWER_load_WINDOW := +VCD_BUSY=32 +VCD_FROM=1024 +VCD_SAMPLES=256 +VCD_STOP
POWER_idle_TEST := noise
POWER_idle_WINDOW := +VCD_FROM=1024 +VCD_SAMPLES=1920 +VCD_STOP

# The noise test runs near the scanner rate, where the scanner works half of the time. The same
# window of the capacity test, before its first burst, gives the empty band at the nominal rate.
# It is reported beside the required case.
POWER_quiet_TEST := capacity
POWER_quiet_WINDOW := +VCD_FROM=1024 +VCD_SAMPLES=1920 +VCD_STOP
POWER_CASES := load idle quiet

# The dumps take a functional model of the clock gate cell. The PDK's model has nets inside each of
# its several hundred gates that toggle with the clock, which took the dump of the empty band to
# 2.3 GB, and the cell's pins carry the same waveforms with either model.
POWER_GATE_MODEL := dv/models/sg13g2_slgcp_1.sv
POWER_SIM_ARGS = +define+CBD_SRAM_MACROS $(POWER_GATE_MODEL) $(SIM_SRAM_MODELS) $(SIM_DUMP_FLAGS) $(TB_SIM_ARGS)

.PHONY: power power-vcd power-check-netlist

define power_rules
$$(POWER_OUT)/$(1).vcd: $$(wildcard rtl/*.sv dv/tb/*.sv dv/tests/*.svh dv/model/*.c dv/channel/*.c) \
		$$(PLAIN_CELL_MODELS) $$(POWER_GATE_MODEL)
	@mkdir -p $$(POWER_OUT)
	$$(SIM_RUN) $$(POWER_SIM_ARGS) +TEST=$$(POWER_$(1)_TEST) +SEED_NAME=top_$$(POWER_$(1)_TEST) \
		+VCD=$$@.part $$(POWER_$(1)_WINDOW) 2>&1 | tee $$(POWER_OUT)/$(1).sim.log
	grep -q "activity dump closes" $$(POWER_OUT)/$(1).sim.log
	grep -q "stopped after the activity dump" $$(POWER_OUT)/$(1).sim.log
	mv $$@.part $$@

$$(POWER_OUT)/$(1).activity.tcl: $$(POWER_OUT)/$(1).vcd $$(POWER_NETLIST) scripts/power_map.py
	$$(POWER_PYTHON) scripts/power_map.py --vcd $$< --scope tb_cbd_top.u_dut \
		--netlist $$(POWER_NETLIST) --liberty $$(POWER_LIBS) --out $$@.part \
		--units $$(POWER_OUT)/$(1).units.tcl --summary $$(POWER_OUT)/$(1).map.txt \
		--unmapped-max $$(POWER_UNMAPPED_MAX)
	mv $$@.part $$@

$$(POWER_OUT)/$(1).power.txt: $$(POWER_OUT)/$(1).activity.tcl scripts/power.tcl $$(POWER_SDC)
	POWER_LIBS="$$(POWER_LIBS)" POWER_NETLIST=$$(POWER_NETLIST) POWER_SDC=$$(POWER_SDC) \
		POWER_ACTIVITY=$$< POWER_UNITS=$$(POWER_OUT)/$(1).units.tcl \
		$$(STA) -no_init -no_splash -exit scripts/power.tcl > $$@.part 2>&1 || \
		{ tail -20 $$@.part; exit 1; }
	grep -q "^POWER end" $$@.part || { tail -20 $$@.part; exit 1; }
	mv $$@.part $$@
endef

$(foreach case,$(POWER_CASES),$(eval $(call power_rules,$(case))))

power-check-netlist:
	@test -f $(POWER_NETLIST) || { echo "power: no netlist at $(POWER_NETLIST), run make synth"; exit 1; }

power-vcd: $(foreach case,$(POWER_CASES),$(POWER_OUT)/$(case).vcd)

power: power-check-netlist $(foreach case,$(POWER_CASES),$(POWER_OUT)/$(case).power.txt)
	rm -f $(POWER_OUT)/summary.rst
	$(POWER_PYTHON) scripts/power_report.py --load $(POWER_OUT)/load.power.txt \
		--idle $(POWER_OUT)/idle.power.txt --quiet $(POWER_OUT)/quiet.power.txt \
		--ratio-max $(POWER_RATIO_MAX) \
		--out $(POWER_OUT)/summary.rst
