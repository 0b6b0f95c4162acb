# Murphi models of the fence protocol, run by `make model` outside CI

RUMUR         ?= rumur
MODEL_CC      ?= gcc
MODEL_CFLAGS  ?= -O2 -mcx16
MODEL_THREADS ?= 2
MODEL_BUILD   ?= $(BUILD_DIR)/model

MODEL_BINS := fence_messages fence_epoch_path fence_epoch_per_group fence_epoch_old_arrival

.PHONY: model

# The epoch model must hold as written and must fail with either rule undone
model: $(addprefix $(MODEL_BUILD)/,$(MODEL_BINS))
	$(MODEL_BUILD)/fence_messages >$(MODEL_BUILD)/fence_messages.log
	grep -q 'No error found' $(MODEL_BUILD)/fence_messages.log
	$(MODEL_BUILD)/fence_epoch_path >$(MODEL_BUILD)/fence_epoch_path.log
	grep -q 'No error found' $(MODEL_BUILD)/fence_epoch_path.log
	! $(MODEL_BUILD)/fence_epoch_per_group >$(MODEL_BUILD)/fence_epoch_per_group.log
	grep -q 'invariant "no stale translation' $(MODEL_BUILD)/fence_epoch_per_group.log
	! $(MODEL_BUILD)/fence_epoch_old_arrival >$(MODEL_BUILD)/fence_epoch_old_arrival.log
	grep -q 'invariant "no stale translation' $(MODEL_BUILD)/fence_epoch_old_arrival.log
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
	sed 's/^  ArrivalSeesNewEpoch: true;/  ArrivalSeesNewEpoch: false;/' $< >$@
	grep -q '^  ArrivalSeesNewEpoch: false;' $@
