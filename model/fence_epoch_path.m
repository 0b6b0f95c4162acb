-- Epoch rules on the path from a walk's last PTE read to the shadow buffer, the L1 and the slice

const
  NumCores:  2;
  NumFences: 2;
  MaxEpoch:  2;

  -- true: every scope flit carries an epoch of its own.
  -- false: every scope of a group carries the group's epoch.
  PerFlitEpoch: true;

  -- true: an item that arrives in the cycle its receiver applies a scope is
  -- judged against that scope. The slice compares it with the new epoch, and
  -- the miss handler checks a walk result against the scope itself.
  -- false: it is compared with the epoch the receiver had before the scope.
  ArrivalSeesScope: true;

  -- true: a walk result is dropped in its arrival cycle only by a scope that
  -- covers the page.
  -- false: it is compared with the new epoch, so any scope drops it.
  ResultCoveringOnly: true;

  LeafSlice:  2;
  LeafWalker: 3;

type
  core_t:  0..NumCores-1;
  fence_t: 0..NumFences-1;
  count_t: 0..NumFences;
  epoch_t: 0..MaxEpoch;
  leaf_t:  0..3;          -- core 0, core 1, slice, walker

  -- A translation of the one page the model follows. stale[f] is a ghost:
  -- the PTE was read before fence f was applied at the walker.
  item_t: record
    valid: boolean;
    epoch: epoch_t;
    stale: array [fence_t] of boolean;
  end;

  miss_phase_t: enum { MissIdle, MissWait, MissHeld };

  core_state_t: record
    miss:   miss_phase_t;
    held:   item_t;     -- result parked in the miss entry
    shadow: item_t;
    l1:     item_t;
    promo:  item_t;     -- promotion record waiting for the slice
  end;

  walk_phase_t: enum { WalkIdle, WalkRead, WalkCheck };

  walk_state_t: record
    phase:   walk_phase_t;
    targets: array [core_t] of boolean;
    stale:   array [fence_t] of boolean;
  end;

  result_t: record
    valid:   boolean;
    epoch:   epoch_t;
    targets: array [core_t] of boolean;
    stale:   array [fence_t] of boolean;
  end;

  slice_state_t: record
    fill_read:  item_t;
    fill_write: item_t;
    entry:      item_t;
  end;

var
  -- The walker applies every scope exactly one cycle before the cores, as
  -- in the tree. Otherwise the leaves apply scopes in any order.
  tree_timing:    boolean;
  walker_applied: boolean;                   -- in the cycle before

  in_scope:    array [fence_t] of boolean;   -- fence covers the page
  launched:    array [fence_t] of boolean;
  fence_epoch: array [fence_t] of epoch_t;
  group_last:  array [fence_t] of fence_t;   -- last fence of its group
  groups:      count_t;

  leaf_epoch:   array [leaf_t] of epoch_t;
  leaf_applied: array [leaf_t] of count_t;

  cores:  array [core_t] of core_state_t;
  walker: walk_state_t;
  result: result_t;                          -- walk result in transit
  slice:  slice_state_t;

-- Helpers
function acked(f: fence_t): boolean;
begin
  return launched[f] &
         forall l: leaf_t do leaf_applied[l] > group_last[f] end;
end;

function stale_epoch(received: epoch_t; own: epoch_t): boolean;
begin
  return received < own;
end;

function newer(a: epoch_t; b: epoch_t): epoch_t;
begin
  if a > b then return a; else return b; end;
end;

function can_apply(l: leaf_t): boolean;
begin
  return leaf_applied[l] < NumFences & launched[leaf_applied[l]];
end;

-- A core either retires the owner of its shadow entry or starts a lookup
function can_act(c: core_t): boolean;
begin
  return cores[c].shadow.valid |
         (cores[c].miss = MissIdle & !cores[c].l1.valid & !cores[c].promo.valid);
end;

function dirty(item: item_t): boolean;
begin
  return item.valid &
         exists f: fence_t do item.stale[f] & in_scope[f] & acked(f) end;
end;

procedure clear_item(var item: item_t);
begin
  item.valid := false;
  undefine item.epoch;
  undefine item.stale;
end;

-- In-place check of a held item against a scope, so survivors take the new epoch
procedure check_held(var item: item_t; f: fence_t);
begin
  if item.valid then
    if in_scope[f] then
      clear_item(item);
    else
      item.epoch := newer(item.epoch, fence_epoch[f]);
    end;
  end;
end;

-- A walk result in the miss entry keeps its epoch, because its walk-cache
-- fills were not checked against the scope.
procedure check_result(var item: item_t; f: fence_t);
begin
  if item.valid & in_scope[f] then
    clear_item(item);
  end;
