// Shootdown subsystem and the cluster's housekeeping: the shootdown engine,
// the invalidation tree, the fabric port, the APB4 register block and the
// reset synchronizer of the whole cluster. The engine drives the root of the
// tree, and the fabric port sits on the tree's last leaf. Every other leaf is
// a port of the unit.
module gdt_shootdown_unit
  import gdt_pkg::*;
#(
  parameter gdt_cfg_t Cfg = ReleaseCfg
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic  [ClusterIdWidth-1:0] cluster_id_i,
  output logic                       rst_no,
  output ctrl_t                      ctrl_o,

  // fences from the cores
  input  logic       [Cfg.NumCores-1:0] fence_valid_i,
  output logic       [Cfg.NumCores-1:0] fence_ready_o,
  input  fence_req_t [Cfg.NumCores-1:0] fence_i,
  output logic       [Cfg.NumCores-1:0] fence_done_o,

  // leaves of the cores, slices and walker
  output logic      [Cfg.NumLeaves-2:0] leaf_valid_o,
  output inv_flit_t [Cfg.NumLeaves-2:0] leaf_flit_o,
  input  logic      [Cfg.NumLeaves-2:0] leaf_ack_valid_i,
  output logic      [Cfg.NumLeaves-2:0] leaf_ack_ready_o,
  input  inv_flit_t [Cfg.NumLeaves-2:0] leaf_ack_flit_i,

  // events and errors of the other units
  input core_events_t [Cfg.NumCores-1:0] core_events_i,
  input logic                            err_axi_unexpected_id_i,
  input logic                            err_axi_response_i,

  // fabric port
  output logic                   fabric_tx_valid_o,
  input  logic                   fabric_tx_ready_i,
  output logic [FabricWidth-1:0] fabric_tx_data_o,
  input  logic                   fabric_rx_valid_i,
  output logic                   fabric_rx_ready_o,
  input  logic [FabricWidth-1:0] fabric_rx_data_i,

  // APB4 registers
  input  logic                      apb_psel_i,
  input  logic                      apb_penable_i,
  input  logic                      apb_pwrite_i,
  input  logic [  ApbAddrWidth-1:0] apb_paddr_i,
  input  logic [  ApbDataWidth-1:0] apb_pwdata_i,
  input  logic [ApbDataWidth/8-1:0] apb_pstrb_i,
  input  logic [               2:0] apb_pprot_i,
  output logic                      apb_pready_o,
  output logic [  ApbDataWidth-1:0] apb_prdata_o,
  output logic                      apb_pslverr_o
);

  localparam int unsigned NumLeaves = Cfg.NumLeaves;
  localparam int unsigned FabricLeaf = NumLeaves - 1;

  logic rst_n;
  ctrl_t ctrl;

  logic                                fence_event;
  logic                                bcast_room;
  logic      [Cfg.NumCores-1:0]        bcast_pending;
  logic      [ NumClusters-1:0]        fabric_synced;
  logic      [    TagWidth:0]          fabric_outstanding;
  logic                                err_fabric_malformed;
  logic                                root_down_valid;
  logic                                root_down_ready;
  inv_flit_t                           root_down_flit;
  logic                                root_up_valid;
  logic                                root_up_ready;
  inv_flit_t                           root_up_flit;
  logic      [   NumLeaves-1:0]        leaf_valid;
  inv_flit_t [   NumLeaves-1:0]        leaf_flit;
  logic      [   NumLeaves-1:0]        leaf_ack_valid;
  logic      [   NumLeaves-1:0]        leaf_ack_ready;
  inv_flit_t [   NumLeaves-1:0]        leaf_ack_flit;

  // Reset. The APB and fabric ports keep running while the rest of the
  // cluster is in reset, so they share one port reset that enters at clock
  // edges, and the synchronizer releases the cluster only once it has.
  logic port_rst_n;

  gdt_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .ready_i(!port_rst_n),
    .rst_no (rst_n)
  );

  gdt_rst_port u_port_rst (
    .clk_i (clk_i),
    .rst_ni(rst_n),
    .rst_no(port_rst_n)
  );

  assign rst_no = rst_n;
  assign ctrl_o = ctrl;

  // outer leaves
  assign leaf_valid_o                   = leaf_valid[FabricLeaf-1:0];
  assign leaf_flit_o                    = leaf_flit[FabricLeaf-1:0];
  assign leaf_ack_ready_o               = leaf_ack_ready[FabricLeaf-1:0];
  assign leaf_ack_valid[FabricLeaf-1:0] = leaf_ack_valid_i;
  assign leaf_ack_flit[FabricLeaf-1:0]  = leaf_ack_flit_i;

  gdt_shootdown_engine #(
    .Cfg(Cfg)
  ) u_engine (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .fence_valid_i  (fence_valid_i),
    .fence_ready_o  (fence_ready_o),
    .fence_i        (fence_i),
    .fence_done_o   (fence_done_o),
    .bcast_room_i   (bcast_room),
    .bcast_pending_i(bcast_pending),
    .down_valid_o   (root_down_valid),
    .down_ready_i   (root_down_ready),
    .down_flit_o    (root_down_flit),
    .up_valid_i     (root_up_valid),
    .up_ready_o     (root_up_ready),
    .up_flit_i      (root_up_flit),
    .fence_event_o  (fence_event)
  );

  gdt_inv_tree #(
    .Cfg(Cfg)
  ) u_tree (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .ctrl_i           (ctrl),
    .root_down_valid_i(root_down_valid),
    .root_down_ready_o(root_down_ready),
    .root_down_flit_i (root_down_flit),
    .root_up_valid_o  (root_up_valid),
    .root_up_ready_i  (root_up_ready),
    .root_up_flit_o   (root_up_flit),
    .leaf_valid_o     (leaf_valid),
    .leaf_flit_o      (leaf_flit),
    .leaf_ack_valid_i (leaf_ack_valid),
    .leaf_ack_ready_o (leaf_ack_ready),
    .leaf_ack_flit_i  (leaf_ack_flit)
  );

  gdt_fabric_port #(
    .Cfg(Cfg)
  ) u_fabric (
    .clk_i          (clk_i),
    .rst_ni         (port_rst_n),
    .cluster_id_i   (cluster_id_i),
    .ctrl_i         (ctrl),
    .inv_valid_i    (leaf_valid[FabricLeaf]),
    .inv_flit_i     (leaf_flit[FabricLeaf]),
    .ack_valid_o    (leaf_ack_valid[FabricLeaf]),
    .ack_ready_i    (leaf_ack_ready[FabricLeaf]),
    .ack_flit_o     (leaf_ack_flit[FabricLeaf]),
    .bcast_room_o   (bcast_room),
    .bcast_pending_o(bcast_pending),
    .tx_valid_o     (fabric_tx_valid_o),
    .tx_ready_i     (fabric_tx_ready_i),
    .tx_data_o      (fabric_tx_data_o),
    .rx_valid_i     (fabric_rx_valid_i),
    .rx_ready_o     (fabric_rx_ready_o),
    .rx_data_i      (fabric_rx_data_i),
    .synced_o       (fabric_synced),
    .outstanding_o  (fabric_outstanding),
    .err_malformed_o(err_fabric_malformed)
  );

  // registers
  gdt_apb_regs #(
    .Cfg(Cfg)
  ) u_regs (
    .clk_i                  (clk_i),
    .rst_ni                 (port_rst_n),
    .cluster_id_i           (cluster_id_i),
    .psel_i                 (apb_psel_i),
    .penable_i              (apb_penable_i),
    .pwrite_i               (apb_pwrite_i),
    .paddr_i                (apb_paddr_i),
    .pwdata_i               (apb_pwdata_i),
    .pstrb_i                (apb_pstrb_i),
    .pprot_i                (apb_pprot_i),
    .pready_o               (apb_pready_o),
    .prdata_o               (apb_prdata_o),
    .pslverr_o              (apb_pslverr_o),
    .ctrl_o                 (ctrl),
    .core_events_i          (core_events_i),
    .fence_event_i          (fence_event),
    .err_axi_unexpected_id_i(err_axi_unexpected_id_i),
    .err_axi_response_i     (err_axi_response_i),
    .err_fabric_malformed_i (err_fabric_malformed),
    .fabric_synced_i        (fabric_synced),
    .fabric_outstanding_i   (fabric_outstanding)
  );

