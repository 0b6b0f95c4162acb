-- Fence messages between two clusters on the fabric port, with reset notices

const
  NumClusters: 2;
  NumTags:     2;     -- outstanding broadcast table entries
  ChanDepth:   3;     -- flits the fabric holds in each direction
  FenceBudget: 3;     -- local fences of each cluster
  ResetBudget: 1;     -- resets of each cluster after the power-on one

  -- true: a cluster is reset only while its handshake is finished, that is
  -- every peer has answered its notice and it owes no answer.
  ResetWhenSettled: true;

  -- true: a notice cancels the acknowledgments still owed to its sender.
  CancelAcks: true;

  -- true: the engine applies remote requests while broadcasts of its own
  -- wait for acknowledgments.
  ApplyWhileWaiting: true;

  -- true: a notice is answered even from a cluster that is not yet in the
  -- mask, which is the case while software has not written it after reset.
  AnswerAbsent: true;

type
  cluster_t: 0..NumClusters-1;
  tag_t:     0..NumTags-1;
  id_t:      0..FenceBudget-1;
  issued_t:  0..FenceBudget;
  depth_t:   0..ChanDepth;
  budget_t:  0..ResetBudget;

  flit_kind_t: enum { FlitHeader, FlitAddress, FlitAck, FlitNotice, FlitAnswer };

  -- id is a ghost that names the fence instance behind a request or an
  -- acknowledgment. The RTL carries the scope instead.
  flit_t: record
    kind:  flit_kind_t;
    tag:   tag_t;
    id:    id_t;
  end;

  channel_t: record
    used:  depth_t;
    flits: array [0..ChanDepth-1] of flit_t;
  end;

  peer_state_t: enum { PeerDone, PeerToSend, PeerSent };

  -- applied is a ghost: the peer applied this instance of the fence.
  entry_t: record
    valid:   boolean;
    id:      id_t;
    state:   array [cluster_t] of peer_state_t;
    applied: array [cluster_t] of boolean;
  end;

  partial_t: record
    valid: boolean;
    tag:   tag_t;
    id:    id_t;
  end;

  request_t: record
    valid:  boolean;
    source: cluster_t;
    tag:    tag_t;
    id:     id_t;
    ack:    boolean;    -- still owes its acknowledgment
  end;

  cluster_state_t: record
    present:    array [cluster_t] of boolean;   -- mask bit
    synced:     array [cluster_t] of boolean;   -- peer answered our notice
    notice_due: array [cluster_t] of boolean;
    answer_due: array [cluster_t] of boolean;
    table:      array [tag_t] of entry_t;
    issued:     issued_t;                       -- also names the next fence
    sending:    partial_t;                      -- header out, address next
    partial:    array [cluster_t] of partial_t; -- header in, address awaited
    waiting:    request_t;                      -- remote request for the engine
    owed:       array [cluster_t] of array [tag_t] of boolean;
    owed_id:    array [cluster_t] of array [tag_t] of id_t;    -- ghost
    resets:     budget_t;
  end;

var
  clusters: array [cluster_t] of cluster_state_t;
  channels: array [cluster_t] of array [cluster_t] of channel_t;   -- [source][destination]

-- Helpers
function peer_of(c: cluster_t): cluster_t;
begin
  return NumClusters - 1 - c;
end;

function chan_full(src: cluster_t; dst: cluster_t): boolean;
begin
  return channels[src][dst].used = ChanDepth;
end;

function entry_busy(c: cluster_t; t: tag_t): boolean;
begin
  return clusters[c].table[t].valid;
end;

procedure push(src: cluster_t; dst: cluster_t; kind: flit_kind_t; tag: tag_t; id: id_t);
var flit: flit_t;
begin
  flit.kind := kind;
  flit.tag := tag;
  flit.id := id;
  channels[src][dst].flits[channels[src][dst].used] := flit;
  channels[src][dst].used := channels[src][dst].used + 1;
end;

-- Notices and answers carry nothing else
procedure push_control(src: cluster_t; dst: cluster_t; kind: flit_kind_t);
var flit: flit_t;
begin
  undefine flit;
  flit.kind := kind;
  channels[src][dst].flits[channels[src][dst].used] := flit;
  channels[src][dst].used := channels[src][dst].used + 1;
end;

procedure pop(src: cluster_t; dst: cluster_t);
begin
  for i: 0..ChanDepth-2 do
    if i + 1 < channels[src][dst].used then
      channels[src][dst].flits[i] := channels[src][dst].flits[i + 1];
    end;
  end;
  channels[src][dst].used := channels[src][dst].used - 1;
  undefine channels[src][dst].flits[channels[src][dst].used];
end;

procedure clear_partial(var part: partial_t);
begin
  part.valid := false;
  undefine part.tag;
  undefine part.id;
end;

procedure clear_request(var req: request_t);
begin
  req.valid := false;
  undefine req.source;
  undefine req.tag;
  undefine req.id;
  undefine req.ack;
end;

procedure clear_owed(c: cluster_t; p: cluster_t; t: tag_t);
begin
  clusters[c].owed[p][t] := false;
  undefine clusters[c].owed_id[p][t];
