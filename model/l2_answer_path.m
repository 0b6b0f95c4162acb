-- Slice answers in transit to the miss handler under fences

const
  -- true: the guard compares with the core epoch taken on in the admission cycle.
  -- false: it compares with the core epoch from before the admission cycle.
  GuardAtAdmission: true;

  -- true: an answer older than the core epoch of its admission cycle is dropped.
  AnswerGuard: true;

  -- true: only a scope that covers the key sets the covered bit or drops an arrival.
  -- false: every scope does.
  CoveringScopesOnly: true;

  ReadStage:    4;    -- the slice reads the entry in A+4
  ArrivalStage: 5;    -- and the answer reaches the miss handler in A+5

  -- Cycles from a request to its answer, and what one drop adds
  AnswerBound: 5;
  ResendCost:  6;
  AgeLimit:    12;

  MaxEpoch:  7;
  GroupSize: 2;

  LeafCore:  0;
  LeafSlice: 1;

type
  epoch_t: 0..MaxEpoch;
  leaf_t:  0..1;
  slot_t:  0..GroupSize-1;
  count_t: 0..GroupSize;
  stage_t: 1..ArrivalStage;
  age_t:   0..AgeLimit;

  scope_t: record
    covers: boolean;      -- covers the key of the page the core looks up
    epoch:  epoch_t;
  end;

  -- The covering fence is issued once, the other one again and again.
  cover_phase_t: enum { CoverPending, CoverInFlight, CoverAcked };

  miss_phase_t: enum { MissIdle, MissPresent, MissLookup };

  miss_state_t: record
    phase:       miss_phase_t;
    stage:       stage_t;     -- this cycle is A plus stage
    covered:     boolean;
    admit_epoch: epoch_t;
    age:         age_t;       -- ghost, cycles since the request
    cover_seen:  boolean;     -- ghost, the core applied the covering scope meanwhile
  end;

  answer_t: record
    valid: boolean;
    hit:   boolean;
    epoch: epoch_t;
  end;

var
  in_order:     boolean;      -- the slice applies every scope no later than the core
  cover_phase:  cover_phase_t;
  group:        array [slot_t] of scope_t;
  group_size:   count_t;
  engine_epoch: epoch_t;

  leaf_epoch: array [leaf_t] of epoch_t;
  leaf_pos:   array [leaf_t] of count_t;

  miss:   miss_state_t;
  answer: answer_t;           -- slice answer on its way to the miss handler
  shadow: boolean;            -- shadow entry of the page

  -- Every translation of the page was read before the covering fence, so an
  -- entry only needs a valid bit.
  slice_entry: boolean;

-- Helpers
function group_done(): boolean;
begin
  return forall l: leaf_t do leaf_pos[l] = group_size end;
end;

function can_apply(l: leaf_t): boolean;
begin
  return leaf_pos[l] < group_size;
end;

function older(received: epoch_t; own: epoch_t): boolean;
begin
  return received < own;
end;

procedure clear_miss();
begin
  miss.phase := MissIdle;
  undefine miss.stage;
  undefine miss.covered;
  undefine miss.admit_epoch;
  undefine miss.age;
  undefine miss.cover_seen;
end;

procedure clear_answer();
begin
  answer.valid := false;
  undefine answer.hit;
  undefine answer.epoch;
end;

procedure present_again();
begin
  miss.phase := MissPresent;
  undefine miss.stage;
  undefine miss.covered;
  undefine miss.admit_epoch;
end;

-- Shift every epoch down so that the oldest one in use is 0
procedure normalize();
var low: epoch_t;
begin
  low := leaf_epoch[LeafCore];
  if leaf_epoch[LeafSlice] < low then low := leaf_epoch[LeafSlice]; end;
  if answer.valid & answer.epoch < low then low := answer.epoch; end;
  if miss.phase = MissLookup & miss.admit_epoch < low then low := miss.admit_epoch; end;

  if low > 0 then
    for l: leaf_t do leaf_epoch[l] := leaf_epoch[l] - low; end;
    engine_epoch := engine_epoch - low;
    for s: slot_t do
      if s < group_size then group[s].epoch := group[s].epoch - low; end;
    end;
    if answer.valid then answer.epoch := answer.epoch - low; end;
    if miss.phase = MissLookup then miss.admit_epoch := miss.admit_epoch - low; end;
  end;
end;

-- kind: 0 nothing, 1 the non-covering fence, 2 the covering fence
procedure launch(first: 0..2; second: 0..2);
begin
  if engine_epoch + 2 > MaxEpoch then
    error "epoch range too small";
  end;
  for s: slot_t do undefine group[s]; end;

  group[0].covers := first = 2;
  group[0].epoch := engine_epoch + 1;
  group_size := 1;
  if second != 0 then
    group[1].covers := second = 2;
    group[1].epoch := engine_epoch + 2;
    group_size := 2;
  end;
  engine_epoch := group[group_size - 1].epoch;
  for l: leaf_t do leaf_pos[l] := 0; end;
  if first = 2 | second = 2 then
    cover_phase := CoverInFlight;
  end;
end;

