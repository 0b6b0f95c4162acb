# Murphi models of the fence protocol, run by `make model` outside CI

RUMUR         ?= rumur
MODEL_CC      ?= gcc
MODEL_CFLAGS  ?= -O2 -mcx16
MODEL_THREADS ?= 2
MODEL_BUILD   ?= $(BUILD_DIR)/model

MODEL_BINS := fence_messages fence_epoch_path fence_epoch_per_group fence_epoch_old_arrival \
              fence_epoch_any_scope l2_answer_path l2_guard_before_admission l2_no_guard \
              l2_any_scope fabric_protocol fabric_stale_answer fabric_late_ack fabric_no_apply \
              fabric_absent_notice

# The fabric variants that must fail run with one fence and no reset where
# that is enough to show the fault
FABRIC_SMALL := -e 's/^  FenceBudget: 3;/  FenceBudget: 1;/' -e 's/^  ResetBudget: 1;/  ResetBudget: 0;/'
FABRIC_HANG  := 'liveness property "every broadcast completes and both links settle" violated'
STALE_ANSWER := -e 'invariant "no stale translation' -e 'translation read before an acknowledged fence'

.PHONY: model model-tools

# rumur comes from Debian and is installed when missing
model-tools:
	@if ! command -v $(RUMUR) >/dev/null; then \
	  echo "model: installing rumur"; \
	  { apt-get update && apt-get install -y rumur; } >/dev/null || \
	    { echo "model: FAILED, cannot install rumur"; exit 1; }; \
	fi
	@command -v $(RUMUR) >/dev/null || { echo "model: FAILED, $(RUMUR) is missing"; exit 1; }

# The models must hold as written and fail with any rule that a constant selects undone
model: model-tools $(addprefix $(MODEL_BUILD)/,$(MODEL_BINS))
	$(MODEL_BUILD)/fence_messages >$(MODEL_BUILD)/fence_messages.log
	grep -q 'No error found' $(MODEL_BUILD)/fence_messages.log
	$(MODEL_BUILD)/fence_epoch_path >$(MODEL_BUILD)/fence_epoch_path.log
	grep -q 'No error found' $(MODEL_BUILD)/fence_epoch_path.log
	! $(MODEL_BUILD)/fence_epoch_per_group >$(MODEL_BUILD)/fence_epoch_per_group.log
	grep -q $(STALE_ANSWER) $(MODEL_BUILD)/fence_epoch_per_group.log
	! $(MODEL_BUILD)/fence_epoch_old_arrival >$(MODEL_BUILD)/fence_epoch_old_arrival.log
	grep -q $(STALE_ANSWER) $(MODEL_BUILD)/fence_epoch_old_arrival.log
	! $(MODEL_BUILD)/fence_epoch_any_scope >$(MODEL_BUILD)/fence_epoch_any_scope.log
	grep -q 'walk result dropped by a scope that does not cover the page' $(MODEL_BUILD)/fence_epoch_any_scope.log
	$(MODEL_BUILD)/l2_answer_path >$(MODEL_BUILD)/l2_answer_path.log
	grep -q 'No error found' $(MODEL_BUILD)/l2_answer_path.log
	! $(MODEL_BUILD)/l2_guard_before_admission >$(MODEL_BUILD)/l2_guard_before_admission.log
	grep -q $(STALE_ANSWER) $(MODEL_BUILD)/l2_guard_before_admission.log
	! $(MODEL_BUILD)/l2_no_guard >$(MODEL_BUILD)/l2_no_guard.log
	grep -q $(STALE_ANSWER) $(MODEL_BUILD)/l2_no_guard.log
	! $(MODEL_BUILD)/l2_any_scope >$(MODEL_BUILD)/l2_any_scope.log
	grep -q 'invariant "every lookup answered in time"' $(MODEL_BUILD)/l2_any_scope.log
	$(MODEL_BUILD)/fabric_protocol >$(MODEL_BUILD)/fabric_protocol.log
	grep -q 'No error found' $(MODEL_BUILD)/fabric_protocol.log
	! $(MODEL_BUILD)/fabric_stale_answer >$(MODEL_BUILD)/fabric_stale_answer.log
	grep -q 'answer without a notice' $(MODEL_BUILD)/fabric_stale_answer.log
	! $(MODEL_BUILD)/fabric_late_ack >$(MODEL_BUILD)/fabric_late_ack.log
	grep -qE '^\s+acknowledgment (for a free tag|the table does not expect|of another fence)' $(MODEL_BUILD)/fabric_late_ack.log
	! $(MODEL_BUILD)/fabric_no_apply >$(MODEL_BUILD)/fabric_no_apply.log
	grep -q $(FABRIC_HANG) $(MODEL_BUILD)/fabric_no_apply.log
	! $(MODEL_BUILD)/fabric_absent_notice >$(MODEL_BUILD)/fabric_absent_notice.log
	grep -q $(FABRIC_HANG) $(MODEL_BUILD)/fabric_absent_notice.log
	@echo "model: every check behaved as expected"

