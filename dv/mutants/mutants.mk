# MUTANTS

# Deliberate test bugs from the table, each planted in its own copy of the repository under
# $(MUTANT_OUT). The scheduler's test fails on the unchanged RTL, so the scheduler and idle
# control rows stay out of the default list until it passes.
MUTANT_TABLE := dv/mutants/table.tsv
MUTANT_OUT = $(BUILD)/mutants
MUTANT_ALL_UNITS := ring scanner allocator regs scheduler front back frame_sync record idle
MUTANT_UNITS ?= ring scanner allocator regs front back frame_sync record
MUTANT_TIMEOUT ?= 600
MUTANT_RUN = $(PYTHON) scripts/mutants.py --table $(MUTANT_TABLE) run --out $(MUTANT_OUT) \
	--timeout $(MUTANT_TIMEOUT)

.PHONY: mutants mutants-draw $(addprefix mutants-table-,$(MUTANT_ALL_UNITS))

mutants:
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