end;

procedure clear_entry(var entry: entry_t);
begin
  entry.valid := false;
  undefine entry.id;
  undefine entry.state;
  undefine entry.applied;
end;

-- Cluster state after reset. The mask is clear until software writes it.
procedure reset_cluster(c: cluster_t);
begin
  for p: cluster_t do
    clusters[c].present[p] := false;
    clusters[c].synced[p] := false;
    clusters[c].notice_due[p] := false;
    clusters[c].answer_due[p] := false;
    clear_partial(clusters[c].partial[p]);
    for t: tag_t do
      clear_owed(c, p, t);
    end;
  end;
  for t: tag_t do
    clear_entry(clusters[c].table[t]);
  end;
  clear_request(clusters[c].waiting);
  clear_partial(clusters[c].sending);
  -- The fence count is not reset, so every fence has a name of its own
end;

-- Receive side
procedure take_notice(c: cluster_t; p: cluster_t);
begin
  clear_partial(clusters[c].partial[p]);
  if CancelAcks then
    for t: tag_t do
      clear_owed(c, p, t);
    end;
    if clusters[c].waiting.valid then
      if clusters[c].waiting.source = p then
        clusters[c].waiting.ack := false;
      end;
    end;
  end;
  -- Every fence the peer has not acknowledged goes out again
  for t: tag_t do
    if clusters[c].table[t].valid then
      if clusters[c].table[t].state[p] = PeerSent then
        clusters[c].table[t].state[p] := PeerToSend;
      end;
    end;
  end;

  clusters[c].answer_due[p] := true;
end;

function talking(c: cluster_t; p: cluster_t): boolean;
begin
  return clusters[c].present[p] & clusters[c].synced[p];
end;

procedure take_header(c: cluster_t; p: cluster_t; flit: flit_t);
begin
  if talking(c, p) then
    if clusters[c].partial[p].valid then
      error "header while a request from the same cluster is incomplete";
    end;
    clusters[c].partial[p].valid := true;
    clusters[c].partial[p].tag := flit.tag;
    clusters[c].partial[p].id := flit.id;
  end;
end;

procedure take_address(c: cluster_t; p: cluster_t; flit: flit_t);
begin
  if talking(c, p) then
    if !clusters[c].partial[p].valid then
      error "address flit without its header";
    end;
    if clusters[c].partial[p].tag != flit.tag then
      error "address flit of another request";
    end;
    clusters[c].waiting.valid := true;
    clusters[c].waiting.source := p;
    clusters[c].waiting.tag := flit.tag;
    clusters[c].waiting.id := flit.id;
    clusters[c].waiting.ack := true;
    clear_partial(clusters[c].partial[p]);
  end;
end;

procedure take_ack(c: cluster_t; p: cluster_t; flit: flit_t);
begin
  if talking(c, p) then
    if !clusters[c].table[flit.tag].valid then
      error "acknowledgment for a free tag";
    end;
    if clusters[c].table[flit.tag].state[p] != PeerSent then
      error "acknowledgment the table does not expect";
    end;
    if clusters[c].table[flit.tag].id != flit.id then
      error "acknowledgment of another fence counted";
    end;
    if !clusters[c].table[flit.tag].applied[p] then
      error "acknowledgment counted before the peer applied the fence";
    end;
    clusters[c].table[flit.tag].state[p] := PeerDone;
    if forall q: cluster_t do clusters[c].table[flit.tag].state[q] = PeerDone end then
      clear_entry(clusters[c].table[flit.tag]);
    end;
  end;
end;

startstate "power-on reset"
begin
  for c: cluster_t do
    reset_cluster(c);
    clusters[c].issued := 0;
    clusters[c].resets := ResetBudget;
    for p: cluster_t do
      channels[c][p].used := 0;
      undefine channels[c][p].flits;
    end;
  end;
end;

-- Local fences, lowest free entry first
ruleset c: cluster_t; t: tag_t do
  rule "local fence takes a broadcast entry"
    clusters[c].issued < FenceBudget & !entry_busy(c, t) &
    exists p: cluster_t do clusters[c].present[p] end &
    forall k: tag_t do k < t -> entry_busy(c, k) end
  ==>
  begin
    clusters[c].table[t].valid := true;
    clusters[c].table[t].id := clusters[c].issued;
    clusters[c].issued := clusters[c].issued + 1;
    for p: cluster_t do
      clusters[c].table[t].applied[p] := false;
      if clusters[c].present[p] then
        clusters[c].table[t].state[p] := PeerToSend;
      else
        clusters[c].table[t].state[p] := PeerDone;
      end;
    end;
  end;
end;

-- Software writes the mask after reset, and the port sends its notice then
ruleset c: cluster_t do
  rule "software sets the mask bit of the peer"
    !clusters[c].present[peer_of(c)]
  ==>
  begin
    clusters[c].present[peer_of(c)] := true;
    clusters[c].notice_due[peer_of(c)] := true;
  end;
end;