end;

-- The epoch an arrival is compared with
function arrival_epoch(l: leaf_t; apply: boolean): epoch_t;
begin
  if apply & ArrivalSeesScope then
    return fence_epoch[leaf_applied[l]];
  else
    return leaf_epoch[l];
  end;
end;

procedure leaf_adopt(l: leaf_t);
begin
  leaf_epoch[l] := fence_epoch[leaf_applied[l]];
  leaf_applied[l] := leaf_applied[l] + 1;
end;

-- Slice: fill pipeline read, write, then the array
procedure slice_cycle(apply: boolean; var taken: array [core_t] of boolean);
var f: fence_t;
var arrival: boolean;
var own: epoch_t;
begin
  for c: core_t do taken[c] := false; end;

  if slice.fill_write.valid then
    slice.entry := slice.fill_write;
  end;
  slice.fill_write := slice.fill_read;
  clear_item(slice.fill_read);

  -- one promotion per cycle, lower core first
  arrival := false;
  own := arrival_epoch(LeafSlice, apply);
  for c: core_t do
    if !arrival & cores[c].promo.valid then
      taken[c] := true;
      arrival := true;
      if !stale_epoch(cores[c].promo.epoch, own) then
        slice.fill_read := cores[c].promo;
      end;
    end;
  end;

  if apply then
    f := leaf_applied[LeafSlice];
    check_held(slice.entry, f);
    check_held(slice.fill_write, f);
    leaf_adopt(LeafSlice);
  end;
end;

-- Core: miss entry, shadow insert and answer, promotion
procedure core_cycle(c: core_t; apply: boolean; act: boolean; taken: boolean);
var f: fence_t;
var arrival: boolean;
var keep: boolean;
var retire: boolean;
var lookup: boolean;
begin
  retire := act & cores[c].shadow.valid;
  lookup := act & !cores[c].shadow.valid;

  if taken then
    clear_item(cores[c].promo);
  end;

  -- promotion in retire order, the record leaves with the entry's epoch
  if retire & cores[c].shadow.valid & !cores[c].promo.valid then
    cores[c].l1 := cores[c].shadow;
    cores[c].promo := cores[c].shadow;
    clear_item(cores[c].shadow);
  end;

  -- Refill answer and shadow insert. An insert older than the shadow
  -- buffer's epoch of this cycle is dropped, and the answer still goes out.
  if cores[c].miss = MissHeld then
    if !stale_epoch(cores[c].held.epoch, arrival_epoch(c, apply)) then
      cores[c].shadow := cores[c].held;
    end;
    clear_item(cores[c].held);
    cores[c].miss := MissIdle;
  end;

  -- walk result arrives
  arrival := false;
  if result.valid & result.targets[c] & cores[c].miss = MissWait then
    keep := !stale_epoch(result.epoch, leaf_epoch[c]);
    if apply & ArrivalSeesScope then
      if ResultCoveringOnly then
        keep := keep & !in_scope[leaf_applied[c]];
      else
        keep := keep & !stale_epoch(result.epoch, fence_epoch[leaf_applied[c]]);
      end;
    end;
    if tree_timing & !keep & !(apply & in_scope[leaf_applied[c]]) then
      error "walk result dropped by a scope that does not cover the page";
    end;
    if keep then
      arrival := true;
      cores[c].held.valid := true;
      cores[c].held.epoch := result.epoch;
      cores[c].held.stale := result.stale;
      cores[c].miss := MissHeld;
    end;
  end;

  if apply then
    f := leaf_applied[c];
    -- An arrival in this cycle is not held yet, and it was judged against
    -- this scope on its way in.
    if !arrival then
      check_result(cores[c].held, f);
      if !cores[c].held.valid & cores[c].miss = MissHeld then
        cores[c].miss := MissWait;
      end;
    end;
    check_held(cores[c].shadow, f);
    check_held(cores[c].l1, f);
    leaf_adopt(c);
  end;

  if lookup then
    cores[c].miss := MissWait;
  end;
end;

procedure clear_result();
begin
  result.valid := false;
  undefine result.epoch;
  undefine result.stale;
  for c: core_t do result.targets[c] := false; end;
end;

-- Walker: one context, read, check, then the result leaves
procedure walker_cycle(apply: boolean; memory: boolean;
                       waiting: array [core_t] of boolean);
