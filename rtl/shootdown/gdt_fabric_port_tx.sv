// Transmit side of the fabric port. Each cycle the output register is free,
// it frames one flit: the address flit of the header sent just before, else a
// reset notice, an answer to a notice, an owed acknowledgment or the header of
// a broadcast, in that order.
module gdt_fabric_port_tx
  import gdt_pkg::*;
#(
  parameter int unsigned TableEntries = 8
) (
  input logic clk_i,
  input logic rst_ni,

  // fabric
  output logic                   tx_valid_o,
  input  logic                   tx_ready_i,
  output logic [FabricWidth-1:0] tx_data_o,

  // this cluster and the handshake with each peer
  input logic [ClusterIdWidth-1:0] cluster_id_i,
  input logic [   NumClusters-1:0] present_i,
  input logic [   NumClusters-1:0] notice_due_i,
  input logic [   NumClusters-1:0] answer_due_i,
  input logic [   NumClusters-1:0] talk_ok_i,
  input logic                      notice_hold_i,

  // owed acknowledgment picked by the remote side
  input logic                      ack_any_i,
  input logic [ClusterIdWidth-1:0] ack_peer_i,
  input logic [      TagWidth-1:0] ack_tag_i,

  // broadcast table
  input logic   [TableEntries-1:0][NumClusters-1:0] to_send_i,
  input scope_t [TableEntries-1:0]                  entry_scope_i,

  // what was sent
  output logic                    send_notice_o,
  output logic [ NumClusters-1:0] notice_pick_o,
  output logic                    send_answer_o,
  output logic [ NumClusters-1:0] answer_pick_o,
  output logic                    send_ack_o,
  output logic                    send_header_o,
  output logic [TableEntries-1:0] request_entry_pick_o,
  output logic [ NumClusters-1:0] request_peer_pick_o
);

  localparam int unsigned EntryWidth = $clog2(TableEntries);

  typedef logic [NumClusters-1:0] peer_mask_t;
  typedef logic [ClusterIdWidth-1:0] cluster_t;
  typedef logic [EntryWidth-1:0] entry_idx_t;

  logic                    tx_valid_q;
  fabric_flit_t            tx_flit_q;
  fabric_flit_t            tx_next;
  logic                    tx_load;
  logic                    sending_q;
  entry_idx_t              sending_entry_q;
  cluster_t                sending_peer_q;

  logic                    notice_any;
  peer_mask_t              notice_pick;
  cluster_t                notice_peer;
  logic                    answer_any;
  peer_mask_t              answer_pick;
  cluster_t                answer_peer;
  logic                    request_any;
  logic [TableEntries-1:0] request_entry_pick;
  peer_mask_t              request_peer_pick;
  entry_idx_t              request_entry;
  cluster_t                request_peer;

  logic                    send_notice;
  logic                    send_answer;
  logic                    send_ack;
  logic                    send_header;
  logic                    send_address;

  assign tx_load = !tx_valid_q || tx_ready_i;

  // ---------------------------------------------------------------------------
  // Picks
  // ---------------------------------------------------------------------------
  // Each pick takes the lowest cluster, and requests the lowest entry first
  always_comb begin
    peer_mask_t notice_peers;
    peer_mask_t answer_peers;
    notice_peers = notice_due_i & present_i;
    answer_peers = answer_due_i & ~notice_due_i;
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

  // The peers a request header may go to come registered from the handshake
  // (talk_ok_i), because the header pick is the longest path of the port and
  // the present mask fans out widely.
  always_comb begin
    peer_mask_t [TableEntries-1:0] to_send;
    logic       [TableEntries-1:0] entry_wants;
    peer_mask_t                    entry_peers;
    for (int e = 0; e < TableEntries; e++) begin
      to_send[e]     = to_send_i[e] & talk_ok_i;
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

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  // A request header is followed by its address flit at once
  assign send_address = tx_load && sending_q;
  assign send_notice  = tx_load && !sending_q && notice_any;
  assign send_answer  = tx_load && !sending_q && !notice_any && answer_any;
  assign send_ack     = tx_load && !sending_q && !notice_any && !answer_any && ack_any_i &&
                        !notice_hold_i;
  assign send_header  = tx_load && !sending_q && !notice_any && !answer_any && !ack_any_i &&
                        request_any && !notice_hold_i;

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
    head.scope_kind = entry_scope_i[request_entry].kind;
    head.virt       = entry_scope_i[request_entry].virt;
    head.vmid       = entry_scope_i[request_entry].vmid;
    head.asid       = entry_scope_i[request_entry].asid;
    addr            = '0;
    addr.vpn        = entry_scope_i[sending_entry_q].vpn;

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
    end else if (ack_any_i) begin
      tx_next.kind        = FabAck;
      tx_next.destination = ack_peer_i;
      tx_next.tag         = ack_tag_i;
    end else begin
      tx_next.kind        = FabHeader;
      tx_next.destination = request_peer;
      tx_next.tag         = TagWidth'(request_entry);
      tx_next.body        = head;
    end
  end

  assign tx_valid_o           = tx_valid_q;
  assign tx_data_o            = tx_flit_q;
  assign send_notice_o        = send_notice;
  assign notice_pick_o        = notice_pick;
  assign send_answer_o        = send_answer;
  assign answer_pick_o        = answer_pick;
  assign send_ack_o           = send_ack;
  assign send_header_o        = send_header;
  assign request_entry_pick_o = request_entry_pick;
  assign request_peer_pick_o  = request_peer_pick;

`ifndef SYNTHESIS
  `include "gdt_reset_seen.svh"

  // Handshake and reset
  a_tx_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
    tx_valid_o && !tx_ready_i |=> tx_valid_o && $stable(
    tx_data_o
  ));
  a_header_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
    send_header |-> to_send_i[request_entry][request_peer] && present_i[request_peer]);
  a_tx_reset_quiet :
  assert property (@(posedge clk_i) reset_seen && !rst_ni |-> !tx_valid_o);
`endif

endmodule
