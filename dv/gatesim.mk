# GATE-LEVEL SIMULATION

# The netlist of make synth (default build with the SRAM macros) runs in the top-level testbench
# with the PDK's cell and SRAM macro models and no timing annotation. Every flop and macro word
# starts unknown. These runs take several minutes each, so they are not part of make test.
GATESIM_OUT := $(BUILD)/gatesim
GATESIM_NETLIST ?= $(SYNTH_OUT)/cbd_top.v
GATESIM_TESTS := modes-4800 x-start

# The testbench still needs the packages for its register map and configuration
GATESIM_PACKAGES = $(filter %_pkg.sv,$(shell cat $(RTL_LIST)))
GATESIM_SIM_ARGS = +define+CBD_GATE_LEVEL $(SIM_NETLIST_MODELS) $(GATESIM_PACKAGES) $(GATESIM_NETLIST) \
	$(TB_INCLUDES) $(TB_SOURCES) $(TB_C) --top $(TB_TOP)

.PHONY: gatesim gatesim-check-netlist

# A netlist older than any RTL file is refused, so a run never stands for RTL it was not built from
gatesim-check-netlist:
	@test -f $(GATESIM_NETLIST) || { echo "gatesim: no netlist at $(GATESIM_NETLIST), run make synth"; exit 1; }
	@for source in $$(cat $(RTL_LIST)); do \
		if [ $$source -nt $(GATESIM_NETLIST) ]; then \
			echo "gatesim: $$source is newer than $(GATESIM_NETLIST), run make synth"; exit 1; \
		fi; \
	done

define gatesim_rule
.PHONY: gatesim-$(1)
gatesim-$(1): gatesim-check-netlist
	@mkdir -p $$(GATESIM_OUT)
	$$(SIM_RUN) $$(GATESIM_SIM_ARGS) +TEST=$(subst -,_,$(1)) +SEED_NAME=top_$(subst -,_,$(1)) \
		2>&1 | tee $$(GATESIM_OUT)/$(1).log
	@grep -q "^tb_cbd_top: $(subst -,_,$(1)): PASSED" $$(GATESIM_OUT)/$(1).log || \
		{ echo "gatesim-$(1): no pass line in the log"; exit 1; }
endef

$(foreach test,$(GATESIM_TESTS),$(eval $(call gatesim_rule,$(test))))

gatesim: $(addprefix gatesim-,$(GATESIM_TESTS))
