# MUTANTS

# Deliberate test bugs from the table, each planted in its own copy of the repository under
# $(MUTANT_OUT).
MUTANT_TABLE := dv/mutants/table.tsv
MUTANT_OUT = $(BUILD)/mutants
MUTANT_ALL_UNITS := ring scanner allocator regs scheduler front back frame_sync record idle
MUTANT_UNITS ?= ring scanner allocator regs scheduler front back frame_sync record idle

TESTS += mutants
MUTANT_TIMEOUT ?= 600
# Rows side by side on half of the cores, so that the wall-clock limit of a row keeps its margin
MUTANT_JOBS ?= $(shell echo $$(( ($$(nproc) + 1) / 2 )))
MUTANT_RUN = $(PYTHON) scripts/mutants.py --table $(MUTANT_TABLE) run --out $(MUTANT_OUT) \
	--timeout $(MUTANT_TIMEOUT) --jobs $(MUTANT_JOBS)

.PHONY: mutants mutant-runs mutants-draw $(addprefix mutants-table-,$(MUTANT_ALL_UNITS))

# Every row run against its test, and the equivalence proofs of the rows that claim one
mutants: mutant-runs mutant-proofs

mutant-runs:
	$(MUTANT_RUN) --units "$(MUTANT_UNITS)"

# mutants-allocator and mutants-regs already name the units' own planted-bug scripts
$(addprefix mutants-table-,$(MUTANT_ALL_UNITS)): mutants-table-%:
	$(MUTANT_RUN) --units $*

# A later draw needs a new MUTANT_DRAW, and its rows are appended
mutants-draw:
	@test -n "$(MUTANT_DRAW)" || { echo "mutants-draw: set MUTANT_DRAW to a new random source"; exit 1; }
	$(PYTHON) scripts/mutants.py --table $(MUTANT_TABLE) draw --source $(MUTANT_DRAW)

# UNIT TEST GROUPS

# Units with several test targets are run as one group, stopping at the first failure
.PHONY: mutant-test-ring mutant-test-scanner mutant-test-front mutant-test-back

mutant-test-ring:
	$(MAKE) --no-print-directory $(filter test-ring-%,$(TESTS))

mutant-test-scanner:
	$(MAKE) --no-print-directory $(filter test-scanner-% test-divider,$(TESTS))

mutant-test-front:
	$(MAKE) --no-print-directory $(filter test-front%,$(TESTS))

mutant-test-back:
	$(MAKE) --no-print-directory $(filter test-back-%,$(TESTS))

# EQUIVALENCE PROOFS

# Rows with an equivalent disposition. The checker compares a snapshot of rtl/ with a copy of the
# same snapshot that carries the row, so that edits to rtl/ during the run cannot reach the proof.
# The snapshot takes the proofs' clock gate, which passes every edge, because the checker cannot
# take a derived clock.
EQY ?= eqy
MUTANT_PROOF_OUT = $(BUILD)/mutant_proofs
MUTANT_PROOF_TIMEOUT ?= 3600
MUTANT_PROOFS := m12 m16

.PHONY: mutant-proofs $(addprefix mutant-proof-,$(MUTANT_PROOFS))

mutant-proofs: $(addprefix mutant-proof-,$(MUTANT_PROOFS))

$(addprefix mutant-proof-,$(MUTANT_PROOFS)): mutant-proof-%:
	rm -rf $(MUTANT_PROOF_OUT)/$*
	mkdir -p $(MUTANT_PROOF_OUT)/$*/gold $(MUTANT_PROOF_OUT)/$*/gate
	cp rtl/*.sv $(MUTANT_PROOF_OUT)/$*/gold
	cp formal/cbd_clock_gate.sv $(MUTANT_PROOF_OUT)/$*/gold
	cp $(MUTANT_PROOF_OUT)/$*/gold/*.sv $(MUTANT_PROOF_OUT)/$*/gate
	$(PYTHON) formal/mutants/plant.py --table $(MUTANT_TABLE) --row $* $(MUTANT_PROOF_OUT)/$*/gate
	cd $(MUTANT_PROOF_OUT)/$* && timeout $(MUTANT_PROOF_TIMEOUT) $(EQY) -f -j 2 -d eqy \
		$(CURDIR)/formal/mutants/$*.eqy > eqy.log 2>&1 || { tail -n 20 eqy.log; echo "$*: no proof"; exit 1; }
	@test -f $(MUTANT_PROOF_OUT)/$*/eqy/PASS || { echo "$*: no equivalence proof"; exit 1; }
	@echo "$*: equivalent, log in $(MUTANT_PROOF_OUT)/$*/eqy.log"
