// Fabric model: in-order links between clusters, peer clusters and checks on every flit

// Flit layout and codes of the interface specification (Flit format)
typedef enum logic [3:0] {
  LinkHeader  = 4'd1,
  LinkAddress = 4'd2,
  LinkAck     = 4'd3,
  LinkNotice  = 4'd4,
  LinkAnswer  = 4'd5
} link_kind_e;

typedef struct {
  link_kind_e  kind;
  logic [3:0]  destination;
  logic [3:0]  source;
  logic [3:0]  tag;
  logic [47:0] body;
} link_flit_t;

// cluster numbers are four bits wide
localparam int unsigned FabricClusters = 16;

typedef struct {
  link_flit_t flit;
  longint     due;
} fabric_transit_t;

// A fence of a peer towards one cluster
typedef struct {
  bit          valid;
  bit          sent;            // on the link, not yet acknowledged
  scope_t      scope;
  int unsigned accept_version;
  longint      sent_cycle;
} peer_fence_t;

typedef struct {
  int     tag;
  longint due;
} owed_ack_t;

// A request that reached a peer, for the tests
typedef struct {
  int     source;
  int     peer;
  int     tag;
  scope_t scope;
  longint cycle;
} fabric_seen_t;

// Eight broadcast table entries, so tags 0 to 7
localparam int unsigned FabricTags = 8;

// The engine starts local fences only while this many entries are free
localparam int unsigned FabricStartFree = 4;

// Cycles first to last, last -1 while open
typedef struct {
  longint first;
  longint last;
} cycle_span_t;

function automatic logic [63:0] flit_pack(link_flit_t flit);
  logic [63:0] bits;
  bits[63:60] = flit.kind;
  bits[59:56] = flit.destination;
  bits[55:52] = flit.source;
  bits[51:48] = flit.tag;
  bits[47:0]  = flit.body;
  return bits;
endfunction

function automatic link_flit_t flit_unpack(logic [63:0] bits);
  link_flit_t flit;
  flit.kind        = link_kind_e'(bits[63:60]);
  flit.destination = bits[59:56];
  flit.source      = bits[55:52];
  flit.tag         = bits[51:48];
  flit.body        = bits[47:0];
  return flit;
endfunction

