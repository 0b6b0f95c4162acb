-- Fence messages between the shootdown engine, the invalidation tree and its leaves

const
  NumCores:    2;
  NumLeaves:   4;     -- core 0, core 1, slice, walker
  NumSwitches: 3;
  EpochMod:    4;     -- epochs wrap, at most two scopes are ever in flight

type
  core_t:   0..NumCores-1;
  leaf_t:   0..NumLeaves-1;
  switch_t: 0..NumSwitches-1;
  side_t:   0..1;      -- 0 left, 1 right
  epoch_t:  0..EpochMod-1;

  flit_kind_t: enum { FlitScope, FlitAck };

  -- The fence a scope belongs to is named by its requesting core, because a
  -- core has at most one fence outstanding.
  flit_t: record
    kind:  flit_kind_t;
    leaf:  leaf_t;
    last:  boolean;
    epoch: epoch_t;
    fence: core_t;
  end;

  slot_t: record
    full: boolean;
    flit: flit_t;
  end;

  down_slot_t: record
    full: boolean;
    flit: flit_t;
    sent: array [side_t] of boolean;
  end;

  switch_state_t: record
    down: down_slot_t;                  -- parent input buffer
    up:   array [side_t] of slot_t;     -- left and right input buffers
  end;

  leaf_state_t: record
    epoch:   epoch_t;
    ack_due: boolean;
  end;

  engine_phase_t: enum { EngIdle, EngSending, EngCollecting };

  engine_state_t: record
    phase:   engine_phase_t;
    epoch:   epoch_t;
    pending: array [core_t] of boolean;
    group:   array [core_t] of boolean;
    sent:    array [core_t] of boolean;
    acked:   array [leaf_t] of boolean;
  end;

  core_phase_t: enum { CoreIdle, CoreWaiting };

var
  switches: array [switch_t] of switch_state_t;
  leaves:   array [leaf_t] of leaf_state_t;
  engine:   engine_state_t;
  cores:    array [core_t] of core_phase_t;

-- Tree shape: switch 0 is the root, switch 1 joins the cores and switch 2
-- joins the slice (left) and the walker (right).
function child_is_leaf(s: switch_t): boolean;
begin
  return s != 0;
end;

function child_switch(s: switch_t; d: side_t): switch_t;
begin
  return d + 1;
end;

function child_leaf(s: switch_t; d: side_t): leaf_t;
begin
  return (s - 1) * 2 + d;
end;

function leaf_parent(l: leaf_t): switch_t;
begin
  return l / 2 + 1;
end;

function leaf_side(l: leaf_t): side_t;
begin
  return l % 2;
end;

function next_epoch(e: epoch_t): epoch_t;
begin
  return (e + 1) % EpochMod;
end;

procedure clear_slot(var slot: slot_t);
begin
  slot.full := false;
  undefine slot.flit;
end;

procedure clear_down(var slot: down_slot_t);
begin
  slot.full := false;
  undefine slot.flit;
  for d: side_t do
    slot.sent[d] := false;
  end;
end;

-- Leaf receives a scope
procedure leaf_sink(l: leaf_t; flit: flit_t);
begin
  if flit.kind != FlitScope then
    error "leaf received an acknowledgment";
  end;
  if leaves[l].ack_due then
    error "leaf received a scope before its acknowledgment left";
  end;
  if flit.epoch != next_epoch(leaves[l].epoch) then
    error "scope lost, duplicated or out of order";
  end;
  leaves[l].epoch := flit.epoch;
  if flit.last then
    leaves[l].ack_due := true;
  end;
end;

-- Engine receives whatever comes up out of the root
procedure engine_sink(flit: flit_t);
begin
  if flit.kind != FlitAck then
    error "engine received a scope";
  end;
  if engine.phase != EngCollecting then
    error "acknowledgment outside a group";
  end;
  if engine.acked[flit.leaf] then
    error "second acknowledgment from one leaf";
  end;
  engine.acked[flit.leaf] := true;

  if forall l: leaf_t do engine.acked[l] end then
    for c: core_t do
      if engine.group[c] then
        if cores[c] != CoreWaiting then
          error "fence answered twice";
        end;
        cores[c] := CoreIdle;
      end;
      engine.group[c] := false;
      engine.sent[c] := false;
    end;
    for l: leaf_t do
      engine.acked[l] := false;
    end;
    engine.phase := EngIdle;
  end;
end;

