// Receive side of the fabric port. Flits are registered at the pins and
// decoded in the next cycle into one event each, or an error when the flit is
// malformed or breaks the handshake. A request header waits per source
// cluster for its address flit, which only then becomes a remote request.
module gdt_fabric_port_rx
  import gdt_pkg::*;
#(
  parameter int unsigned TableEntries = 8
) (
  input logic clk_i,
  input logic rst_ni,

  // fabric
  input  logic                   rx_valid_i,
  output logic                   rx_ready_o,
  input  logic [FabricWidth-1:0] rx_data_i,

  // registered cluster number, peer state and room for a remote request
  input logic [ClusterIdWidth-1:0]                  cluster_i,
  input logic [   NumClusters-1:0]                  present_i,
  input logic [   NumClusters-1:0]                  synced_i,
  input logic [   NumClusters-1:0]                  notice_due_i,
  input logic [  TableEntries-1:0][NumClusters-1:0] sent_i,
  input logic                                       ring_room_i,

  // decoded flit of this cycle
  output logic   [ClusterIdWidth-1:0] source_o,
  output logic   [      TagWidth-1:0] tag_o,
  output logic                        address_o,
  output logic                        ack_o,
  output logic                        notice_o,
  output logic                        answer_o,
  output scope_t                      request_o,
  output logic                        notice_hold_o,
  output logic                        err_malformed_o
);

  localparam int unsigned EntryWidth = $clog2(TableEntries);

  typedef logic [NumClusters-1:0] peer_mask_t;
  typedef logic [ClusterIdWidth-1:0] cluster_t;
  typedef logic [EntryWidth-1:0] entry_idx_t;

  fabric_flit_t    rx_pin_flit;
  logic            rx_take;
  logic            rx_valid_q;
  fabric_flit_t    rx_flit_q;
  fabric_header_t  rx_head;
  fabric_address_t rx_addr;
  cluster_t        rx_src;
  logic            rx_known;
  logic            rx_synced;
  logic            rx_malformed;
  logic            rx_header;
  logic            rx_address;
  logic            rx_ack;
  logic            rx_notice;
  logic            rx_answer;

  // Per-peer partial requests (a header waiting for its address flit)
  peer_mask_t                           partial_q;
  logic       [NumClusters-1:0][TagWidth-1:0] partial_tag_q;
  scope_t     [NumClusters-1:0]           partial_scope_q;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  // Every flit it holds is decoded and applied in the next cycle, so it never
  // stalls.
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

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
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
    if (rx_flit_q.destination != cluster_i) rx_known = 1'b0;
    if (rx_flit_q.source == cluster_i) rx_known = 1'b0;
    if ((rx_flit_q.kind != FabHeader) && (rx_flit_q.kind != FabAck) &&
        (rx_flit_q.kind != FabAddress) && (rx_flit_q.tag != '0))
      rx_known = 1'b0;
    if (int'(rx_flit_q.tag) >= TableEntries && rx_flit_q.kind == FabAck) rx_known = 1'b0;
  end

  assign rx_synced = synced_i[rx_src] && present_i[rx_src];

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
      end else if (present_i[rx_src]) begin
        case (rx_flit_q.kind)
          FabAnswer: begin
            if (synced_i[rx_src] || notice_due_i[rx_src]) rx_malformed = 1'b1;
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
              if (!sent_i[entry_idx_t'(rx_flit_q.tag)][rx_src]) rx_malformed = 1'b1;
              else rx_ack = 1'b1;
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
  assign rx_ready_o = rst_ni && !((rx_pin_flit.kind == FabAddress) && !ring_room_i);

  // A notice at the pins or in the input register holds back every
  // acknowledgment and request for two cycles. Whatever left now would reach
  // its sender ahead of our answer and be discarded there. Holding all of
  // them keeps the decode of the source off the transmit path.
  assign notice_hold_o = (rx_valid_i && (rx_pin_flit.kind == FabNotice)) ||
                         (rx_valid_q && (rx_flit_q.kind == FabNotice));

  // ---------------------------------------------------------------------------
  // Partial requests
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partial_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumClusters; p++) begin
        if (!present_i[p]) partial_q[p] <= 1'b0;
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
  // Outputs
  // ---------------------------------------------------------------------------
  logic malformed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) malformed_q <= 1'b0;
    else malformed_q <= rx_valid_q && rx_malformed;
  end

  always_comb begin
    request_o     = partial_scope_q[rx_src];
    request_o.vpn = rx_addr.vpn;
  end

  assign source_o        = rx_src;
  assign tag_o           = rx_flit_q.tag;
  assign address_o       = rx_address;
  assign ack_o           = rx_ack;
  assign notice_o        = rx_notice;
  assign answer_o        = rx_answer;
  assign err_malformed_o = malformed_q;

`ifndef SYNTHESIS
  `include "gdt_reset_seen.svh"

  // The sampled reset is in the antecedent as well. The disable condition
  // reads the reset after the synchronizer has released it, while ready is
  // sampled from the cycle before, when it was still held low by reset.
  a_rx_refuse_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen)
    rst_ni && rx_valid_i && !rx_ready_o |-> rx_pin_flit.kind == FabAddress);
  a_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !reset_seen) $onehot0(
    {rx_header, rx_address, rx_ack, rx_notice, rx_answer, rx_malformed}
  ));
  a_rx_reset_quiet :
  assert property (@(posedge clk_i) reset_seen && !rst_ni |-> !rx_ready_o);
`endif

endmodule
