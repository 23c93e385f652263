# OPEN-GATE RUNS

# Top-level tests with every clock gate forced open from the testbench and the bank hold checks
# compiled in. Their records and counters must match the model as in the gated runs.
TB_OPEN_TESTS := capacity noise writes apb

define tb_open_rule
.PHONY: test-top-banks-open-$(1)
test-top-banks-open-$(1): tb-dut
	@mkdir -p $$(TB_OUT)
	$$(SIM_RUN) +define+CBD_GATES_OPEN $$(TB_SIM_ARGS) +TEST=$(subst -,_,$(1)) +SEED_NAME=top_$(subst -,_,$(1)) \
		2>&1 | tee $$(TB_OUT)/banks-open-$(1).log
endef

$(foreach test,$(TB_OPEN_TESTS),$(eval $(call tb_open_rule,$(test))))

TESTS += $(addprefix test-top-banks-open-,$(TB_OPEN_TESTS))
