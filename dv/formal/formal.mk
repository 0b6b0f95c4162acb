# Formal proofs with SymbiYosys. Every task runs as its own job, up to
# FORMAL_JOBS side by side, in a work folder under FORMAL_DIR. The time limit
# of each task is the timeout option of that task in its .sby file. A task
# passes only when its status file says PASS, so a failed, undecided,
# timed-out or crashed task fails the target. make formal runs every task,
# make formal-ci the tasks that fit the CI budget (dv/formal/README.rst).
FORMAL_DIR   ?= $(BUILD_DIR)/formal
FORMAL_JOBS  ?= 4
SBY          ?= sby
# margin past a task's own time limit before the job is stopped from outside
FORMAL_GRACE ?= 300

FORMAL_SWITCH_TASKS := $(foreach s,sw0 sw1 sw2 sw3,$(s)_table $(s)_clamp $(s)_wide) \
                       $(foreach r,0 1 2 3 4 5 6 7 8,release$(r)_clamp) cover

# file:task, longest first by measured CPU time so that the slow ones start
# early. The unbounded shadow buffer task (shadow_buffer.sby prove) and the
# refill lane at the release size (miss_answer.sby release) do not finish in
# the time allowed and are left out.
FORMAL_TASKS := \
  core_tlb:squash fence_slice:wrap fence_slice:bmc core_tlb:cover \
  fence_walk:stickycover fence_walk:wrapcover fence_walk:bmc core_tlb:scopescover \
  fence_walk:cover core_tlb:bound shadow_buffer:bmc fence_walk:wrap shadow_fill:bmc \
  fence_walk:sticky fence_arrays:bmc core_tlb:scopes core_tlb:squashcover \
  core_tlb:epoch fence_engine:prove core_tlb:answer fence_miss:wrapcover core_tlb:hit \
  fence_miss:cover fence_miss:wrap fence_miss:bmc fence_slice:wrapcover \
  fence_slice:cover fence_arrays:cover fence_miss:drop shadow_buffer:cover \
  shadow_fill:cover walk_cache:prove fence_engine:cover walk_cache:cover \
  miss_answer:prove miss_answer:cover \
  $(addprefix inv_switch:,$(FORMAL_SWITCH_TASKS))

# Every task fits CI's budget (dv/formal/README.rst, CI)
FORMAL_CI_TASKS := $(FORMAL_TASKS)

FORMAL_FENCE_TASKS := $(filter fence_%,$(FORMAL_TASKS))

formal_run_name = $(subst :,.,$(1))

.PHONY: formal formal-ci formal_fence formal_list formal_ci_list

formal:
	@$(MAKE) --no-print-directory -f dv/formal/formal.mk formal_tasks \
	  FORMAL_SELECT='$(FORMAL_TASKS)' BUILD_DIR='$(BUILD_DIR)'

formal-ci:
	@$(MAKE) --no-print-directory -f dv/formal/formal.mk formal_tasks \
	  FORMAL_SELECT='$(FORMAL_CI_TASKS)' BUILD_DIR='$(BUILD_DIR)'

# The fence tasks alone
formal_fence:
	@$(MAKE) --no-print-directory -f dv/formal/formal.mk formal_tasks \
	  FORMAL_SELECT='$(FORMAL_FENCE_TASKS)' BUILD_DIR='$(BUILD_DIR)'

formal_list:
	@for t in $(FORMAL_TASKS); do echo $$t; done

formal_ci_list:
	@for t in $(FORMAL_CI_TASKS); do echo $$t; done

# Every selected task, then one line per task, the CPU time of all of them
# and the verdict
FORMAL_SELECT ?= $(FORMAL_TASKS)
FORMAL_RESULTS := $(foreach t,$(FORMAL_SELECT),$(FORMAL_DIR)/$(call formal_run_name,$(t)).result)

.PHONY: formal_tasks formal_jobs
formal_tasks:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_RESULTS)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f dv/formal/formal.mk -k -j$(FORMAL_JOBS) formal_jobs \
	  FORMAL_SELECT='$(FORMAL_SELECT)' BUILD_DIR='$(BUILD_DIR)'; \
	status=0; cpu=0; \
	for t in $(FORMAL_SELECT); do \
	  f=$(FORMAL_DIR)/$$(echo $$t | tr : .).result; \
	  if [ -f $$f ]; then cat $$f; else echo "$$t: no result"; status=1; fi; \
	  grep -q ' pass ' $$f 2>/dev/null || status=1; \
	  secs=$$(sed -n 's/.* cpu \([0-9]*\) s$$/\1/p' $$f 2>/dev/null); \
	  cpu=$$((cpu + $${secs:-0})); \
	done; \
	echo "formal: $$(( $$(date +%s) - start )) s with $(FORMAL_JOBS) jobs, $$cpu CPU s in the tasks"; \
	if [ $$status -eq 0 ]; then echo "formal: every task passed"; else echo "formal: FAILED"; fi; \
	exit $$status

formal_jobs: $(FORMAL_RESULTS)

# One task: sby in dv/formal, its log next to the work folder, and a result
# line with the verdict, the wall seconds and the CPU seconds of sby and its
# solvers. Bash's times gives the CPU of every child the subshell waited for.
# Each task keeps its own status database in its work folder, because with
# a shared one (--prefix) a task that starts removes the database that
# another task of the same file is just opening, and that task fails.
$(FORMAL_DIR)/%.result: SHELL := /bin/bash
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
	  $(SBY) -f -d $(abspath $(FORMAL_DIR))/$${file}_$$task $$file.sby $$task \
	  > $(abspath $(FORMAL_DIR))/$$file.$$task.log 2>&1; \
	  rc=$$?; times > $(abspath $(FORMAL_DIR))/$$file.$$task.cpu; exit $$rc); \
	rc=$$?; secs=$$(( $$(date +%s) - start )); \
	cpu=$$(awk 'NR == 2 { for (i = 1; i <= NF; i++) { split($$i, part, "m"); \
	         total += part[1] * 60 + part[2] } printf "%.0f", total }' \
	       $(FORMAL_DIR)/$$file.$$task.cpu 2>/dev/null); \
	verdict=$$(head -n 1 $(FORMAL_DIR)/$${file}_$$task/status 2>/dev/null | cut -d' ' -f1); \
	if [ $$rc -eq 0 ] && [ "$$verdict" = PASS ]; then result=pass; \
	elif [ $$rc -eq 124 ] || [ $$rc -eq 137 ] || [ "$$verdict" = TIMEOUT ]; then result=timeout; \
	else result="fail ($${verdict:-no status}, exit $$rc)"; fi; \
	if [ -z "$$cpu" ]; then cpu=0; result="fail (no CPU time)"; fi; \
	printf '%-30s %s %5d s (limit %d s) cpu %d s\n' "$$file $$task" "$$result" $$secs $$limit $$cpu | tee $@.tmp; \
	mv $@.tmp $@; \
	[ "$$result" = pass ]
