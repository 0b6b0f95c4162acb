// Fabric port and fabric leaf of the invalidation tree. With broadcast on, a
// local scope that passes this leaf takes an entry of the broadcast table and
// is sent to every present cluster as a header and an address flit, and the
// entry frees once each of them has acknowledged it. A remote request waits
// in a small queue until the engine's one credit lets it up the tree as a
// frame, and its acknowledgment leaves once the engine's answer frame comes
// back down. Reset notices keep a cluster that was reset from counting, or
// being counted by, anything from before its reset. Receive decode, transmit
// framing and the broadcast table are parts of their own below this level.
// The whole port runs on a port reset that starts at a clock edge, because
// the fabric and the peers keep running through a reset of this cluster.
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

  localparam int unsigned FabricLeaf = leaf_fabric(Cfg);
  localparam int unsigned RingWidth = $clog2(RemoteDepth);

  typedef logic [NumClusters-1:0] peer_mask_t;
  typedef logic [ClusterIdWidth-1:0] cluster_t;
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

  // Signals between the parts
  cluster_t                                    rx_source;
  logic     [    TagWidth-1:0]                 rx_tag;
  logic                                        rx_address;
  logic                                        rx_ack;
  logic                                        rx_notice;
  logic                                        rx_answer;
  scope_t                                      rx_request;
  logic                                        notice_hold;
  logic                                        ring_full;
  logic                                        ring_room;
  logic                                        send_notice;
  peer_mask_t                                  notice_pick;
  logic                                        send_answer;
  peer_mask_t                                  answer_pick;
  logic                                        send_ack;
  logic                                        send_header;
  logic     [TableEntries-1:0]                 request_entry_pick;
  peer_mask_t                                  request_peer_pick;
  logic     [TableEntries-1:0][NumClusters-1:0] to_send;
  logic     [TableEntries-1:0][NumClusters-1:0] sent;
  scope_t   [TableEntries-1:0]                 entry_scope;
  peer_mask_t                                  talk_ok_q;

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
  assign ring_push   = rx_address;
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
          if (rx_notice && (rx_source == cluster_t'(p))) owed_n = 1'b0;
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
      if (rx_notice) begin
        for (int unsigned i = 0; i < RemoteDepth; i++) begin
          if (ring_source_q[i] == rx_source) want_n[i] = 1'b0;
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
      ring_scope_q[ring_tail]  <= rx_request;
      ring_source_q[ring_tail] <= rx_source;
      ring_tag_q[ring_tail]    <= rx_tag;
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
      if (rx_notice) answer_n[rx_source] = 1'b1;
      if (rx_answer) synced_n[rx_source] = 1'b1;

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
  // Receive, transmit and broadcast table
  // ---------------------------------------------------------------------------
  gdt_fabric_port_rx #(
    .TableEntries(TableEntries)
  ) u_rx (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rx_valid_i     (rx_valid_i),
    .rx_ready_o     (rx_ready_o),
    .rx_data_i      (rx_data_i),
    .cluster_i      (cluster_q),
    .present_i      (present),
    .synced_i       (synced_q),
    .notice_due_i   (notice_due_q),
    .sent_i         (sent),
    .ring_room_i    (ring_room),
    .source_o       (rx_source),
    .tag_o          (rx_tag),
    .address_o      (rx_address),
    .ack_o          (rx_ack),
    .notice_o       (rx_notice),
    .answer_o       (rx_answer),
    .request_o      (rx_request),
    .notice_hold_o  (notice_hold),
    .err_malformed_o(err_malformed_o)
  );

  gdt_fabric_port_table #(
    .Cfg         (Cfg),
    .TableEntries(TableEntries)
  ) u_table (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .broadcast_i         (ctrl_i.broadcast),
    .scope_valid_i       (scope_in),
    .scope_leaf_i        (inv_flit_i.leaf),
    .scope_i             (inv_flit_i.scope),
    .present_i           (present),
    .joined_i            (joined_q),
    .rx_notice_i         (rx_notice),
    .rx_ack_i            (rx_ack),
    .rx_source_i         (rx_source),
    .rx_tag_i            (rx_tag),
    .send_header_i       (send_header),
    .request_entry_pick_i(request_entry_pick),
    .request_peer_pick_i (request_peer_pick),
    .to_send_o           (to_send),
    .sent_o              (sent),
    .entry_scope_o       (entry_scope),
    .bcast_room_o        (bcast_room_o),
    .bcast_pending_o     (bcast_pending_o),
    .outstanding_o       (outstanding_o)
  );

  gdt_fabric_port_tx #(
    .TableEntries(TableEntries)
  ) u_tx (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .tx_valid_o          (tx_valid_o),
    .tx_ready_i          (tx_ready_i),
    .tx_data_o           (tx_data_o),
    .cluster_id_i        (cluster_id_i),
    .present_i           (present),
    .notice_due_i        (notice_due_q),
    .answer_due_i        (answer_due_q),
    .talk_ok_i           (talk_ok_q),
    .notice_hold_i       (notice_hold),
    .ack_any_i           (ack_any),
    .ack_peer_i          (ack_peer),
    .ack_tag_i           (ack_tag),
    .to_send_i           (to_send),
    .entry_scope_i       (entry_scope),
    .send_notice_o       (send_notice),
    .notice_pick_o       (notice_pick),
    .send_answer_o       (send_answer),
    .answer_pick_o       (answer_pick),
    .send_ack_o          (send_ack),
    .send_header_o       (send_header),
    .request_entry_pick_o(request_entry_pick),
    .request_peer_pick_o (request_peer_pick)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign synced_o = synced_q;

`ifndef SYNTHESIS
  `include "gdt_reset_seen.svh"

  logic checks_on;

  assign checks_on = rst_ni && reset_seen;

  a_one_group :
  assert property (@(posedge clk_i) disable iff (!checks_on) group_end |-> !ack_pending_q);
  a_frame_to_us :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    inv_valid_i && inv_flit_i.kind == FlitFrame |-> int'(inv_flit_i.leaf) == FabricLeaf);
  a_answer_with_credit :
  assert property (@(posedge clk_i) disable iff (!checks_on) answer_in |-> !credit_q);
  a_up_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(
    ack_flit_o
  ));
  a_ring_bounds :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    ring_count_q <= ring_count_t'(RemoteDepth) && ring_applied_q <= ring_count_q);
  a_ring_push_room :
  assert property (@(posedge clk_i) disable iff (!checks_on) ring_push |-> !ring_full);
  a_owed_once :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    head_applied && ring_want_q[ring_head_q] |->
      !owed_q[ring_source_q[ring_head_q]][ring_tag_q[ring_head_q]]);
  a_applied_one :
  assert property (@(posedge clk_i) disable iff (!checks_on) ring_applied_q <= 1);
  a_credit_in_use :
  assert property (@(posedge clk_i) disable iff (!checks_on) !credit_q |-> ring_queued);
  a_talk_ok_current :
  assert property (@(posedge clk_i) disable iff (!checks_on)
    talk_ok_q == (synced_q & present & ~notice_due_q & ~answer_due_q));
  a_synced_present :
  assert property (@(posedge clk_i) disable iff (!checks_on) (synced_q & ~joined_q) == '0);
  a_reset_quiet :
  assert property (@(posedge clk_i) reset_seen && !rst_ni |-> !ack_valid_o);
`endif

endmodule