ruleset order: boolean do
  startstate "reset"
  begin
    in_order := order;
    cover_phase := CoverPending;
    undefine group;
    group_size := 0;
    engine_epoch := 0;
    for l: leaf_t do
      leaf_epoch[l] := 0;
      leaf_pos[l] := 0;
    end;
    clear_miss();
    clear_answer();
    shadow := false;
    slice_entry := true;
  end;
end;

-- One clock cycle. Every choice that cannot matter in a state must be false,
-- so each distinct behaviour is one rule.
ruleset first: 0..2; second: 0..2; apply_core: boolean; apply_slice: boolean;
        act: boolean do
  rule "cycle"
    (second != 0 -> first != 0) &
    ((first != 0) -> group_done()) &
    ((first = 2 | second = 2) -> cover_phase = CoverPending) &
    !(first = 2 & second = 2) &
    (apply_core -> can_apply(LeafCore)) &
    (apply_slice -> can_apply(LeafSlice)) &
    (in_order & apply_core ->
       (leaf_pos[LeafCore] < leaf_pos[LeafSlice] | apply_slice)) &
    (act -> shadow | miss.phase = MissIdle)
  ==>
  var core_scope:  scope_t;
  var core_drops:  boolean;
  var core_epoch:  epoch_t;
  var acked:       boolean;
  var drop:        boolean;
  var answered:    boolean;
  begin
    -- scope the core applies in this cycle
    core_drops := false;
    core_epoch := leaf_epoch[LeafCore];
    undefine core_scope;
    if apply_core then
      core_scope := group[leaf_pos[LeafCore]];
      core_drops := core_scope.covers | !CoveringScopesOnly;
      core_epoch := core_scope.epoch;
    end;

    -- The acknowledgment is taken as the cycle in which the last leaf
    -- applies the last scope of the group, the worst case for the checks.
    acked := cover_phase = CoverAcked |
             (cover_phase = CoverInFlight &
              (leaf_pos[LeafCore] + (apply_core ? 1 : 0) = group_size) &
              (leaf_pos[LeafSlice] + (apply_slice ? 1 : 0) = group_size));

    -- answer arrives
    answered := false;
    if miss.phase = MissLookup & miss.stage = ArrivalStage then
      drop := miss.covered | core_drops |
              (AnswerGuard & older(answer.epoch, miss.admit_epoch));
      if drop then
        present_again();
      else
        answered := true;
        if answer.hit then
          if acked then
            error "translation read before an acknowledged fence answered to the core";
          end;
          -- The insert carries the core's registered epoch, so a scope of
          -- this cycle makes it older than the shadow buffer and drops it.
          if !apply_core then
            shadow := true;
          end;
        end;
      end;
      clear_answer();
    end;

    -- covered bit
    if miss.phase = MissLookup & miss.stage < ArrivalStage & core_drops then
      miss.covered := true;
    end;

    -- shadow entry checked in place
    if apply_core & core_scope.covers then
      shadow := false;
    end;

    -- slice read, before the slice applies the scope of this cycle
    if miss.phase = MissLookup & miss.stage = ReadStage then
      answer.valid := true;
      answer.hit := slice_entry;
      answer.epoch := leaf_epoch[LeafSlice];
    end;
    if apply_slice & group[leaf_pos[LeafSlice]].covers then
      slice_entry := false;
    end;

    -- pipeline and admission
    if miss.phase = MissLookup & !answered then
      miss.stage := miss.stage + 1;
    elsif miss.phase = MissPresent then
      miss.phase := MissLookup;
      miss.stage := 1;
      miss.covered := false;
      if GuardAtAdmission then
        miss.admit_epoch := core_epoch;
      else
        miss.admit_epoch := leaf_epoch[LeafCore];
      end;
    end;

    -- progress ghosts
    if miss.phase != MissIdle then
      if miss.age < AgeLimit then miss.age := miss.age + 1; end;
      if apply_core & core_scope.covers then miss.cover_seen := true; end;
    end;
    if answered then
      clear_miss();
    end;

    -- retire the shadow entry, or request the page
    if act then
      if shadow then
        shadow := false;
      else
        miss.phase := MissPresent;
        miss.age := 0;
        miss.cover_seen := false;
      end;
    end;

    -- leaves adopt the epochs of their scopes
    if apply_core then
      leaf_epoch[LeafCore] := core_epoch;
      leaf_pos[LeafCore] := leaf_pos[LeafCore] + 1;
    end;
    if apply_slice then
      leaf_epoch[LeafSlice] := group[leaf_pos[LeafSlice]].epoch;
      leaf_pos[LeafSlice] := leaf_pos[LeafSlice] + 1;
    end;
    if acked then
      cover_phase := CoverAcked;
    end;
    if group_size != 0 & group_done() then
      undefine group;
      group_size := 0;
      for l: leaf_t do leaf_pos[l] := 0; end;
    end;

    if first != 0 then
      launch(first, second);
    end;
    normalize();
  end;
end;

-- Checks
invariant "no stale translation in the shadow entry after the acknowledgment"
  !(shadow & cover_phase = CoverAcked);

-- A scope that does not cover the key never sends the lookup back, however
-- many of them come.
invariant "every lookup answered in time"
  in_order & miss.phase != MissIdle ->
    miss.age <= AnswerBound + (miss.cover_seen ? ResendCost : 0);

liveness "the covering fence acknowledged and the lookup answered"
  cover_phase = CoverAcked & miss.phase = MissIdle;