-- Transmit side. The address flit follows its header at once, a notice goes
-- before anything else to its cluster, and requests wait for the answer to
-- it and for any answer we owe. Otherwise the order of the flits is free.
ruleset c: cluster_t do
  rule "send the address flit"
    clusters[c].sending.valid & !chan_full(c, peer_of(c))
  ==>
  begin
    push(c, peer_of(c), FlitAddress, clusters[c].sending.tag, clusters[c].sending.id);
    clear_partial(clusters[c].sending);
  end;

  rule "send a notice"
    !clusters[c].sending.valid & clusters[c].notice_due[peer_of(c)] &
    !chan_full(c, peer_of(c))
  ==>
  begin
    push_control(c, peer_of(c), FlitNotice);
    clusters[c].notice_due[peer_of(c)] := false;
  end;

  rule "send an answer"
    !clusters[c].sending.valid & !clusters[c].notice_due[peer_of(c)] &
    clusters[c].answer_due[peer_of(c)] & !chan_full(c, peer_of(c))
  ==>
  begin
    push_control(c, peer_of(c), FlitAnswer);
    clusters[c].answer_due[peer_of(c)] := false;
  end;
end;

ruleset c: cluster_t; t: tag_t do
  rule "send an acknowledgment"
    !clusters[c].sending.valid & !clusters[c].notice_due[peer_of(c)] &
    clusters[c].owed[peer_of(c)][t] & !chan_full(c, peer_of(c))
  ==>
  begin
    push(c, peer_of(c), FlitAck, t, clusters[c].owed_id[peer_of(c)][t]);
    clear_owed(c, peer_of(c), t);
  end;

  rule "send a request header"
    !clusters[c].sending.valid & talking(c, peer_of(c)) &
    !clusters[c].notice_due[peer_of(c)] & !clusters[c].answer_due[peer_of(c)] &
    entry_busy(c, t) &
    !chan_full(c, peer_of(c))
  ==>
  begin
    if clusters[c].table[t].state[peer_of(c)] = PeerToSend then
      push(c, peer_of(c), FlitHeader, t, clusters[c].table[t].id);
      clusters[c].table[t].state[peer_of(c)] := PeerSent;
      clusters[c].sending.valid := true;
      clusters[c].sending.tag := t;
      clusters[c].sending.id := clusters[c].table[t].id;
    end;
  end;
end;

-- Receive side. The port refuses an address flit while a request still
-- waits for the engine, and takes every other flit at once.
ruleset c: cluster_t do
  rule "receive a flit"
    channels[peer_of(c)][c].used > 0 &
    !(channels[peer_of(c)][c].flits[0].kind = FlitAddress & clusters[c].waiting.valid)
  ==>
  var flit: flit_t;
      p:    cluster_t;
  begin
    p := peer_of(c);
    flit := channels[p][c].flits[0];
    pop(p, c);
    switch flit.kind
      case FlitNotice:
        if clusters[c].present[p] | AnswerAbsent then
          take_notice(c, p);
        end;
      case FlitAnswer:
        if !clusters[c].present[p] | clusters[c].synced[p] | clusters[c].notice_due[p] then
          error "answer without a notice";
        end;
        clusters[c].synced[p] := true;
      case FlitHeader:  take_header(c, p, flit);
      case FlitAddress: take_address(c, p, flit);
      case FlitAck:     take_ack(c, p, flit);
    end;
  end;

  -- The engine applies the remote request through the tree. Its
  -- acknowledgment is owed in a slot per peer and tag, so applying never
  -- waits for the transmit side.
  rule "engine applies a remote request"
    clusters[c].waiting.valid &
    (ApplyWhileWaiting | forall t: tag_t do !entry_busy(c, t) end)
  ==>
  var req: request_t;
  begin
    req := clusters[c].waiting;
    clear_request(clusters[c].waiting);

    if clusters[req.source].table[req.tag].valid then
      if clusters[req.source].table[req.tag].id = req.id then
        clusters[req.source].table[req.tag].applied[c] := true;
      end;
    end;
    if req.ack then
      if clusters[c].owed[req.source][req.tag] then
        error "second acknowledgment owed for one tag";
      end;
      clusters[c].owed[req.source][req.tag] := true;
      clusters[c].owed_id[req.source][req.tag] := req.id;
    end;
  end;

  rule "cluster reset"
    clusters[c].resets > 0 &
    (!ResetWhenSettled |
     forall p: cluster_t do
       p != c -> ((clusters[c].synced[p] | !clusters[c].present[p] |
                   clusters[c].notice_due[p]) & !clusters[c].answer_due[p])
     end)
  ==>
  begin
    reset_cluster(c);
    clusters[c].resets := clusters[c].resets - 1;
  end;
end;

-- Checks
function quiet(): boolean;
begin
  return forall c: cluster_t do
           (forall t: tag_t do !clusters[c].table[t].valid end) &
           talking(c, peer_of(c)) &
           !clusters[c].notice_due[peer_of(c)] &
           !clusters[c].answer_due[peer_of(c)] &
           channels[c][peer_of(c)].used = 0 &
           !clusters[c].waiting.valid &
           (forall t: tag_t do !clusters[c].owed[peer_of(c)][t] end)
         end;
end;

liveness "every broadcast completes and both links settle" quiet();