startstate "reset"
begin
  for s: switch_t do
    clear_down(switches[s].down);
    for d: side_t do
      clear_slot(switches[s].up[d]);
    end;
  end;
  for l: leaf_t do
    leaves[l].epoch := 0;
    leaves[l].ack_due := false;
  end;
  engine.phase := EngIdle;
  engine.epoch := 0;
  for c: core_t do
    engine.pending[c] := false;
    engine.group[c] := false;
    engine.sent[c] := false;
    cores[c] := CoreIdle;
  end;
  for l: leaf_t do
    engine.acked[l] := false;
  end;
end;

-- Core requests
ruleset c: core_t do
  rule "core issues a fence"
    cores[c] = CoreIdle
  ==>
  begin
    if engine.pending[c] | engine.group[c] then
      error "engine already holds a fence of this core";
    end;
    cores[c] := CoreWaiting;
    engine.pending[c] := true;
  end;
end;

-- Engine launch and broadcast
rule "engine launches a group"
  engine.phase = EngIdle & exists c: core_t do engine.pending[c] end
==>
begin
  for c: core_t do
    engine.group[c] := engine.pending[c];
    engine.sent[c] := false;
    engine.pending[c] := false;
  end;
  engine.phase := EngSending;
end;

ruleset c: core_t do
  rule "engine sends a scope"
    engine.phase = EngSending & !switches[0].down.full &
    engine.group[c] & !engine.sent[c] &
    forall k: core_t do (k < c & engine.group[k]) -> engine.sent[k] end
  ==>
  var flit: flit_t;
  begin
    engine.epoch := next_epoch(engine.epoch);
    flit.kind := FlitScope;
    flit.leaf := 0;
    flit.epoch := engine.epoch;
    flit.fence := c;
    flit.last := forall k: core_t do (k > c) -> !engine.group[k] end;
    switches[0].down.full := true;
    switches[0].down.flit := flit;
    engine.sent[c] := true;
    if flit.last then
      engine.phase := EngCollecting;
    end;
  end;
end;

-- Broadcast down: each side of a switch forwards once, then the buffer frees
ruleset s: switch_t; d: side_t do
  rule "switch forwards a scope down"
    switches[s].down.full & !switches[s].down.sent[d] &
    (child_is_leaf(s) | !switches[child_switch(s, d)].down.full)
  ==>
  begin
    if child_is_leaf(s) then
      leaf_sink(child_leaf(s, d), switches[s].down.flit);
    else
      switches[child_switch(s, d)].down.full := true;
      switches[child_switch(s, d)].down.flit := switches[s].down.flit;
      for k: side_t do
        switches[child_switch(s, d)].down.sent[k] := false;
      end;
    end;
    switches[s].down.sent[d] := true;
    if forall k: side_t do switches[s].down.sent[k] end then
      clear_down(switches[s].down);
    end;
  end;
end;

-- Leaf acknowledgment into its switch
ruleset l: leaf_t do
  rule "leaf sends its acknowledgment"
    leaves[l].ack_due & !switches[leaf_parent(l)].up[leaf_side(l)].full
  ==>
  var flit: flit_t;
  begin
    flit.kind := FlitAck;
    flit.leaf := l;
    flit.last := false;
    flit.epoch := leaves[l].epoch;
    flit.fence := 0;
    switches[leaf_parent(l)].up[leaf_side(l)].full := true;
    switches[leaf_parent(l)].up[leaf_side(l)].flit := flit;
    leaves[l].ack_due := false;
  end;
end;

-- Up output of a switch. The model picks either input, which covers every
-- ratio setting; the wait bound of the counters is proved separately.
ruleset d: side_t do
  rule "root hands a flit to the engine"
    switches[0].up[d].full
  ==>
  begin
    engine_sink(switches[0].up[d].flit);
    clear_slot(switches[0].up[d]);
  end;
end;

ruleset s: 1..NumSwitches-1; d: side_t do
  rule "switch forwards up"
    switches[s].up[d].full & !switches[0].up[s - 1].full
  ==>
  begin
    switches[0].up[s - 1] := switches[s].up[d];
    clear_slot(switches[s].up[d]);
  end;
end;

-- Checks
invariant "at most two scopes in flight"
  forall l: leaf_t do
    (engine.epoch + EpochMod - leaves[l].epoch) % EpochMod <= NumCores
  end;

invariant "an idle engine holds no group"
  engine.phase = EngIdle -> forall c: core_t do !engine.group[c] end;

invariant "a waiting core has its fence in the engine"
  forall c: core_t do
    cores[c] = CoreWaiting -> (engine.pending[c] | engine.group[c])
  end;

liveness "fence of core 0 answered" cores[0] = CoreIdle;
liveness "fence of core 1 answered" cores[1] = CoreIdle;
