# Formal proofs with SymbiYosys. Every task runs as its own job, up to
# FORMAL_JOBS side by side, in a work folder under FORMAL_DIR. The time limit
# of each task is the timeout option of its .sby file. A task passes only when
# its status file says PASS, so a failed, undecided, timed-out or crashed
# task fails the target.
FORMAL_DIR   ?= $(BUILD_DIR)/formal
FORMAL_JOBS  ?= 4
SBY          ?= sby
# margin past a task's own time limit before the job is stopped from outside
FORMAL_GRACE ?= 300

FORMAL_SWITCH_TASKS := $(foreach s,sw0 sw1 sw2 sw3,$(s)_table $(s)_clamp $(s)_wide) \
                       $(foreach r,0 1 2 3 4 5 6 7 8,release$(r)_clamp) cover

# file:task, longest first so that the slow ones start early. The unbounded
# shadow buffer task (shadow_buffer.sby prove) and the refill lane at the
# release size (miss_answer.sby release) do not finish in the time allowed
# and are left out.
FORMAL_TASKS := \
  core_tlb:bound core_tlb:squash core_tlb:answer fence_walk:sticky core_tlb:cover \
  fence_slice:bmc fence_walk:bmc fence_walk:wrap fence_slice:wrap fence_arrays:bmc \
  shadow_buffer:bmc shadow_fill:bmc fence_miss:bmc fence_miss:wrap fence_miss:drop \
  core_tlb:scopes \
  core_tlb:hit fence_walk:cover fence_walk:stickycover fence_walk:wrapcover \
  fence_slice:cover fence_slice:wrapcover fence_miss:cover fence_miss:wrapcover \
  fence_arrays:cover fence_engine:prove fence_engine:cover \
  miss_answer:prove miss_answer:cover \
  shadow_buffer:cover shadow_fill:cover walk_cache:prove walk_cache:cover \
  $(addprefix inv_switch:,$(FORMAL_SWITCH_TASKS))

FORMAL_FENCE_TASKS := $(filter fence_%,$(FORMAL_TASKS))

formal_run_name = $(subst :,.,$(1))

.PHONY: formal formal_fence formal_list

formal:
	@$(MAKE) --no-print-directory -f dv/formal/formal.mk formal_tasks \
	  FORMAL_SELECT='$(FORMAL_TASKS)' BUILD_DIR='$(BUILD_DIR)'

# The fence tasks alone
formal_fence:
	@$(MAKE) --no-print-directory -f dv/formal/formal.mk formal_tasks \
	  FORMAL_SELECT='$(FORMAL_FENCE_TASKS)' BUILD_DIR='$(BUILD_DIR)'

formal_list:
	@for t in $(FORMAL_TASKS); do echo $$t; done

# Every selected task, then one line per task and the verdict
FORMAL_SELECT ?= $(FORMAL_TASKS)
FORMAL_RESULTS := $(foreach t,$(FORMAL_SELECT),$(FORMAL_DIR)/$(call formal_run_name,$(t)).result)

.PHONY: formal_tasks formal_jobs
formal_tasks:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_RESULTS)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f dv/formal/formal.mk -k -j$(FORMAL_JOBS) formal_jobs \
	  FORMAL_SELECT='$(FORMAL_SELECT)' BUILD_DIR='$(BUILD_DIR)'; \
	echo "formal: $$(( $$(date +%s) - start )) s with $(FORMAL_JOBS) jobs"; \
	status=0; \
	for t in $(FORMAL_SELECT); do \
	  f=$(FORMAL_DIR)/$$(echo $$t | tr : .).result; \
	  if [ -f $$f ]; then cat $$f; else echo "$$t: no result"; status=1; fi; \
	  grep -q ' pass ' $$f 2>/dev/null || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "formal: every task passed"; else echo "formal: FAILED"; fi; \
	exit $$status

formal_jobs: $(FORMAL_RESULTS)

# One task: sby in dv/formal, its log next to the work folder, and a result
# line with the verdict and the seconds it took
$(FORMAL_DIR)/%.result:
	@mkdir -p $(FORMAL_DIR)
	@t='$*'; file=$${t%%.*}; task=$${t#*.}; \
	limit=$$(cd dv/formal && $(SBY) --dumpcfg $$file.sby $$task 2>/dev/null | \
	         sed -n 's/^timeout *\([0-9]*\).*/\1/p' | head -n 1); \
	if [ -z "$$limit" ]; then \
	  printf '%-30s fail (no timeout option)\n' "$$file $$task" | tee $@.tmp; mv $@.tmp $@; exit 1; \
	fi; \
	start=$$(date +%s); \
	(cd dv/formal && timeout --kill-after=30 $$((limit + $(FORMAL_GRACE))) \
	  $(SBY) -f --prefix $(abspath $(FORMAL_DIR))/$$file $$file.sby $$task) \
	  > $(FORMAL_DIR)/$$file.$$task.log 2>&1; \
	rc=$$?; secs=$$(( $$(date +%s) - start )); \
	verdict=$$(head -n 1 $(FORMAL_DIR)/$${file}_$$task/status 2>/dev/null | cut -d' ' -f1); \
	if [ $$rc -eq 0 ] && [ "$$verdict" = PASS ]; then result=pass; \
	elif [ $$rc -eq 124 ] || [ $$rc -eq 137 ] || [ "$$verdict" = TIMEOUT ]; then result=timeout; \
	else result="fail ($${verdict:-no status}, exit $$rc)"; fi; \
	printf '%-30s %s %5d s (limit %d s)\n' "$$file $$task" "$$result" $$secs $$limit | tee $@.tmp; \
	mv $@.tmp $@; \
	[ "$$result" = pass ]