function automatic link_flit_t fabric_make(link_kind_e kind, int destination, int source, int tag,
                                           logic [47:0] body = '0);
  link_flit_t flit;
  flit.kind        = kind;
  flit.destination = 4'(destination);
  flit.source      = 4'(source);
  flit.tag         = 4'(tag);
  flit.body        = body;
  return flit;
endfunction

// Scope kind field of a request header
function automatic logic [2:0] scope_code(scope_kind_e kind);
  case (kind)
    ScopeAll:      return 3'd0;
    ScopeAsid:     return 3'd1;
    ScopeAddr:     return 3'd2;
    ScopeAddrAsid: return 3'd3;
    ScopeVmid:     return 3'd4;
    ScopeVmidAddr: return 3'd5;
    ScopeGpa:      return 3'd6;
    default:       return 3'd7;
  endcase
endfunction

// Kind 7 is malformed and reads as the G-stage form, the default of the
// fence record below
function automatic scope_kind_e scope_of_code(logic [2:0] code);
  case (code)
    3'd0:    return ScopeAll;
    3'd1:    return ScopeAsid;
    3'd2:    return ScopeAddr;
    3'd3:    return ScopeAddrAsid;
    3'd4:    return ScopeVmid;
    3'd5:    return ScopeVmidAddr;
    default: return ScopeGpa;
  endcase
endfunction

function automatic bit header_malformed(link_flit_t flit);
  return flit.body[13:0] != 0 || flit.body[47:45] == 3'd7;
endfunction

function automatic logic [47:0] fabric_header_body(scope_t scope);
  logic [47:0] body = '0;
  body[47:45] = scope_code(scope.kind);
  body[44]    = scope.virt;
  body[43:30] = scope.vmid;
  body[29:14] = scope.asid;
  return body;
endfunction

function automatic logic [47:0] fabric_address_body(scope_t scope);
  logic [47:0] body = '0;
  body[37:0] = scope.vpn;
  return body;
endfunction

function automatic scope_t fabric_scope(link_flit_t header, link_flit_t address);
  scope_t scope;
  scope.kind = scope_of_code(header.body[47:45]);
  scope.virt = header.body[44];
  scope.vmid = header.body[43:30];
  scope.asid = header.body[29:14];
  scope.vpn  = address.body[37:0];
  return scope;
endfunction

// The fence record of the reference model that claims no more than a scope
// removes. Scopes that name guest entries map to the HFENCE forms.
function automatic fence_record_t fabric_record(scope_t scope, int unsigned accept_version);
  fence_record_t f;
  f.accept_version = accept_version;
  f.ack_cycle      = cycle;
  f.virt           = 0;
  f.va             = vaddr_t'(scope.vpn) << 12;
  f.asid           = scope.asid;
  f.vmid           = scope.vmid;
  f.rs1_zero       = 0;
  f.rs2_zero       = 0;
  f.access         = scope.virt ? AccHfenceVvma : AccSfenceVma;
  case (scope.kind)
    ScopeAll: begin
      f.rs1_zero = 1;
      f.rs2_zero = 1;
      if (scope.virt) f.access = AccHfenceGvma;
    end
    ScopeAsid:     f.rs1_zero = 1;
    ScopeAddr:     f.rs2_zero = 1;
    ScopeAddrAsid: ;
    ScopeVmid: begin
      f.access   = AccHfenceGvma;
      f.rs1_zero = 1;
      f.asid     = 16'(scope.vmid);
    end
    ScopeVmidAddr: begin
      f.access   = AccHfenceVvma;
      f.rs2_zero = 1;
    end
    default: begin
      f.access   = AccHfenceGvma;
      f.va       = (vaddr_t'(scope.vpn) << 12) >> 2;
      f.asid     = 16'(scope.vmid);
    end
  endcase
  return f;
endfunction

function automatic string fabric_flit_text(link_flit_t flit);
  return $sformatf("%s %0d->%0d tag %0d body %h", flit.kind.name(), flit.source, flit.destination,
                   flit.tag, flit.body);
endfunction

class tb_fabric;
  // knobs
  int              delay_min = 1;
  int              delay_max = 12;
  int              tx_ready_pct = 80;
  int              ack_min = 2;
  int              ack_max = 40;
  int              late_ack_pct = 0;    // acknowledgments held 300 to 800 cycles
  int              lost_ack_pct = 0;    // acknowledgments never sent
  bit              peer_waits = 0;      // acknowledge only once the own fences are acknowledged
  bit              deaf [FabricClusters];  // a peer that acknowledges nothing

  bit              present [FabricClusters];
  bit              is_port [FabricClusters];
  bit              is_peer [FabricClusters];
  tb_env           envs [FabricClusters];
  fabric_transit_t link [FabricClusters][FabricClusters][$];   // [source][destination]
  longint          link_due [FabricClusters][FabricClusters];

  // design ports
  bit              in_reset [FabricClusters];
  bit              rx_valid [FabricClusters];
  longint          start_cycle [FabricClusters];  // first edge after a reset at which the port runs
  bit              tx_waiting [FabricClusters];
  longint          tx_since [FabricClusters];        // first cycle the current tx flit was valid
  longint          mon_notice_cycle [FabricClusters][FabricClusters];
  logic [63:0]     tx_held [FabricClusters];
  link_flit_t      rx_flit [FabricClusters];
  int              rx_source [FabricClusters];
  bit              tx_ready [FabricClusters];

  // monitor of what the design ports send, [sender][receiver]
  bit              mon_partial [FabricClusters][FabricClusters];
  int              mon_partial_tag [FabricClusters][FabricClusters];
  int              mon_pending [FabricClusters][FabricClusters][FabricTags];
  bit              mon_notice_due [FabricClusters][FabricClusters];  // the sender owes its notice
  bit              mon_synced [FabricClusters][FabricClusters];      // the receiver answered the sender's notice
  bit              mon_answer_due [FabricClusters][FabricClusters];  // the sender owes an answer
  bit              mon_mask_set [FabricClusters];                    // CLUSTER_MASK written since reset
  longint          mon_request_cycle [FabricClusters][FabricClusters][FabricTags];
  int unsigned     request_latency [int];
  int unsigned     requests_out [FabricClusters];   // requests a port sent
  int unsigned     acks_in [FabricClusters];        // acknowledgments that reached a port

  // peers, [peer][port]
  bit              peer_synced [FabricClusters][FabricClusters];
  peer_fence_t     peer_fences [FabricClusters][FabricClusters][FabricTags];
  owed_ack_t       peer_owed [FabricClusters][FabricClusters][$];
  bit              peer_partial [FabricClusters][FabricClusters];
  link_flit_t      peer_header [FabricClusters][FabricClusters];
  int unsigned     peer_notices [FabricClusters][FabricClusters];

  // results
  fabric_seen_t    seen [$];
  int unsigned     ack_latency [int];
  int unsigned     peer_sent;
  int unsigned     peer_acked;
  int unsigned     acks_sent;
  int unsigned     malformed_sent;
  int unsigned     discarded;
  int unsigned     unrouted;
  int unsigned     lost;       // flits a port took in reset
  int unsigned     flits;

  // A stream of remote fences into one port, one every stream_gap cycles
  // from the peers in turn, with the scopes taken in turn
  int              stream_gap;
  int              stream_port;
  scope_t          stream_scopes [$];
  longint          stream_next;
  int unsigned     stream_sent;
  int unsigned     stream_full;   // no free tag at the peer, so the fence went later

  // the last header each port took from each source
  link_flit_t      taken_header [FabricClusters][FabricClusters];

  // remote requests a port took and has not acknowledged, [port][source][tag]
  bit              header_waiting [FabricClusters][FabricClusters];
  bit              remote_open [FabricClusters][FabricClusters][FabricTags];

  // Broadcast table of each port as its flits show it. An entry is in use
  // from its first request to the last acknowledgment owed to it.
  bit              broadcast_owed [FabricClusters][FabricTags][FabricClusters];  // [port][tag][destination]
  cycle_span_t     table_short [FabricClusters][$];  // fewer than FabricStartFree entries free

  function void add_port(int cluster, tb_env env);
    present[cluster] = 1;
    is_port[cluster] = 1;
    envs[cluster]    = env;
    env.fabric       = this;
    env.fabric_port  = cluster;
  endfunction

  function void add_peer(int cluster);
    present[cluster] = 1;
    is_peer[cluster] = 1;
    foreach (present[p]) peer_synced[cluster][p] = 1;
  endfunction

  // The test wrote CLUSTER_MASK of a port
  function void note_mask(int port);
    mon_mask_set[port] = 1;
  endfunction

  function bit [15:0] mask_for(int cluster);
    bit [15:0] mask = '0;
    foreach (present[c]) if (present[c] && c != cluster) mask[c] = 1'b1;
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Links
  // ---------------------------------------------------------------------------
  function void push(int source, int destination, link_flit_t flit, int extra = 0);
    fabric_transit_t item;
    longint          due = cycle + $urandom_range(delay_max, delay_min) + extra;
    if (due < link_due[source][destination]) due = link_due[source][destination];
    link_due[source][destination] = due;
    item.flit = flit;
    item.due  = due;
    link[source][destination].push_back(item);
    flits++;
  endfunction

  // The flits queued from source to port are presented from the next cycle
  // on, and every other source's wait at least a few cycles more. A flit
  // already presented goes back to the head of its link.
  function void lead(int source, int port, int hold = 8);
    rx_valid[port] = 0;
    foreach (present[s]) begin
      longint due = s == source ? cycle : cycle + hold;
      for (int i = 0; i < link[s][port].size(); i++)
        if (s == source || link[s][port][i].due < due) link[s][port][i].due = due;
      if (s == source || link_due[s][port] < due) link_due[s][port] = due;
    end
  endfunction

  function int in_flight();
    int n = 0;
    foreach (present[s]) foreach (present[d]) n += link[s][d].size();
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor of the design's flits as they enter the fabric
  // ---------------------------------------------------------------------------
  // A flit the cluster offered when reset came is dropped by the reset
  function void port_reset(int cluster);
    mon_mask_set[cluster] = 0;
    tx_waiting[cluster]   = 0;
    foreach (present[x]) begin
      header_waiting[cluster][x] = 0;
      for (int t = 0; t < FabricTags; t++) begin
        remote_open[cluster][x][t]    = 0;
        broadcast_owed[cluster][t][x] = 0;
      end
      mon_partial[cluster][x]    = 0;
      mon_answer_due[cluster][x] = 0;
      mon_synced[cluster][x]     = 0;
      mon_notice_due[cluster][x] = present[x] && x != cluster;
    end
  endfunction

  function void monitor(int sender, link_flit_t flit);
    int receiver = flit.destination;
    string what = fabric_flit_text(flit);
    if (flit.source != sender) fail($sformatf("fabric: cluster %0d sent %s with a wrong source", sender, what));
    if (receiver == sender) begin
      fail($sformatf("fabric: cluster %0d sent %s to itself", sender, what));
      return;
    end
    // a mask can name clusters that this fabric does not have, and their
    // flits go nowhere
    if (!present[receiver]) begin
      unrouted++;
      return;
    end
    // A notice is due only once the mask names the receiver, and a notice
    // from the receiver is answered before that
    if (mon_notice_due[sender][receiver] && flit.kind != LinkNotice &&
        (mon_mask_set[sender] || flit.kind != LinkAnswer))
      fail($sformatf("fabric: cluster %0d sent %s before its reset notice", sender, what));
    case (flit.kind)
      // a notice follows a reset or a mask bit being set, and the sender
      // then discards everything from the receiver until it is answered
      LinkNotice: begin
        if (flit.tag != 0 || flit.body != 0) fail($sformatf("fabric: notice with unused bits set: %s", what));
        mon_notice_due[sender][receiver] = 0;
        mon_synced[sender][receiver]     = 0;
      end
      LinkAnswer: begin
        if (!mon_answer_due[sender][receiver])
          fail($sformatf("fabric: cluster %0d answered a notice it did not get", sender));
        if (flit.tag != 0 || flit.body != 0) fail($sformatf("fabric: answer with unused bits set: %s", what));
        mon_answer_due[sender][receiver] = 0;
        handshake(sender, receiver);
      end
      LinkHeader: begin
        if (flit.tag >= FabricTags) fail($sformatf("fabric: request with tag %0d: %s", flit.tag, what));
        if (!mon_synced[sender][receiver])
          fail($sformatf("fabric: cluster %0d sent a request before its notice was answered", sender));
        if (mon_answer_due[sender][receiver] && tx_since[sender] > mon_notice_cycle[sender][receiver])
          fail($sformatf("fabric: cluster %0d sent a request before answering a notice", sender));
        if (mon_partial[sender][receiver])
          fail($sformatf("fabric: cluster %0d sent a header while a request was incomplete", sender));
        if (header_malformed(flit)) fail($sformatf("fabric: malformed header %s", what));
        mon_partial[sender][receiver]     = 1;
        mon_partial_tag[sender][receiver] = flit.tag;
        if (flit.tag < FabricTags) broadcast_owed[sender][flit.tag][receiver] = 1;
      end
      LinkAddress: begin
        if (!mon_partial[sender][receiver] || mon_partial_tag[sender][receiver] != flit.tag)
          fail($sformatf("fabric: cluster %0d sent an address flit without its header: %s", sender, what));
        if (flit.body[47:38] != 0) fail($sformatf("fabric: malformed address flit %s", what));
        mon_partial[sender][receiver] = 0;
        if (mon_pending[sender][receiver][flit.tag] != 0)
          fail($sformatf("fabric: cluster %0d reused tag %0d towards %0d before its acknowledgment",
                         sender, flit.tag, receiver));
        mon_pending[sender][receiver][flit.tag]++;
        requests_out[sender]++;
        mon_request_cycle[sender][receiver][flit.tag] = cycle;
      end
      LinkAck: begin
        if (flit.body != 0) fail($sformatf("fabric: acknowledgment with unused bits set: %s", what));
        // a flit already held on the port when the notice came cannot be
        // taken back
        if (mon_answer_due[sender][receiver] && tx_since[sender] > mon_notice_cycle[sender][receiver])
          fail($sformatf("fabric: cluster %0d acknowledged before answering a notice", sender));
        if (mon_pending[receiver][sender][flit.tag] == 0)
          fail($sformatf("fabric: cluster %0d acknowledged tag %0d of cluster %0d, which has no request outstanding",
                         sender, flit.tag, receiver));
        else begin
          mon_pending[receiver][sender][flit.tag]--;
          request_latency[int'(cycle - mon_request_cycle[receiver][sender][flit.tag])]++;
        end
        if (envs[sender] != null) envs[sender].l2_bound.note_remote_acked(receiver, flit.tag);
      end
      default: fail($sformatf("fabric: cluster %0d sent a flit of unknown kind: %s", sender, what));
    endcase
    if (mon_partial[sender][receiver] && flit.kind != LinkHeader && flit.kind != LinkAddress)
      fail($sformatf("fabric: cluster %0d put %s between a header and its address", sender, what));
  endfunction

  // After an answer to a notice, requests between the two clusters that
  // are still unacknowledged were lost in the reset or discarded, and come
  // again
  function void handshake(int a, int b);
    for (int t = 0; t < FabricTags; t++) begin
      mon_pending[a][b][t] = 0;
      mon_pending[b][a][t] = 0;
    end
  endfunction

  // A flit that reaches a design port: notices and answers change what the
  // monitor expects of that port
  function void delivered(int port, int source, link_flit_t flit);
    if (flit.destination != port || flit.source != source) return;
    if (flit.kind == LinkNotice) begin
      mon_answer_due[port][source]   = 1;
      mon_notice_cycle[port][source] = cycle;
    end
    if (flit.kind == LinkAnswer) mon_synced[port][source] = 1;
    if (flit.kind == LinkAck) acks_in[port]++;
    // an acknowledgment from a cluster that has not answered our notice is
    // discarded and frees nothing
    if (flit.kind == LinkAck && flit.tag < FabricTags && mon_synced[port][source])
      broadcast_owed[port][flit.tag][source] = 0;
    // the bound of L2 answers counts remote requests from the address flit
    // to the acknowledgment
    if (flit.kind == LinkHeader) taken_header[port][source] = flit;
    if (flit.kind == LinkAddress && envs[port] != null)
      envs[port].l2_bound.note_remote_taken(source, flit.tag, fabric_scope(taken_header[port][source], flit));
    note_remote(port, source, flit);
  endfunction

  // Requests open from their address flit to the acknowledgment. A notice
  // cancels the acknowledgments owed to its sender, so its requests are
  // closed there. Flits discarded before the handshake and malformed ones
  // open nothing, and a second header drops the waiting one.
  function void note_remote(int port, int source, link_flit_t flit);
    case (flit.kind)
      LinkNotice: begin
        header_waiting[port][source] = 0;
        for (int t = 0; t < FabricTags; t++) remote_open[port][source][t] = 0;
      end
      LinkHeader:
        if (mon_synced[port][source] && !header_malformed(flit))
          header_waiting[port][source] = !header_waiting[port][source];
      LinkAddress: begin
        if (mon_synced[port][source] && header_waiting[port][source] &&
            taken_header[port][source].tag == flit.tag)
          remote_open[port][source][flit.tag] = 1;
        header_waiting[port][source] = 0;
      end
      default: ;
    endcase
  endfunction

  function bit remote_in_flight(int port);
    foreach (present[s])
      for (int t = 0; t < FabricTags; t++)
        if (remote_open[port][s][t]) return 1;
    return 0;
  endfunction

  function int broadcast_in_use(int port);
    int in_use = 0;
    for (int t = 0; t < FabricTags; t++) begin
      bit owed = 0;
      foreach (present[d]) owed |= broadcast_owed[port][t][d];
      in_use += owed;
    end
    return in_use;
  endfunction

  // Once per cycle, after the port's flits
  function void note_table(int port);
    bit short_now = FabricTags - broadcast_in_use(port) < FabricStartFree;
    bit open      = table_short[port].size() > 0 && table_short[port][$].last < 0;
    if (short_now && !open) table_short[port].push_back('{cycle, -1});
    if (!short_now && open) table_short[port][$].last = cycle - 1;
  endfunction

  // Fewer than FabricStartFree entries were free in some cycle from first
  // to last
  function bit table_short_between(int port, longint first, longint last);
    foreach (table_short[port][i])
      if (table_short[port][i].first <= last &&
          (table_short[port][i].last < 0 || table_short[port][i].last >= first))
        return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Design ports
  // ---------------------------------------------------------------------------
  // held: the edge falls in the port's reset, from the first edge after the
  // fall of rst_ni until the port starts. quiet: the outputs must be low.
  function void sample_port(int port, bit held, bit quiet, bit tx_valid,
                            logic [63:0] tx_data, bit rx_ready);
    if (held) begin
      if (quiet && tx_valid === 1'b1)
        fail($sformatf("fabric: cluster %0d tx valid during reset", port));
      if (quiet && rx_ready === 1'b1)
        fail($sformatf("fabric: cluster %0d rx ready during reset", port));
      if (!in_reset[port]) port_reset(port);
      in_reset[port] = 1;
      lose_in_reset(port, tx_valid === 1'b1 && tx_ready[port], rx_ready === 1'b1);
      note_table(port);
      return;
    end
    if (in_reset[port]) start_cycle[port] = cycle;
    in_reset[port] = 0;

    // rx refuses only an address flit, when the remote queue is full
    if (rx_valid[port] && rx_ready !== 1'b1 && rx_flit[port].kind != LinkAddress &&
        cycle > start_cycle[port])
      fail($sformatf("fabric: cluster %0d refused %s", port, fabric_flit_text(rx_flit[port])));
    if (tx_waiting[port] && (tx_valid !== 1'b1 || tx_data !== tx_held[port]))
      fail($sformatf("fabric: cluster %0d dropped or changed a flit before it was taken", port));
    if (tx_valid === 1'b1 && !tx_waiting[port]) tx_since[port] = cycle;
    if (tx_valid === 1'b1 && $isunknown(tx_data))
      fail($sformatf("fabric: cluster %0d offers a flit with unknown bits %h", port, tx_data));
    if (tx_valid === 1'b1) begin
      link_flit_t offered = flit_unpack(tx_data);
      if (offered.kind == LinkAck) remote_open[port][offered.destination][offered.tag] = 0;
    end
    tx_waiting[port] = tx_valid === 1'b1 && !tx_ready[port];
    tx_held[port]    = tx_data;

    if (rx_valid[port] && rx_ready === 1'b1) begin
      void'(link[rx_source[port]][port].pop_front());
      delivered(port, rx_source[port], rx_flit[port]);
      rx_valid[port] = 0;
    end
    if (tx_valid === 1'b1 && tx_ready[port]) begin
      link_flit_t flit = flit_unpack(tx_data);
      monitor(port, flit);
      if (present[flit.destination] && flit.destination != port) push(port, flit.destination, flit);
    end
    note_table(port);
  endfunction

  // A flit the port takes up to the edge at which its outputs go low is lost
  // in the reset. The link drops one that a peer offered, so it never comes
  // again. A notice lost so would leave its sender waiting forever, and a
  // test must not reset a cluster with one on its way (interface
  // specification, Reset notices).
  function void lose_in_reset(int port, bit tx_taken, bit rx_taken);
    if (tx_taken) lost++;
    if (rx_valid[port] && rx_taken) begin
      if (rx_flit[port].kind == LinkNotice)
        $fatal(1, "fabric: cluster %0d took the notice of cluster %0d in reset", port,
               rx_source[port]);
      void'(link[rx_source[port]][port].pop_front());
      rx_valid[port] = 0;
      lost++;
    end
  endfunction

  // held_next: the next edge falls in the port's reset, so the link takes no
  // flit there. The peers keep offering theirs through the reset.
  function void drive_port(int port, bit held_next, output bit tx_ready_o, output bit rx_valid_o,
                           output logic [63:0] rx_data_o);
    tx_ready[port] = !held_next && $urandom_range(99) < tx_ready_pct;
    if (!rx_valid[port]) begin
      int sources [$];
      foreach (present[s])
        if (link[s][port].size() > 0 && link[s][port][0].due <= cycle) sources.push_back(s);
      if (sources.size() > 0) begin
        rx_source[port] = sources[$urandom_range(sources.size() - 1)];
        rx_flit[port]   = link[rx_source[port]][port][0].flit;
        rx_valid[port]  = 1;
      end
    end
    tx_ready_o = tx_ready[port];
    rx_valid_o = rx_valid[port];
    rx_data_o  = rx_valid[port] ? flit_pack(rx_flit[port]) : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Peers
  // ---------------------------------------------------------------------------
  function bit peer_fence_free(int peer, int port, output int tag);
    for (int t = 0; t < FabricTags; t++)
      if (!peer_fences[peer][port][t].valid) begin
        tag = t;
        return 1;
      end
    return 0;
  endfunction

  function void peer_send_request(int peer, int port, int tag);
    peer_fence_t f = peer_fences[peer][port][tag];
    push(peer, port, fabric_make(LinkHeader, port, peer, tag, fabric_header_body(f.scope)));
    push(peer, port, fabric_make(LinkAddress, port, peer, tag, fabric_address_body(f.scope)));
    peer_fences[peer][port][tag].sent       = 1;
    peer_fences[peer][port][tag].sent_cycle = cycle;
    mon_pending[peer][port][tag]++;
    mon_request_cycle[peer][port][tag] = cycle;
  endfunction

  function void peer_send_unsent(int peer, int port);
    if (!peer_synced[peer][port]) return;
    for (int t = 0; t < FabricTags; t++)
      if (peer_fences[peer][port][t].valid && !peer_fences[peer][port][t].sent)
        peer_send_request(peer, port, t);
  endfunction

  // A peer fence towards one design port. Returns 0 when every tag is busy.
  function bit peer_fence(int peer, int port, scope_t scope);
    int tag;
    if (!peer_fence_free(peer, port, tag)) return 0;
    peer_fences[peer][port][tag].valid          = 1;
    peer_fences[peer][port][tag].sent           = 0;
    peer_fences[peer][port][tag].scope          = scope;
    peer_fences[peer][port][tag].accept_version = envs[port].mem.version;
    peer_sent++;
    if (peer_synced[peer][port]) peer_send_request(peer, port, tag);
    return 1;
  endfunction

  function int peer_outstanding(int peer = -1);
    int n = 0;
    foreach (present[p])
      if (is_peer[p] && (peer < 0 || p == peer))
        foreach (present[d]) for (int t = 0; t < FabricTags; t++) n += peer_fences[p][d][t].valid;
    return n;
  endfunction

  function int owed_outstanding();
    int n = 0;
    foreach (present[p]) if (is_peer[p]) foreach (present[d]) n += peer_owed[p][d].size();
    return n;
  endfunction

  // A peer restarts: it forgets its fences and owed acknowledgments, sends a
  // notice to every design port and discards their flits until answered
  function void peer_reset(int peer);
    foreach (present[d]) begin
      if (!is_port[d]) continue;
      for (int t = 0; t < FabricTags; t++) peer_fences[peer][d][t].valid = 0;
      peer_owed[peer][d].delete();
      peer_partial[peer][d] = 0;
      peer_synced[peer][d]  = 0;
      push(peer, d, fabric_make(LinkNotice, d, peer, 0));
    end
  endfunction

  // Malformed flits, each to be dropped and to set the sticky error bit:
  // 0 an address flit without a header, 1 an acknowledgment of an entry
  // that waits for nothing from this peer, 2 an unknown kind, 3 an answer
  // to no notice, 4 another destination, 5 the receiver's own source, 6 an
  // unused bit set, 7 scope kind 7, 8 an acknowledgment tag above 7, 9 a
  // second header while one waits, 10 an address flit of another tag. The
  // last two sit inside a request, whose waiting header is dropped with them
  // as the interface specification says, so nothing of it may be applied or
  // acknowledged.
  localparam int unsigned MalformedKinds = 11;

  function void peer_malformed(int peer, int port, int which, scope_t good);
    link_flit_t flit;
    int         tag = 0;
    malformed_sent++;
    for (int t = 0; t < FabricTags; t++) if (mon_pending[port][peer][t] == 0) tag = t;
    case (which)
      0: flit = fabric_make(LinkAddress, port, peer, 5, fabric_address_body(good));
      1: flit = fabric_make(LinkAck, port, peer, tag);
      2: flit = fabric_make(link_kind_e'(4'd9), port, peer, 0);
      3: flit = fabric_make(LinkAnswer, port, peer, 0);
      4: flit = fabric_make(LinkNotice, (port + 1) % FabricClusters, peer, 0);
      5: flit = fabric_make(LinkNotice, port, port, 0);
      6: flit = fabric_make(LinkAck, port, peer, tag, 48'h1);
      7: begin
        flit = fabric_make(LinkHeader, port, peer, 0, fabric_header_body(good));
        flit.body[47:45] = 3'd7;
      end
      8: flit = fabric_make(LinkAck, port, peer, 12);
      default: begin
        int free;
        if (!peer_fence_free(peer, port, free) || !peer_synced[peer][port]) return;
        push(peer, port, fabric_make(LinkHeader, port, peer, free, fabric_header_body(good)));
        if (which == 9)
          push(peer, port, fabric_make(LinkHeader, port, peer, (free + 1) % FabricTags,
                                       fabric_header_body(good)));
        else
          push(peer, port, fabric_make(LinkAddress, port, peer, (free + 1) % FabricTags,
                                       fabric_address_body(good)));
        push(peer, port, fabric_make(LinkAddress, port, peer, free, fabric_address_body(good)));
        return;
      end
    endcase
    push(peer, port, flit);
  endfunction

  function void peer_take(int peer, int port, link_flit_t flit);
    // a restarted peer discards everything from a port until it answers
    if (!peer_synced[peer][port] && flit.kind != LinkAnswer && flit.kind != LinkNotice) begin
      discarded++;
      return;
    end
    case (flit.kind)
      LinkNotice: begin
        peer_notices[peer][port]++;
        peer_partial[peer][port] = 0;
        peer_owed[peer][port].delete();
        push(peer, port, fabric_make(LinkAnswer, port, peer, 0));
        handshake(port, peer);
        // every fence the port has not acknowledged goes again
        for (int t = 0; t < FabricTags; t++) peer_fences[peer][port][t].sent = 0;
        peer_send_unsent(peer, port);
      end
      LinkAnswer: begin
        peer_synced[peer][port] = 1;
        peer_send_unsent(peer, port);
      end
      LinkHeader: begin
        peer_partial[peer][port] = 1;
        peer_header[peer][port]  = flit;
      end
      LinkAddress: begin
        fabric_seen_t item;
        owed_ack_t    owed;
        if (!peer_partial[peer][port]) return;
        peer_partial[peer][port] = 0;
        item.source = port;
        item.peer   = peer;
        item.tag    = flit.tag;
        item.scope  = fabric_scope(peer_header[peer][port], flit);
        item.cycle  = cycle;
        seen.push_back(item);
        if (deaf[peer] || $urandom_range(99) < lost_ack_pct) return;
        owed.tag = flit.tag;
        owed.due = cycle + ($urandom_range(99) < late_ack_pct ? $urandom_range(800, 300) :
                            $urandom_range(ack_max, ack_min));
        peer_owed[peer][port].push_back(owed);
      end
      LinkAck: begin
        peer_fence_t f = peer_fences[peer][port][flit.tag];
        if (!f.valid || !f.sent) begin
          fail($sformatf("fabric: cluster %0d acknowledged tag %0d of peer %0d, which it never sent",
                         port, flit.tag, peer));
          return;
        end
        ack_latency[int'(cycle - f.sent_cycle)]++;
        peer_acked++;
        peer_fences[peer][port][flit.tag].valid = 0;
        if (envs[port] != null) envs[port].fences.push_back(fabric_record(f.scope, f.accept_version));
      end
      default: ;
    endcase
  endfunction

  function bit peer_waiting_own(int peer, int port);
    if (!peer_waits) return 0;
    for (int t = 0; t < FabricTags; t++) if (peer_fences[peer][port][t].valid) return 1;
    return 0;
  endfunction

  function void stream_step();
    int peers [$];
    int peer;
    if (stream_gap == 0 || cycle < stream_next || stream_scopes.size() == 0) return;
    foreach (present[p]) if (is_peer[p]) peers.push_back(p);
    if (peers.size() == 0) return;
    peer = peers[(stream_sent + stream_full) % peers.size()];
    if (!peer_fence(peer, stream_port, stream_scopes[stream_sent % stream_scopes.size()])) begin
      stream_full++;
      return;
    end
    stream_sent++;
    stream_next = cycle + stream_gap;
  endfunction

  // Once per cycle: peers take what reached them and send what is due
  function void step();
    stream_step();
    foreach (present[p]) begin
      if (!is_peer[p]) continue;
      foreach (present[d]) begin
        if (!is_port[d]) continue;
        while (link[d][p].size() > 0 && link[d][p][0].due <= cycle && $urandom_range(3) != 0)
          peer_take(p, d, link[d][p].pop_front().flit);
        while (peer_owed[p][d].size() > 0 && peer_owed[p][d][0].due <= cycle &&
               !peer_waiting_own(p, d)) begin
          owed_ack_t owed = peer_owed[p][d].pop_front();
          push(p, d, fabric_make(LinkAck, d, p, owed.tag));
          if (mon_pending[d][p][owed.tag] > 0) mon_pending[d][p][owed.tag]--;
          acks_sent++;
        end
      end
    end
  endfunction

  function void print_report();
    string line = "";
    foreach (ack_latency[l]) line = {line, $sformatf(" %0d:%0d", l, ack_latency[l])};
    $display("  fabric: %0d flits, peer fences %0d sent %0d acknowledged, %0d broadcasts reached peers, %0d acknowledged by peers, %0d malformed, %0d discarded, %0d lost in a reset",
             flits, peer_sent, peer_acked, seen.size(), acks_sent, malformed_sent, discarded, lost);
    $display("  peer fence acknowledgment latency:%s", line);
    line = "";
    foreach (request_latency[l]) line = {line, $sformatf(" %0d:%0d", l, request_latency[l])};
    $display("  design-sent request to acknowledgment latency:%s", line);
  endfunction
endclass
