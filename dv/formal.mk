SBY ?= sby

TESTS += formal-allocator formal-scheduler formal-record

.PHONY: formal formal-allocator formal-allocator-cover formal-scheduler formal-scheduler-bmc \
	formal-scheduler-cover formal-record formal-record-cover

# Every proof and every reachability run
formal: formal-allocator formal-allocator-cover formal-scheduler formal-scheduler-bmc \
	formal-scheduler-cover formal-record formal-record-cover

# Ownership properties of the allocator on a build of four contexts, by k-induction
formal-allocator:
	mkdir -p $(BUILD)/formal
	$(SBY) -f -d $(BUILD)/formal/allocator_prove formal/allocator/cbd_allocator.sby prove

# Reachability of allocation, release and expiry in the same harness, with the settings held
# (depth 60, about five CPU minutes)
formal-allocator-cover:
	mkdir -p $(BUILD)/formal
	$(SBY) -f -d $(BUILD)/formal/allocator_cover formal/allocator/cbd_allocator.sby cover

# Scheduler by k-induction: tokens and grant bound on four contexts, then abort point and start
# samples on two (about six minutes)
formal-scheduler:
	mkdir -p $(BUILD)/formal
	$(SBY) -f -d $(BUILD)/formal/scheduler_tokens formal/scheduler/cbd_scheduler.sby tokens
	$(SBY) -f -d $(BUILD)/formal/scheduler_pointers formal/scheduler/cbd_scheduler.sby pointers

# The same properties without the harness invariants, bounded, and their reachability
formal-scheduler-bmc:
	mkdir -p $(BUILD)/formal
	$(SBY) -f -d $(BUILD)/formal/scheduler_bmc formal/scheduler/cbd_scheduler.sby bmc
	$(SBY) -f -d $(BUILD)/formal/scheduler_bmc_tokens formal/scheduler/cbd_scheduler.sby bmc_tokens

formal-scheduler-cover:
	mkdir -p $(BUILD)/formal
	$(SBY) -f -d $(BUILD)/formal/scheduler_cover formal/scheduler/cbd_scheduler.sby cover

# Record unit with finishes on four contexts, bounded to 24 cycles
formal-record:
	mkdir -p $(BUILD)/formal
	$(SBY) -f -d $(BUILD)/formal/record_bmc formal/record/cbd_record_out.sby bmc

formal-record-cover:
	mkdir -p $(BUILD)/formal
	$(SBY) -f -d $(BUILD)/formal/record_cover formal/record/cbd_record_out.sby cover
