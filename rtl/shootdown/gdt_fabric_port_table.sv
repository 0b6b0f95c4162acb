// Table of outstanding broadcasts. A local scope takes a free entry, which
// then holds a state per peer: due, sent, or done once the peer has
// acknowledged it or left the mask. A notice from a peer sends its requests
// again, and the entry frees when every peer is done.
module gdt_fabric_port_table
  import gdt_pkg::*;
#(
  parameter gdt_cfg_t    Cfg          = ReleaseCfg,
  parameter int unsigned TableEntries = 8
) (
  input logic clk_i,
  input logic rst_ni,
  input logic broadcast_i,

  // scopes passing the fabric leaf
  input logic     scope_valid_i,
  input leaf_id_t scope_leaf_i,
  input scope_t   scope_i,

  // peers
  input logic [NumClusters-1:0] present_i,
  input logic [NumClusters-1:0] joined_i,

  // received notice or acknowledgment
  input logic                      rx_notice_i,
  input logic                      rx_ack_i,
  input logic [ClusterIdWidth-1:0] rx_source_i,
  input logic [      TagWidth-1:0] rx_tag_i,

  // header sent for one entry and peer
  input logic                    send_header_i,
  input logic [TableEntries-1:0] request_entry_pick_i,
  input logic [ NumClusters-1:0] request_peer_pick_i,

  // entries
  output logic   [TableEntries-1:0][NumClusters-1:0] to_send_o,
  output logic   [TableEntries-1:0][NumClusters-1:0] sent_o,
  output scope_t [TableEntries-1:0]                  entry_scope_o,

  // shootdown engine and status
  output logic                    bcast_room_o,
  output logic [Cfg.NumCores-1:0] bcast_pending_o,
  output logic [      TagWidth:0] outstanding_o
);

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned EntryWidth = $clog2(TableEntries);

  typedef logic [ClusterIdWidth-1:0] cluster_t;
  typedef logic [EntryWidth-1:0] entry_idx_t;

  typedef enum logic [1:0] {
    PeerDone   = 2'd0,
    PeerToSend = 2'd1,
    PeerSent   = 2'd2
  } peer_state_e;

  logic        [TableEntries-1:0]                  entry_valid_q;
  scope_t      [TableEntries-1:0]                  entry_scope_q;
  core_id_t    [TableEntries-1:0]                  entry_core_q;
  peer_state_e [TableEntries-1:0][NumClusters-1:0] entry_state_q;

  logic                                            local_scope;
  logic                                            alloc;
  entry_idx_t                                      alloc_idx;
  logic                                            alloc_any;
  logic        [    EntryWidth:0]                  free_count;

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  assign local_scope = scope_valid_i && (int'(scope_leaf_i) < NumCores);
  assign alloc       = local_scope && broadcast_i && (present_i != '0) && alloc_any;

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

  // ---------------------------------------------------------------------------
  // Peer states
  // ---------------------------------------------------------------------------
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
          if (rx_notice_i && (rx_source_i == cluster_t'(p)) && (state_n[p] == PeerSent)) begin
            state_n[p] = PeerToSend;
          end
          if (rx_ack_i && (rx_source_i == cluster_t'(p)) && (rx_tag_i == TagWidth'(e))) begin
            state_n[p] = PeerDone;
          end
          if (!present_i[p]) state_n[p] = PeerDone;
        end
        if (!entry_valid_q[e]) state_n = '0;

        // A header only moves a present peer from due to sent, so the entry
        // is kept or freed before it, and the transmit pick stays off the
        // valid bits.
        waiting = state_n != '0;
        for (int unsigned p = 0; p < NumClusters; p++) begin
          if (send_header_i && request_entry_pick_i[e] && request_peer_pick_i[p]) begin
            state_n[p] = PeerSent;
          end
        end

        if (alloc && (alloc_idx == entry_idx_t'(e))) begin
          for (int unsigned p = 0; p < NumClusters; p++) begin
            state_n[p] = present_i[p] ? PeerToSend : PeerDone;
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
      entry_scope_q[alloc_idx] <= scope_i;
      entry_core_q[alloc_idx]  <= core_id_t'(scope_leaf_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int e = 0; e < TableEntries; e++) begin
      for (int p = 0; p < NumClusters; p++) begin
        to_send_o[e][p] = entry_valid_q[e] && (entry_state_q[e][p] == PeerToSend);
        sent_o[e][p]    = entry_valid_q[e] && (entry_state_q[e][p] == PeerSent);
      end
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

  assign entry_scope_o = entry_scope_q;
  assign outstanding_o = (TagWidth + 1)'($countones(entry_valid_q));

`ifndef SYNTHESIS
  `include "gdt_reset_seen.svh"

  // Allocation
  a_room_on_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
    local_scope && broadcast_i && (present_i != '0) |-> alloc_any);
  // a table entry waits only for present clusters, so its count of owed
  // acknowledgments never exceeds them
  for (genvar e = 0; e < TableEntries; e++) begin : g_entry_check
    for (genvar p = 0; p < NumClusters; p++) begin : g_peer
      a_state_known :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        entry_state_q[e][p] inside {PeerDone, PeerToSend, PeerSent});
      a_wait_present :
      assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
        entry_valid_q[e] && entry_state_q[e][p] != PeerDone |-> joined_i[p]);
    end
  end
`endif

endmodule
