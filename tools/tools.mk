# SIMULATION

SEED ?= 1
SIM ?= poppy sim
# A run ends at its 200th error, as the coverage runs do, so that an assertion that fails in every
# cycle cannot fill the log
SIM_FLAGS ?= --timescale 1ns/1ps --seed $(SEED) --stop-after-errors 200
SIM_RUN = $(SIM) $(SIM_FLAGS)

# Start the named modules from random two-state values drawn from SEED
sim_random_start = --two-state=random:$(SEED) $(foreach module,$(1),--two-state-module $(module))

SIM_CELL_UDPS = -v $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_udp.v
SIM_MACRO_MODELS = -y $(SRAM_MODEL_DIR) +libext+.v $(addprefix -v ,$(SRAM_CORE_MODELS))

# Behavioural models of the SRAM macros, for builds with CBD_SRAM_MACROS. The clock gate cell comes
# from the copy without specify blocks, because -nospecify leaves Poppy as slow on the cell's
# zero-delay module paths as with them on.
SIM_SRAM_MODELS = +define+FUNCTIONAL $(SIM_CELL_UDPS) -v $(PLAIN_CELL_MODELS) $(SIM_MACRO_MODELS)

# Netlists without timing annotation: the PDK's cell and SRAM macro models with their specify
# blocks off
SIM_NETLIST_MODELS = -nospecify +define+FUNCTIONAL $(SIM_CELL_UDPS) -v $(CELL_MODEL_SOURCE) \
	$(SIM_MACRO_MODELS)

# ELABORATION CHECK

# TOP and ELAB_DEFINES are set for each run by the top Makefile
ELAB_CMD = gatesyn lint --top $(TOP) --rules chip --no-latches --blackbox cbd_clock_gate $(ELAB_DEFINES) -f $(RTL_LIST)

# SYNTHESIS

# syn/synth.mk gives SYNTH_TOP, SYNTH_DEFINES, SYNTH_UNITS, SYNTH_SDC and SYNTH_CORNER
SYNTH_OUT = $(BUILD)/synth
SYNTH_THREADS ?= 3
SYNTH_CELL_LIB = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_$(SYNTH_CORNER).lib

# The run writes the netlist, both as kept by unit and flat, and gatesyn's reports into SYNTH_OUT.
# tools/synth_report.py then sums them by unit into summary.txt and fails on any line it does not
# know.
synth:
	@mkdir -p $(SYNTH_OUT)
	rm -f $(SYNTH_OUT)/*.rpt $(SYNTH_OUT)/summary.txt
	gatesyn tools/synth.tcl top=$(SYNTH_TOP) rtl_list=$(RTL_LIST) sdc=$(SYNTH_SDC) \
		out=$(SYNTH_OUT) threads=$(SYNTH_THREADS) corner=$(SYNTH_CORNER) \
		"defines=$(SYNTH_DEFINES)" "units=$(SYNTH_UNITS)" 2>&1 | tee $(SYNTH_OUT)/synth.log
	$(PYTHON) tools/synth_report.py $(SYNTH_OUT) --top $(SYNTH_TOP) --log $(SYNTH_OUT)/synth.log \
		--liberty $(SYNTH_CELL_LIB) --corner $(SYNTH_CORNER) --output $(SYNTH_OUT)/summary.txt

# LAYOUT BY UNIT

# syn/pnr/pnr.mk gives PNR_UNITS, PNR_OUT and PNR_SDC, and runs the flow with PNR_OPENROAD_EXE.
PNR_OPENROAD_EXE ?= /usr/local/bin/laypnr
PNR_SYNTH_THREADS ?= 3
# The correlator sums of the frame sync stay open in the equivalence check unless the unit is built
# without the rewrites that are hardest to prove. The scanner built that way is smaller and has more
# setup slack after layout.
PNR_PROVABLE_UNITS ?= cbd_frame_sync cbd_scanner
# Wall budget of each proof. The scanner's proof gets two hours, the checker's default, because it
# still had compare points open after one.
PNR_EQ_BUDGET_S ?= 3600
PNR_EQ_LONG_UNITS ?= cbd_scanner
PNR_EQ_LONG_BUDGET_S ?= 7200
pnr_eq_budget = $(if $(filter $(1),$(PNR_EQ_LONG_UNITS)),$(PNR_EQ_LONG_BUDGET_S),$(PNR_EQ_BUDGET_S))
PNR_SRAM_LIBS = $(sort $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/*_$(SYNTH_CORNER).lib))

# Each unit is synthesized alone, flat, with the stages that guide the equivalence check.
$(PNR_OUT)/%/synth/netlist.v: $(RTL_FILES) $(PNR_SDC) tools/unit_synth.tcl tools/clock_count.tcl
	rm -rf $(@D)
	mkdir -p $(@D)
	gatesyn tools/unit_synth.tcl top=$* rtl_list=$(RTL_LIST) sdc=$(PNR_SDC) out=$(@D) \
		stages=$(@D)/stages threads=$(PNR_SYNTH_THREADS) corner=$(SYNTH_CORNER) \
		provable=$(if $(filter $*,$(PNR_PROVABLE_UNITS)),1,0) \
		"defines=$(SYNTH_DEFINES)" > $(@D)/synth.log 2>&1 || { tail -20 $(@D)/synth.log; exit 1; }
	awk '$$1 == "registers" && $$3 == "unclocked" && $$5 == "tied" && NF == 6 { found = 1; if ($$4 != 0) bad = 1 } \
		END { exit !(found && !bad) }' $(@D)/clocks.rpt \
		|| { echo "$*: registers without a clock, or no count"; cat $(@D)/clocks.rpt; exit 1; }
	mv $(@D)/$*.v $@

# EQUIVALENCE OF THE ROUTED NETLIST

# The check runs in the unit's folder, since it refuses inputs in its working folder. Only exit 0
# passes; a difference (1), no answer (2) or a refused input fails the target.
$(PNR_OUT)/%/eq/equivalent: $(PNR_OUT)/%/flow/routed.v
	rm -rf $(@D)
	mkdir -p $(@D)
	gatesyn ref --top $* --lib $(SYNTH_CELL_LIB) $(addprefix --lib ,$(PNR_SRAM_LIBS)) \
		-o $(@D)/ref.v --findings $(@D)/ref.findings $(addprefix +define+,$(SYNTH_DEFINES)) \
		-f $(RTL_LIST) > $(@D)/ref.log 2>&1 || { cat $(@D)/ref.log; exit 1; }
	tools/eq_job.sh $* $(@D)/ref.v $(call pnr_eq_budget,$*) $(SYNTH_CELL_LIB) $(PNR_SRAM_LIBS) \
		> $(@D)/job.yaml
	status=0; (cd $(PNR_OUT)/$* && eqcheck --config eq/job.yaml > eq/eqcheck.out 2>&1) || status=$$?; \
		tail -3 $(@D)/eqcheck.out; \
		echo "$* equivalence exit $$status" > $(@D)/verdict.txt; test $$status -eq 0
	touch $@