$(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

$(MODEL_BUILD)/fence_messages.c: model/fence_messages.m
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) --threads $(MODEL_THREADS) --output $@ $<

$(MODEL_BUILD)/fence_epoch_%.c: $(MODEL_BUILD)/fence_epoch_%.m
	$(RUMUR) --threads $(MODEL_THREADS) --deadlock-detection off --output $@ $<

$(MODEL_BUILD)/fence_epoch_path.m: model/fence_epoch_path.m
	@mkdir -p $(MODEL_BUILD)
	cp $< $@

$(MODEL_BUILD)/fence_epoch_per_group.m: model/fence_epoch_path.m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  PerFlitEpoch: true;/  PerFlitEpoch: false;/' $< >$@
	grep -q '^  PerFlitEpoch: false;' $@

$(MODEL_BUILD)/fence_epoch_old_arrival.m: model/fence_epoch_path.m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  ArrivalSeesScope: true;/  ArrivalSeesScope: false;/' $< >$@
	grep -q '^  ArrivalSeesScope: false;' $@

$(MODEL_BUILD)/fence_epoch_any_scope.m: model/fence_epoch_path.m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  ResultCoveringOnly: true;/  ResultCoveringOnly: false;/' $< >$@
	grep -q '^  ResultCoveringOnly: false;' $@

$(MODEL_BUILD)/l2_%.c: $(MODEL_BUILD)/l2_%.m
	$(RUMUR) --threads $(MODEL_THREADS) --deadlock-detection off --output $@ $<

$(MODEL_BUILD)/l2_answer_path.m: model/l2_answer_path.m
	@mkdir -p $(MODEL_BUILD)
	cp $< $@

$(MODEL_BUILD)/l2_guard_before_admission.m: model/l2_answer_path.m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  GuardAtAdmission: true;/  GuardAtAdmission: false;/' $< >$@
	grep -q '^  GuardAtAdmission: false;' $@

$(MODEL_BUILD)/l2_no_guard.m: model/l2_answer_path.m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  AnswerGuard: true;/  AnswerGuard: false;/' $< >$@
	grep -q '^  AnswerGuard: false;' $@

$(MODEL_BUILD)/l2_any_scope.m: model/l2_answer_path.m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  CoveringScopesOnly: true;/  CoveringScopesOnly: false;/' $< >$@
	grep -q '^  CoveringScopesOnly: false;' $@

$(MODEL_BUILD)/fabric_%.c: $(MODEL_BUILD)/fabric_%.m
	$(RUMUR) --threads $(MODEL_THREADS) --deadlock-detection off --output $@ $<

$(MODEL_BUILD)/fabric_protocol.m: model/fabric_protocol.m
	@mkdir -p $(MODEL_BUILD)
	cp $< $@

$(MODEL_BUILD)/fabric_stale_answer.m: model/fabric_protocol.m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  ResetWhenSettled: true;/  ResetWhenSettled: false;/' $< >$@
	grep -q '^  ResetWhenSettled: false;' $@

$(MODEL_BUILD)/fabric_late_ack.m: model/fabric_protocol.m
	@mkdir -p $(MODEL_BUILD)
	sed 's/^  CancelAcks: true;/  CancelAcks: false;/' $< >$@
	grep -q '^  CancelAcks: false;' $@

$(MODEL_BUILD)/fabric_no_apply.m: model/fabric_protocol.m
	@mkdir -p $(MODEL_BUILD)
	sed $(FABRIC_SMALL) -e 's/^  ApplyWhileWaiting: true;/  ApplyWhileWaiting: false;/' $< >$@
	grep -q '^  ApplyWhileWaiting: false;' $@
	grep -q '^  FenceBudget: 1;' $@

$(MODEL_BUILD)/fabric_absent_notice.m: model/fabric_protocol.m
	@mkdir -p $(MODEL_BUILD)
	sed $(FABRIC_SMALL) -e 's/^  AnswerAbsent: true;/  AnswerAbsent: false;/' $< >$@
	grep -q '^  AnswerAbsent: false;' $@
	grep -q '^  FenceBudget: 1;' $@
