SBY ?= sby

TESTS += formal-allocator

# Ownership properties of the allocator on a build of four contexts, by k-induction
.PHONY: formal-allocator formal-allocator-cover
formal-allocator:
	mkdir -p $(BUILD)/formal
	$(SBY) -f -d $(BUILD)/formal/allocator_prove formal/allocator/cbd_allocator.sby prove

# Reachability of allocation, release and expiry in the same harness (about ten minutes)
formal-allocator-cover:
	mkdir -p $(BUILD)/formal
	$(SBY) -f -d $(BUILD)/formal/allocator_cover formal/allocator/cbd_allocator.sby cover