`ifndef SYNTHESIS
  localparam int unsigned ApbRequestWidth = ApbAddrWidth + ApbDataWidth + ApbDataWidth / 8 + 4;

  logic [ApbRequestWidth-1:0] apb_request;

  assign apb_request = {apb_paddr_i, apb_pwrite_i, apb_pwdata_i, apb_pstrb_i, apb_pprot_i};

  `include "gdt_reset_seen.svh"

  // Quiet in reset. The APB and fabric ports enter reset at clock edges
  // through their own port reset, so they are checked against it.
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_n |-> leaf_valid_o == '0 && leaf_ack_ready_o == '0);
  a_apb_quiet_in_reset :
  assert property (@(posedge clk_i) reset_seen && !port_rst_n |-> !apb_pready_o);
  a_fabric_quiet_in_reset :
  assert property (@(posedge clk_i)
    reset_seen && !port_rst_n |-> !fabric_tx_valid_o && !fabric_rx_ready_o);

  // error pulses become sticky ERR_STATUS bits
  a_axi_unexpected_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    err_axi_unexpected_id_i |=> u_regs.err_q[0]);
  a_axi_response_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_n) err_axi_response_i |=> u_regs.err_q[1]);

  // fabric
  a_fabric_tx_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    fabric_tx_valid_o && !fabric_tx_ready_i |=> fabric_tx_valid_o && $stable(
    fabric_tx_data_o
  ));
  a_fabric_rx_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    fabric_rx_valid_i && !fabric_rx_ready_o |=> fabric_rx_valid_i && $stable(
    fabric_rx_data_i
  ));

  // APB4
  a_apb_enable_selected :
  assert property (@(posedge clk_i) disable iff (!rst_n) apb_penable_i |-> apb_psel_i);
  a_apb_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i && $stable(
    apb_request
  ));
  a_apb_wait_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    apb_psel_i && apb_penable_i && !apb_pready_o |=>
      apb_psel_i && apb_penable_i && $stable(
    apb_request
  ));
  a_apb_access_ends :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    apb_psel_i && apb_penable_i && apb_pready_o |=> !apb_penable_i);
  a_apb_no_wait :
  assert property (@(posedge clk_i) rst_n && apb_psel_i && apb_penable_i && $past(
    rst_n && apb_psel_i && !apb_penable_i
  ) |-> apb_pready_o);
  a_apb_one_wait :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    rst_n && apb_psel_i && apb_penable_i && !apb_pready_o |=> apb_pready_o);
  a_apb_error_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    apb_pslverr_o |-> apb_psel_i && apb_penable_i && apb_pready_o);

`endif

endmodule
