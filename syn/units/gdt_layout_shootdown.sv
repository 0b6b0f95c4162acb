// Shootdown engine, invalidation tree and fabric port at the layout
// configuration. The leaves of the cores, slices and walker are ports, and
// the fabric leaf stays inside.
module gdt_layout_shootdown
  import gdt_pkg::*;
(
  input  logic                                     clk_i,
  input  logic                                     rst_ni,
  input  logic       [ClusterIdWidth-1:0]          cluster_id_i,
  input  ctrl_t                                    ctrl_i,

  // fences from the cores
  input  logic       [LayoutCfg.NumCores-1:0]      fence_valid_i,
  output logic       [LayoutCfg.NumCores-1:0]      fence_ready_o,
  input  fence_req_t [LayoutCfg.NumCores-1:0]      fence_i,
  output logic       [LayoutCfg.NumCores-1:0]      fence_done_o,
  output logic                                     fence_event_o,

  // leaves of the cores, slices and walker
  output logic       [LayoutCfg.NumLeaves-2:0]     leaf_valid_o,
  output inv_flit_t  [LayoutCfg.NumLeaves-2:0]     leaf_flit_o,
  input  logic       [LayoutCfg.NumLeaves-2:0]     leaf_ack_valid_i,
  output logic       [LayoutCfg.NumLeaves-2:0]     leaf_ack_ready_o,
  input  inv_flit_t  [LayoutCfg.NumLeaves-2:0]     leaf_ack_flit_i,

  // fabric
  output logic                                     fabric_tx_valid_o,
  input  logic                                     fabric_tx_ready_i,
  output logic       [FabricWidth-1:0]             fabric_tx_data_o,
  input  logic                                     fabric_rx_valid_i,
  output logic                                     fabric_rx_ready_o,
  input  logic       [FabricWidth-1:0]             fabric_rx_data_i,
  output logic       [NumClusters-1:0]             fabric_synced_o,
  output logic       [TagWidth:0]                  fabric_outstanding_o,
  output logic                                     err_fabric_malformed_o
);

  localparam int unsigned NumLeaves  = LayoutCfg.NumLeaves;
  localparam int unsigned FabricLeaf = NumLeaves - 1;

  logic rst_n;

  logic                          bcast_room;
  logic [LayoutCfg.NumCores-1:0] bcast_pending;
  logic                          root_down_valid;
  logic                          root_down_ready;
  inv_flit_t                     root_down_flit;
  logic                          root_up_valid;
  logic                          root_up_ready;
  inv_flit_t                     root_up_flit;
  logic         [NumLeaves-1:0]  leaf_valid;
  inv_flit_t    [NumLeaves-1:0]  leaf_flit;
  logic         [NumLeaves-1:0]  leaf_ack_valid;
  logic         [NumLeaves-1:0]  leaf_ack_ready;
  inv_flit_t    [NumLeaves-1:0]  leaf_ack_flit;

  gdt_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // outer leaves
  assign leaf_valid_o     = leaf_valid[FabricLeaf-1:0];
  assign leaf_flit_o      = leaf_flit[FabricLeaf-1:0];
  assign leaf_ack_ready_o = leaf_ack_ready[FabricLeaf-1:0];
  assign leaf_ack_valid[FabricLeaf-1:0] = leaf_ack_valid_i;
  assign leaf_ack_flit[FabricLeaf-1:0]  = leaf_ack_flit_i;

  gdt_shootdown_engine #(
    .Cfg(LayoutCfg)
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
    .fence_event_o  (fence_event_o)
  );

  gdt_inv_tree #(
    .Cfg(LayoutCfg)
  ) u_tree (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .ctrl_i           (ctrl_i),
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
    .Cfg(LayoutCfg)
  ) u_fabric (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .cluster_id_i   (cluster_id_i),
    .ctrl_i         (ctrl_i),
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
    .synced_o       (fabric_synced_o),
    .outstanding_o  (fabric_outstanding_o),
    .err_malformed_o(err_fabric_malformed_o)
  );

endmodule
