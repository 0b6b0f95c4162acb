// Fabric port and fabric leaf of the invalidation tree. With broadcast on, a
// local scope that passes this leaf takes an entry of the broadcast table and
// is sent to every present cluster as a header and an address flit, and the
// entry frees once each of them has acknowledged it. A remote request waits
// in a small queue until the engine's one credit lets it up the tree as a
// frame, and its acknowledgment leaves once the engine's answer frame comes
// back down. Reset notices keep a cluster that was reset from counting, or
// being counted by, anything from before its reset. Received flits are
// registered at the pins and decoded in the next cycle.
module gdt_fabric_port
  import gdt_pkg::*;
#(
  parameter gdt_cfg_t    Cfg          = ReleaseCfg,
  parameter int unsigned TableEntries = 8,
  parameter int unsigned RemoteDepth  = 4
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic  [ClusterIdWidth-1:0] cluster_id_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the broadcast bit and the cluster mask are read here.
  input ctrl_t                      ctrl_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // tree leaf: scopes and answer frames down, acks and remote requests up
  input  logic      inv_valid_i,
  input  inv_flit_t inv_flit_i,
  output logic      ack_valid_o,
  input  logic      ack_ready_i,
  output inv_flit_t ack_flit_o,

  // shootdown engine
  output logic                    bcast_room_o,
  output logic [Cfg.NumCores-1:0] bcast_pending_o,

  // fabric
  output logic                   tx_valid_o,
  input  logic                   tx_ready_i,
  output logic [FabricWidth-1:0] tx_data_o,
  input  logic                   rx_valid_i,
  output logic                   rx_ready_o,
  input  logic [FabricWidth-1:0] rx_data_i,

  // status
  output logic [NumClusters-1:0] synced_o,
  output logic [     TagWidth:0] outstanding_o,
  output logic                   err_malformed_o
);

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned FabricLeaf = leaf_fabric(Cfg);
  localparam int unsigned EntryWidth = $clog2(TableEntries);
  localparam int unsigned RingWidth = $clog2(RemoteDepth);

  typedef logic [NumClusters-1:0] peer_mask_t;
  typedef logic [ClusterIdWidth-1:0] cluster_t;
  typedef logic [EntryWidth-1:0] entry_idx_t;
  typedef logic [RingWidth-1:0] ring_idx_t;
  typedef logic [RingWidth:0] ring_count_t;

  // ---------------------------------------------------------------------------
  // Leaf epoch and group acknowledgment
  // ---------------------------------------------------------------------------
  logic   ack_pending_q;
  epoch_t epoch_q;
  logic   scope_in;
  logic   group_end;
  logic   answer_in;
  logic   up_ack;
  logic   up_frame;

  assign scope_in  = inv_valid_i && (inv_flit_i.kind == FlitScope);
  assign group_end = scope_in && inv_flit_i.last;
  assign answer_in = inv_valid_i && (inv_flit_i.kind == FlitFrame);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_pending_q <= 1'b0;
      epoch_q       <= '0;
    end else begin
      if (scope_in) epoch_q <= inv_flit_i.epoch;
      if (group_end) ack_pending_q <= 1'b1;
      else if (up_ack) ack_pending_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Present peers
  // ---------------------------------------------------------------------------
  // A cluster joins when its mask bit is set: a notice is sent to it, and
  // nothing from it counts until it has answered. Clearing the bit forgets
  // it, and the table stops waiting for it.
  //
  // The mask and the cluster number are registered before use, because
  // both fan out to every table and the cluster number arrives as a strap
  // at the pins. A mask write therefore takes effect one cycle later. The
  // copies load through reset as well, so they are right in the first cycle
  // after it.
  cluster_t   cluster_q;
  peer_mask_t self_bit;
  peer_mask_t present_d;
  peer_mask_t present;
  peer_mask_t present_q;
  peer_mask_t joined_q;
  peer_mask_t synced_q;
  peer_mask_t notice_due_q;
  peer_mask_t answer_due_q;

  assign self_bit = peer_mask_t'(1) << cluster_id_i;

  assign present_d = ctrl_i.cluster_mask & ~self_bit;

  always_ff @(posedge clk_i) begin
    cluster_q <= cluster_id_i;
    present_q <= present_d;
  end

  assign present = present_q;

  // ---------------------------------------------------------------------------
  // Receive decode
  // ---------------------------------------------------------------------------
  fabric_flit_t    rx_pin_flit;
  logic            rx_take;
  logic            rx_valid_q;
  fabric_flit_t    rx_flit_q;
  fabric_header_t  rx_head;
  fabric_address_t rx_addr;
  cluster_t        rx_src;
  logic         rx_known;
  logic         rx_synced;
  logic         rx_malformed;
  logic         rx_header;
  logic         rx_address;
  logic         rx_ack;
  logic         rx_notice;
  logic         rx_answer;
  logic         ring_full;
  logic         ring_room;
  logic         notice_hold;
  logic         send_notice;
  logic         send_answer;
  logic         send_ack;
  logic         send_header;
  logic         send_address;

  // Per-peer partial requests (a header waiting for its address flit)
  peer_mask_t                        partial_q;
  logic [NumClusters-1:0][TagWidth-1:0] partial_tag_q;
  scope_t [NumClusters-1:0]          partial_scope_q;

  // Broadcast table
  typedef enum logic [1:0] {
    PeerDone   = 2'd0,
    PeerToSend = 2'd1,
    PeerSent   = 2'd2
  } peer_state_e;

  logic        [TableEntries-1:0]                       entry_valid_q;
  scope_t      [TableEntries-1:0]                       entry_scope_q;
  core_id_t    [TableEntries-1:0]                       entry_core_q;
  peer_state_e [TableEntries-1:0][NumClusters-1:0]      entry_state_q;

  // Input register. Every flit it holds is decoded and applied in the next
  // cycle, so it never stalls.
  assign rx_pin_flit = fabric_flit_t'(rx_data_i);
  assign rx_take     = rx_valid_i && rx_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rx_valid_q <= 1'b0;
    else rx_valid_q <= rx_take;
  end

  always_ff @(posedge clk_i) begin
    if (rx_take) rx_flit_q <= rx_pin_flit;
  end

  assign rx_head = fabric_header_t'(rx_flit_q.body);
  assign rx_addr = fabric_address_t'(rx_flit_q.body);
  assign rx_src  = rx_flit_q.source;

  // Well-formed flits are addressed to this cluster by another one, and
  // carry zeros wherever their kind has no field.
  always_comb begin
    rx_known = 1'b1;
    case (rx_flit_q.kind)
      FabHeader:  rx_known = (rx_head.pad == '0) &&
                             (rx_head.scope_kind inside
                              {ScopeAll, ScopeAsid, ScopeAddr, ScopeAddrAsid, ScopeVmid,
                               ScopeVmidAddr, ScopeGpa});
      FabAddress: rx_known = rx_addr.pad == '0;
      FabAck, FabNotice, FabAnswer: rx_known = rx_flit_q.body == '0;
      default:    rx_known = 1'b0;
    endcase
    if (rx_flit_q.destination != cluster_q) rx_known = 1'b0;
    if (rx_flit_q.source == cluster_q) rx_known = 1'b0;
    if ((rx_flit_q.kind != FabHeader) && (rx_flit_q.kind != FabAck) &&
        (rx_flit_q.kind != FabAddress) && (rx_flit_q.tag != '0))
      rx_known = 1'b0;
    if (int'(rx_flit_q.tag) >= TableEntries && rx_flit_q.kind == FabAck) rx_known = 1'b0;
  end

  assign rx_synced = synced_q[rx_src] && present[rx_src];

  // Everything from a cluster that is not present, or that has not answered
  // our notice, is discarded without an error, because a cluster that was
  // reset may still have older traffic on its way.
  always_comb begin
    rx_header    = 1'b0;
    rx_address   = 1'b0;
    rx_ack       = 1'b0;
    rx_notice    = 1'b0;
    rx_answer    = 1'b0;
    rx_malformed = 1'b0;
    if (rx_valid_q) begin
      if (!rx_known) begin
        rx_malformed = 1'b1;
      end else if (rx_flit_q.kind == FabNotice) begin
        rx_notice = 1'b1;
      end else if (present[rx_src]) begin
        case (rx_flit_q.kind)
          FabAnswer: begin
            if (synced_q[rx_src] || notice_due_q[rx_src]) rx_malformed = 1'b1;
            else rx_answer = 1'b1;
          end
          FabHeader: begin
            if (rx_synced) begin
              if (partial_q[rx_src]) rx_malformed = 1'b1;
              else rx_header = 1'b1;
            end
          end
          FabAddress: begin
            if (rx_synced) begin
              if (!partial_q[rx_src] || (partial_tag_q[rx_src] != rx_flit_q.tag)) begin
                rx_malformed = 1'b1;
              end else begin
                rx_address = 1'b1;
              end
            end
          end
          FabAck: begin
            if (rx_synced) begin
              if (!entry_valid_q[entry_idx_t'(rx_flit_q.tag)] ||
                  (entry_state_q[entry_idx_t'(rx_flit_q.tag)][rx_src] != PeerSent)) begin
                rx_malformed = 1'b1;
              end else begin
                rx_ack = 1'b1;
              end
            end
          end
          default: rx_malformed = 1'b1;
        endcase
      end
    end
  end

  // An address flit waits while the remote queue is full. Every other flit
  // is taken at once. The request held in the input register already counts
  // toward the queue, so the ring never overflows when it is pushed.
  assign rx_ready_o = rst_ni && !((rx_pin_flit.kind == FabAddress) && !ring_room);

  // A notice at the pins or in the input register holds back every
  // acknowledgment and request for two cycles. Whatever left now would reach
  // its sender ahead of our answer and be discarded there. Holding all of
  // them keeps the decode of the source off the transmit path.
  assign notice_hold = (rx_valid_i && (rx_pin_flit.kind == FabNotice)) ||
                       (rx_valid_q && (rx_flit_q.kind == FabNotice));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumClusters; p++) begin
        if (!present[p]) partial_q[p] <= 1'b0;
      end
      if (rx_valid_q && rx_header) partial_q[rx_src] <= 1'b1;
      if (rx_valid_q && (rx_address || rx_notice || (rx_malformed && rx_known))) begin
        partial_q[rx_src] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_valid_q && rx_header) begin
      partial_tag_q[rx_src]        <= rx_flit_q.tag;
      partial_scope_q[rx_src]      <= '0;
      partial_scope_q[rx_src].kind <= scope_kind_e'(rx_head.scope_kind);
      partial_scope_q[rx_src].virt <= rx_head.virt;
      partial_scope_q[rx_src].vmid <= rx_head.vmid;
      partial_scope_q[rx_src].asid <= rx_head.asid;
    end
  end

  // ---------------------------------------------------------------------------
  // Remote requests
  // ---------------------------------------------------------------------------
  // A ring in arrival order. The entry at issue goes to the engine when the
  // credit is here, and leaves the ring once the engine has applied it. A
  // notice from its source cancels its acknowledgment but not the
  // invalidation.
  scope_t    [RemoteDepth-1:0] ring_scope_q;
  cluster_t  [RemoteDepth-1:0] ring_source_q;
  logic      [RemoteDepth-1:0][TagWidth-1:0] ring_tag_q;
  logic      [RemoteDepth-1:0] ring_want_q;
  ring_idx_t                   ring_head_q;
  ring_idx_t                   ring_issue_q;
  ring_count_t                 ring_count_q;
  ring_count_t                 ring_applied_q;
  logic                        credit_q;

  ring_idx_t ring_tail;
  logic      ring_push;
  logic      ring_pop;
  logic      ring_queued;

  function automatic ring_idx_t ring_wrap(int unsigned position);
    return ring_idx_t'(position % RemoteDepth);
  endfunction

  assign ring_tail   = ring_wrap(int'(ring_head_q) + int'(ring_count_q));
  assign ring_full   = ring_count_q == ring_count_t'(RemoteDepth);
  assign ring_room   = !ring_full &&
                       !(rx_address && (ring_count_q == ring_count_t'(RemoteDepth - 1)));
  assign ring_push   = rx_valid_q && rx_address;
  assign ring_queued = (ring_count_q != ring_applied_q);

  // Owed acknowledgments are flags per cluster and tag, so an applied
  // request leaves the ring at once and never waits for the transmit side.
  logic [NumClusters-1:0][(1 << TagWidth)-1:0] owed_q;
  logic                                        ack_any;
  peer_mask_t                                  ack_peer_pick;
  logic [(1 << TagWidth)-1:0]                  ack_tags;
  logic [(1 << TagWidth)-1:0]                  ack_tag_pick;
  cluster_t                                    ack_peer;
  logic [TagWidth-1:0]                         ack_tag;
  logic                                        head_applied;

  assign head_applied = ring_applied_q != '0;

  // Lowest cluster first, then its lowest tag. The two one-hot picks keep
  // this off a priority chain across all 256 flags.
  always_comb begin
    peer_mask_t ack_peers;
    for (int p = 0; p < NumClusters; p++) begin
      ack_peers[p] = (owed_q[p] != '0) && !notice_due_q[p];
    end
    ack_any       = ack_peers != '0;
    ack_peer_pick = ack_peers & ~(ack_peers - 1'b1);

    ack_tags = '0;
    for (int p = 0; p < NumClusters; p++) begin
      if (ack_peer_pick[p]) ack_tags = ack_tags | owed_q[p];
    end
    ack_tag_pick = ack_tags & ~(ack_tags - 1'b1);

    ack_peer = '0;
    for (int p = 0; p < NumClusters; p++) begin
      if (ack_peer_pick[p]) ack_peer = ack_peer | cluster_t'(p);
    end
    ack_tag = '0;
    for (int t = 0; t < (1 << TagWidth); t++) begin
      if (ack_tag_pick[t]) ack_tag = ack_tag | TagWidth'(t);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumClusters; p++) begin
        for (int unsigned t = 0; t < (1 << TagWidth); t++) begin
          logic owed_n;
          owed_n = owed_q[p][t];
          if (send_ack && ack_peer_pick[p] && ack_tag_pick[t]) owed_n = 1'b0;
          if (head_applied && ring_want_q[ring_head_q] && (ring_source_q[ring_head_q] == cluster_t'(p)) &&
              (ring_tag_q[ring_head_q] == TagWidth'(t)))
            owed_n = 1'b1;
          if (rx_valid_q && rx_notice && (rx_src == cluster_t'(p))) owed_n = 1'b0;
          if (!present[p]) owed_n = 1'b0;
          owed_q[p][t] <= owed_n;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Up channel: the group ack first, then a remote request with the credit
  // ---------------------------------------------------------------------------
  // A frame once offered stays until it is taken, so an ack that comes up
  // meanwhile waits behind it.
  logic frame_hold_q;
  logic frame_first;

  assign frame_first = frame_hold_q || !ack_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) frame_hold_q <= 1'b0;
    else frame_hold_q <= frame_first && credit_q && ring_queued && !ack_ready_i;
  end

  always_comb begin
    ack_flit_o      = '0;
    ack_flit_o.leaf = leaf_id_t'(FabricLeaf);
    if (!frame_first) begin
      ack_flit_o.kind  = FlitAck;
      ack_flit_o.epoch = epoch_q;
    end else begin
      ack_flit_o.kind  = FlitFrame;
      ack_flit_o.scope = ring_scope_q[ring_issue_q];
    end
  end

  assign ack_valid_o = ack_pending_q || (credit_q && ring_queued);

  assign up_ack      = !frame_first && ack_ready_i;
  assign up_frame    = frame_first && credit_q && ring_queued && ack_ready_i;

  // ---------------------------------------------------------------------------
  // Transmit
  // ---------------------------------------------------------------------------
  // One output register. A request header is followed by its address flit
  // at once; otherwise notices go first, then answers, acknowledgments and
  // request headers.
  logic         tx_valid_q;
  fabric_flit_t tx_flit_q;
  fabric_flit_t tx_next;
  logic         tx_load;
  logic         sending_q;
  entry_idx_t   sending_entry_q;
  cluster_t     sending_peer_q;

  logic         notice_any;
  peer_mask_t   notice_pick;
  cluster_t     notice_peer;
  logic         answer_any;
  peer_mask_t   answer_pick;
  cluster_t     answer_peer;
  logic         request_any;
  logic [TableEntries-1:0] request_entry_pick;
  peer_mask_t   request_peer_pick;
  entry_idx_t   request_entry;
  cluster_t     request_peer;

  assign tx_load = !tx_valid_q || tx_ready_i;

  // The peers a request header may go to are registered from the next state
  // of the handshake flags, because the header pick is the longest path of
  // the port and the present mask fans out widely.
  peer_mask_t talk_ok_q;

  // Each pick takes the lowest cluster, and requests the lowest entry first
  always_comb begin
    peer_mask_t notice_peers;
    peer_mask_t answer_peers;
    notice_peers = notice_due_q & present;
    answer_peers = answer_due_q & ~notice_due_q;
    notice_any   = notice_peers != '0;
    answer_any   = answer_peers != '0;
    notice_pick  = notice_peers & ~(notice_peers - 1'b1);
    answer_pick  = answer_peers & ~(answer_peers - 1'b1);
    notice_peer  = '0;
    answer_peer  = '0;
    for (int p = 0; p < NumClusters; p++) begin
      if (notice_pick[p]) notice_peer = notice_peer | cluster_t'(p);
      if (answer_pick[p]) answer_peer = answer_peer | cluster_t'(p);
    end
  end

  always_comb begin
    peer_mask_t [TableEntries-1:0] to_send;
    logic       [TableEntries-1:0] entry_wants;
    peer_mask_t                    entry_peers;
    for (int e = 0; e < TableEntries; e++) begin
      for (int p = 0; p < NumClusters; p++) begin
        to_send[e][p] = entry_state_q[e][p] == PeerToSend;
      end
      to_send[e]     = to_send[e] & talk_ok_q & {NumClusters{entry_valid_q[e]}};
      entry_wants[e] = to_send[e] != '0;
    end
    request_any        = entry_wants != '0;
    request_entry_pick = entry_wants & ~(entry_wants - 1'b1);

    entry_peers = '0;
    for (int e = 0; e < TableEntries; e++) begin
      if (request_entry_pick[e]) entry_peers = entry_peers | to_send[e];
    end
    request_peer_pick = entry_peers & ~(entry_peers - 1'b1);

    request_entry = '0;
    for (int e = 0; e < TableEntries; e++) begin
      if (request_entry_pick[e]) request_entry = request_entry | entry_idx_t'(e);
    end
    request_peer = '0;
    for (int p = 0; p < NumClusters; p++) begin
      if (request_peer_pick[p]) request_peer = request_peer | cluster_t'(p);
    end
  end

  assign send_address = tx_load && sending_q;
  assign send_notice  = tx_load && !sending_q && notice_any;
  assign send_answer  = tx_load && !sending_q && !notice_any && answer_any;
  assign send_ack     = tx_load && !sending_q && !notice_any && !answer_any && ack_any &&
                        !notice_hold;
  assign send_header  = tx_load && !sending_q && !notice_any && !answer_any && !ack_any &&
                        request_any && !notice_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_valid_q <= 1'b0;
      sending_q  <= 1'b0;
    end else begin
      if (tx_load) begin
        tx_valid_q <= send_address || send_notice || send_answer || send_ack || send_header;
      end
      if (send_address) sending_q <= 1'b0;
      if (send_header) sending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_header) begin
      sending_entry_q <= request_entry;
      sending_peer_q  <= request_peer;
    end
    if (tx_load) tx_flit_q <= tx_next;
  end

  always_comb begin
    fabric_header_t  head;
    fabric_address_t addr;
    head            = '0;
    head.scope_kind = entry_scope_q[request_entry].kind;
    head.virt       = entry_scope_q[request_entry].virt;
    head.vmid       = entry_scope_q[request_entry].vmid;
    head.asid       = entry_scope_q[request_entry].asid;
    addr            = '0;
    addr.vpn        = entry_scope_q[sending_entry_q].vpn;

    tx_next        = '0;
    tx_next.source = cluster_id_i;
    if (sending_q) begin
      tx_next.kind        = FabAddress;
      tx_next.destination = sending_peer_q;
      tx_next.tag         = TagWidth'(sending_entry_q);
      tx_next.body        = addr;
    end else if (notice_any) begin
      tx_next.kind        = FabNotice;
      tx_next.destination = notice_peer;
    end else if (answer_any) begin
      tx_next.kind        = FabAnswer;
      tx_next.destination = answer_peer;
    end else if (ack_any) begin
      tx_next.kind        = FabAck;
      tx_next.destination = ack_peer;
      tx_next.tag         = ack_tag;
    end else begin
      tx_next.kind        = FabHeader;
      tx_next.destination = request_peer;
      tx_next.tag         = TagWidth'(request_entry);
      tx_next.body        = head;
    end
  end

  assign tx_valid_o = tx_valid_q;
  assign tx_data_o  = tx_flit_q;

  // ---------------------------------------------------------------------------
  // Remote request ring state
  // ---------------------------------------------------------------------------
  assign ring_pop = head_applied;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_head_q    <= '0;
      ring_issue_q   <= '0;
      ring_count_q   <= '0;
      ring_applied_q <= '0;
      ring_want_q    <= '0;
      credit_q       <= 1'b1;
    end else begin
      logic [RemoteDepth-1:0] want_n;
      want_n = ring_want_q;

      // a notice cancels every acknowledgment owed to its sender
      if (rx_valid_q && rx_notice) begin
        for (int unsigned i = 0; i < RemoteDepth; i++) begin
          if (ring_source_q[i] == rx_src) want_n[i] = 1'b0;
        end
      end
      for (int unsigned i = 0; i < RemoteDepth; i++) begin
        if (!present[ring_source_q[i]]) want_n[i] = 1'b0;
      end
      if (ring_push) want_n[ring_tail] = 1'b1;

      ring_want_q    <= want_n;
      ring_count_q   <= ring_count_q + ring_count_t'(ring_push) - ring_count_t'(ring_pop);
      ring_applied_q <= ring_applied_q + ring_count_t'(answer_in) - ring_count_t'(ring_pop);
      if (ring_pop) ring_head_q <= ring_wrap(int'(ring_head_q) + 1);
      if (answer_in) ring_issue_q <= ring_wrap(int'(ring_issue_q) + 1);
      if (up_frame) credit_q <= 1'b0;
      if (answer_in) credit_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ring_push) begin
      ring_scope_q[ring_tail]      <= partial_scope_q[rx_src];
      ring_scope_q[ring_tail].vpn  <= rx_addr.vpn;
      ring_source_q[ring_tail]     <= rx_src;
      ring_tag_q[ring_tail]        <= rx_flit_q.tag;
    end
  end

  // ---------------------------------------------------------------------------
  // Peer handshake state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      joined_q     <= '0;
      synced_q     <= '0;
      notice_due_q <= '0;
      answer_due_q <= '0;
      talk_ok_q    <= '0;
    end else begin
      peer_mask_t synced_n;
      peer_mask_t notice_n;
      peer_mask_t answer_n;
      synced_n = synced_q;
      notice_n = notice_due_q;
      answer_n = answer_due_q;

      if (send_notice) notice_n = notice_n & ~notice_pick;
      if (send_answer) answer_n = answer_n & ~answer_pick;
      if (rx_valid_q && rx_notice) answer_n[rx_src] = 1'b1;
      if (rx_valid_q && rx_answer) synced_n[rx_src] = 1'b1;

      notice_n = notice_n | (present & ~joined_q);
      synced_n = synced_n & present & joined_q;
      notice_n = notice_n & present;

      joined_q     <= present;
      synced_q     <= synced_n;
      notice_due_q <= notice_n;
      answer_due_q <= answer_n;
      talk_ok_q    <= synced_n & present_d & ~notice_n & ~answer_n;
    end
  end

  // ---------------------------------------------------------------------------
  // Broadcast table
  // ---------------------------------------------------------------------------
  logic       local_scope;
  logic       alloc;
  entry_idx_t alloc_idx;
  logic       alloc_any;
  logic [EntryWidth:0] free_count;

  assign local_scope = scope_in && (int'(inv_flit_i.leaf) < NumCores);
  assign alloc       = local_scope && ctrl_i.broadcast && (present != '0) && alloc_any;

  always_comb begin
    alloc_any  = 1'b0;
    alloc_idx  = '0;
    free_count = '0;
    for (int e = TableEntries - 1; e >= 0; e--) begin
      if (!entry_valid_q[e]) begin
        alloc_any = 1'b1;
        alloc_idx = entry_idx_t'(e);
      end
    end
    for (int unsigned e = 0; e < TableEntries; e++) begin
      free_count = free_count + (EntryWidth + 1)'(!entry_valid_q[e]);
    end
  end

  assign bcast_room_o = free_count >= (EntryWidth + 1)'(NumCores);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_state_q <= '0;
    end else begin
      for (int unsigned e = 0; e < TableEntries; e++) begin
        peer_state_e [NumClusters-1:0] state_n;
        logic                          waiting;
        state_n = entry_state_q[e];
        for (int unsigned p = 0; p < NumClusters; p++) begin
          // a notice means the peer lost what it held, so it gets the request again
          if (rx_valid_q && rx_notice && (rx_src == cluster_t'(p)) &&
              (state_n[p] == PeerSent)) begin
            state_n[p] = PeerToSend;
          end
          if (rx_valid_q && rx_ack && (rx_src == cluster_t'(p)) &&
              (rx_flit_q.tag == TagWidth'(e))) begin
            state_n[p] = PeerDone;
          end
          if (!present[p]) state_n[p] = PeerDone;
        end
        if (!entry_valid_q[e]) state_n = '0;

        // A header only moves a present peer from due to sent, so the entry
        // is kept or freed before it, and the transmit pick stays off the
        // valid bits.
        waiting = state_n != '0;
        for (int unsigned p = 0; p < NumClusters; p++) begin
          if (send_header && request_entry_pick[e] && request_peer_pick[p]) begin
            state_n[p] = PeerSent;
          end
        end

        if (alloc && (alloc_idx == entry_idx_t'(e))) begin
          for (int unsigned p = 0; p < NumClusters; p++) begin
            state_n[p] = present[p] ? PeerToSend : PeerDone;
          end
        end
        entry_state_q[e] <= state_n;
        entry_valid_q[e] <= (alloc && (alloc_idx == entry_idx_t'(e))) ||
                            (entry_valid_q[e] && waiting);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      entry_scope_q[alloc_idx] <= inv_flit_i.scope;
      entry_core_q[alloc_idx]  <= core_id_t'(inv_flit_i.leaf);
    end
  end

  always_comb begin
    bcast_pending_o = '0;
    for (int unsigned e = 0; e < TableEntries; e++) begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (entry_valid_q[e] && (entry_core_q[e] == core_id_t'(c))) bcast_pending_o[c] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  logic malformed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) malformed_q <= 1'b0;
    else malformed_q <= rx_valid_q && rx_malformed;
  end

  assign err_malformed_o = malformed_q;
  assign synced_o        = synced_q;
  assign outstanding_o   = (TagWidth+1)'($countones(entry_valid_q));

`ifndef SYNTHESIS
  a_one_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_end |-> !ack_pending_q);
  a_frame_to_us :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_i && inv_flit_i.kind == FlitFrame |-> int'(inv_flit_i.leaf) == FabricLeaf);
  a_answer_with_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_in |-> !credit_q);
  a_up_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(
    ack_flit_o
  ));
  a_tx_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_valid_o && !tx_ready_i |=> tx_valid_o && $stable(
    tx_data_o
  ));
  a_room_on_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    local_scope && ctrl_i.broadcast && (present != '0) |-> alloc_any);
  a_ring_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ring_count_q <= ring_count_t'(RemoteDepth) && ring_applied_q <= ring_count_q);
  a_rx_refuse_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rx_valid_i && !rx_ready_o |-> rx_pin_flit.kind == FabAddress);
  a_header_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    send_header |-> entry_valid_q[request_entry] && present[request_peer] &&
                    entry_state_q[request_entry][request_peer] == PeerToSend);
  a_ring_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_push |-> !ring_full);
  a_owed_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_applied && ring_want_q[ring_head_q] |->
      !owed_q[ring_source_q[ring_head_q]][ring_tag_q[ring_head_q]]);
  a_applied_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_applied_q <= 1);
  a_credit_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !credit_q |-> ring_queued);
  a_talk_ok_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    talk_ok_q == (synced_q & present & ~notice_due_q & ~answer_due_q));
  a_synced_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (synced_q & ~joined_q) == '0);
  // a table entry waits only for present clusters, so its count of owed
  // acknowledgments never exceeds them
  for (genvar e = 0; e < TableEntries; e++) begin : g_entry_check
    for (genvar p = 0; p < NumClusters; p++) begin : g_peer
      a_state_known :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_state_q[e][p] inside {PeerDone, PeerToSend, PeerSent});
      a_wait_present :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid_q[e] && entry_state_q[e][p] != PeerDone |-> joined_q[p]);
    end
  end
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !ack_valid_o && !tx_valid_o && !rx_ready_o);
`endif

endmodule
