# Layout of the default build with the SRAM macros, one unit at a time

PNR_UNITS := cbd_sample_ring cbd_regs cbd_record_out cbd_scheduler cbd_scanner cbd_frame_sync \
	cbd_allocator cbd_front cbd_back
PNR_OUT = $(BUILD)/pnr
PNR_SDC := syn/cbd_unit.sdc
PNR_CONFIG := syn/pnr/config.mk
PNR_CORES ?= 3
FLOW_HOME ?= /opt/orfs/flow
RTL_FILES := $(shell grep -v '^\s*\(#\|//\|$$\)' $(RTL_LIST))

PNR_FLOW_FILES := $(PNR_CONFIG) syn/pnr/layout.sdc syn/pnr/pdn.tcl syn/pnr/final_report.tcl $(PNR_SDC)
pnr_results = $(PNR_OUT)/$(1)/flow/results/ihp-sg13g2/$(1)/base

.PHONY: pnr pnr-units equivalence $(addprefix pnr-,$(PNR_UNITS)) $(addprefix equivalence-,$(PNR_UNITS))

# One layout at a time, to keep within the memory the machine shares
.NOTPARALLEL: pnr-units equivalence

# Unit netlists stay after the run, since the layout reads them, and a missing one is not built
# again while its layout is newer than the sources.
.SECONDARY: $(foreach unit,$(PNR_UNITS),$(PNR_OUT)/$(unit)/synth/netlist.v)

# The flow starts from an empty folder, so that no stage of an older run is taken.
$(PNR_OUT)/%/flow/routed.v: $(PNR_OUT)/%/synth/netlist.v $(PNR_FLOW_FILES)
	rm -rf $(@D)
	mkdir -p $(@D)
	start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) \
		DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$* \
		SYNTH_NETLIST_FILES=$(abspath $<) OPENROAD_EXE=$(PNR_OPENROAD_EXE) \
		NUM_CORES=$(PNR_CORES) WORK_HOME=$(abspath $(@D)) \
		$(abspath $(call pnr_results,$*))/6_final.v > $(@D)/flow.log 2>&1 \
		|| { tail -30 $(@D)/flow.log; exit 1; }; \
	echo "wall_s $$(( $$(date +%s) - start ))" > $(@D)/time.txt
	cp $(call pnr_results,$*)/6_final.v $@

$(foreach unit,$(PNR_UNITS),$(eval pnr-$(unit): $(PNR_OUT)/$(unit)/flow/routed.v))
$(foreach unit,$(PNR_UNITS),$(eval equivalence-$(unit): $(PNR_OUT)/$(unit)/eq/equivalent))

# Equivalence of each routed netlist with its RTL, on the layouts of make pnr
equivalence: $(foreach unit,$(PNR_UNITS),$(PNR_OUT)/$(unit)/eq/equivalent)

# Every layout comes first, since an equivalence check can take up to its budget of an hour.
pnr-units: $(foreach unit,$(PNR_UNITS),$(PNR_OUT)/$(unit)/flow/routed.v) \
	$(foreach unit,$(PNR_UNITS),$(PNR_OUT)/$(unit)/eq/equivalent)

# Layout and equivalence of every unit, then the summary, which fails on any missed check or
# unread report. A unit that fails does not stop the others.
pnr:
	status=0; \
	$(MAKE) --no-print-directory -k pnr-units || status=1; \
	$(PYTHON) syn/pnr/pnr_report.py $(PNR_OUT) $(PNR_UNITS) --output $(PNR_OUT)/summary.txt || status=1; \
	exit $$status