var f: fence_t;
var held: boolean;
begin
  clear_result();
  held := walker.phase = WalkRead;

  if walker.phase = WalkCheck then
    result.valid := true;
    result.epoch := leaf_epoch[LeafWalker];
    result.targets := walker.targets;
    result.stale := walker.stale;
    walker.phase := WalkIdle;
    for c: core_t do walker.targets[c] := false; end;
    undefine walker.stale;
  elsif walker.phase = WalkRead then
    for c: core_t do
      walker.targets[c] := walker.targets[c] | waiting[c];
    end;
    if memory then
      walker.phase := WalkCheck;
      for k: fence_t do
        walker.stale[k] := leaf_applied[LeafWalker] <= k;
      end;
    end;
  elsif exists c: core_t do waiting[c] end then
    walker.phase := WalkRead;
    walker.targets := waiting;
  end;

  if apply then
    f := leaf_applied[LeafWalker];
    if held & in_scope[f] then
      walker.phase := WalkRead;
      undefine walker.stale;
    end;
    leaf_adopt(LeafWalker);
  end;
end;

procedure launch(both: boolean);
var f: fence_t;
var e: epoch_t;
begin
  if launched[0] then f := 1; else f := 0; end;
  groups := groups + 1;
  if PerFlitEpoch then e := f + 1; else e := groups; end;
  launched[f] := true;
  fence_epoch[f] := e;
  group_last[f] := f;
  if both then
    launched[1] := true;
    group_last[0] := 1;
    group_last[1] := 1;
    if PerFlitEpoch then fence_epoch[1] := 2; else fence_epoch[1] := e; end;
  end;
end;

function engine_idle(): boolean;
begin
  return forall f: fence_t do launched[f] -> acked(f) end;
end;

ruleset s0: boolean; s1: boolean; tree: boolean do
  startstate "reset"
  begin
    tree_timing := tree;
    walker_applied := false;
    in_scope[0] := s0;
    in_scope[1] := s1;
    for f: fence_t do
      launched[f] := false;
      undefine fence_epoch[f];
      undefine group_last[f];
    end;
    groups := 0;
    for l: leaf_t do
      leaf_epoch[l] := 0;
      leaf_applied[l] := 0;
    end;
    for c: core_t do
      cores[c].miss := MissIdle;
      clear_item(cores[c].held);
      clear_item(cores[c].shadow);
      clear_item(cores[c].l1);
      clear_item(cores[c].promo);
    end;
    walker.phase := WalkIdle;
    for c: core_t do walker.targets[c] := false; end;
    undefine walker.stale;
    clear_result();
    clear_item(slice.fill_read);
    clear_item(slice.fill_write);
    clear_item(slice.entry);
  end;
end;

-- One clock cycle. Every choice that cannot matter in a state must be false,
-- so each distinct behaviour is one rule.
ruleset engine_op: 0..2;
        apply0: boolean; apply1: boolean; apply_slice: boolean; apply_walker: boolean;
        memory: boolean; act0: boolean; act1: boolean do
  rule "cycle"
    (engine_op = 1 -> (engine_idle() & !launched[NumFences - 1])) &
    (engine_op = 2 -> !launched[0]) &
    (apply0 -> can_apply(0)) &
    (apply1 -> can_apply(1)) &
    (apply_slice -> can_apply(LeafSlice)) &
    (apply_walker -> can_apply(LeafWalker)) &
    (memory -> walker.phase = WalkRead) &
    (act0 -> can_act(0)) &
    (act1 -> can_act(1)) &
    (tree_timing -> (apply0 = walker_applied & apply1 = walker_applied))
  ==>
  var taken:   array [core_t] of boolean;
  var waiting: array [core_t] of boolean;
  begin
    -- refill answers of this cycle
    for c: core_t do
      if cores[c].miss = MissHeld & dirty(cores[c].held) then
        error "translation read before an acknowledged fence returned to a core";
      end;
    end;

    -- cores that need a walk and have none coming, sampled before the cycle
    for c: core_t do
      waiting[c] := cores[c].miss = MissWait & !walker.targets[c] &
                    !(result.valid & result.targets[c]);
    end;

    slice_cycle(apply_slice, taken);
    core_cycle(0, apply0, act0, taken[0]);
    core_cycle(1, apply1, act1, taken[1]);
    walker_cycle(apply_walker, memory, waiting);
    walker_applied := tree_timing & apply_walker;

    if engine_op != 0 then
      launch(engine_op = 2);
    end;
  end;
end;

-- Checks
invariant "no stale translation in a shadow entry after the acknowledgment"
  forall c: core_t do !dirty(cores[c].shadow) end;

invariant "no stale translation in an L1 after the acknowledgment"
  forall c: core_t do !dirty(cores[c].l1) end;

invariant "no stale translation filled into the slice after the acknowledgment"
  !dirty(slice.entry);

liveness "every fence acknowledged"
  forall f: fence_t do acked(f) end;
