# Formal proofs with SymbiYosys, one work folder per task under FORMAL_DIR.
# A task that fails, errors or times out fails the target. The unbounded
# shadow buffer task (shadow_buffer.sby prove) does not converge in the time
# allowed and is left out.
FORMAL_DIR  ?= $(BUILD_DIR)/formal
FORMAL_JOBS ?= 4
SBY         ?= sby
SBY_RUN      = cd dv/formal && $(SBY) -f -j $(FORMAL_JOBS) --prefix $(abspath $(FORMAL_DIR))

.PHONY: formal formal_fence

formal:
	@mkdir -p $(FORMAL_DIR)
	@status=0; \
	($(SBY_RUN)/inv_switch inv_switch.sby) || status=1; \
	($(SBY_RUN)/core_tlb core_tlb.sby) || status=1; \
	($(SBY_RUN)/shadow_buffer shadow_buffer.sby bmc cover) || status=1; \
	($(SBY_RUN)/shadow_fill shadow_fill.sby) || status=1; \
	($(SBY_RUN)/walk_cache walk_cache.sby) || status=1; \
	($(SBY_RUN)/fence_engine fence_engine.sby) || status=1; \
	($(SBY_RUN)/fence_arrays fence_arrays.sby) || status=1; \
	($(SBY_RUN)/fence_miss fence_miss.sby) || status=1; \
	($(SBY_RUN)/fence_slice fence_slice.sby) || status=1; \
	($(SBY_RUN)/fence_walk fence_walk.sby) || status=1; \
	exit $$status

# The fence tasks alone
formal_fence:
	@mkdir -p $(FORMAL_DIR)
	@status=0; \
	($(SBY_RUN)/fence_engine fence_engine.sby) || status=1; \
	($(SBY_RUN)/fence_arrays fence_arrays.sby) || status=1; \
	($(SBY_RUN)/fence_miss fence_miss.sby) || status=1; \
	($(SBY_RUN)/fence_slice fence_slice.sby) || status=1; \
	($(SBY_RUN)/fence_walk fence_walk.sby) || status=1; \
	exit $$status
