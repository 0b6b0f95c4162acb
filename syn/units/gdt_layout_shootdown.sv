// Shootdown unit at the layout configuration, with the cluster's reset
// synchronizer inside
module gdt_layout_shootdown
  import gdt_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic  [ClusterIdWidth-1:0] cluster_id_i,
  output logic                       rst_no,
  output ctrl_t                      ctrl_o,

  // fences from the cores
  input  logic       [LayoutCfg.NumCores-1:0] fence_valid_i,
  output logic       [LayoutCfg.NumCores-1:0] fence_ready_o,
  input  fence_req_t [LayoutCfg.NumCores-1:0] fence_i,
  output logic       [LayoutCfg.NumCores-1:0] fence_done_o,

  // leaves of the cores, slices and walker
  output logic      [LayoutCfg.NumLeaves-2:0] leaf_valid_o,
  output inv_flit_t [LayoutCfg.NumLeaves-2:0] leaf_flit_o,
  input  logic      [LayoutCfg.NumLeaves-2:0] leaf_ack_valid_i,
  output logic      [LayoutCfg.NumLeaves-2:0] leaf_ack_ready_o,
  input  inv_flit_t [LayoutCfg.NumLeaves-2:0] leaf_ack_flit_i,

  // events and errors of the other units
  input core_events_t [LayoutCfg.NumCores-1:0] core_events_i,
  input logic                                  err_axi_unexpected_id_i,
  input logic                                  err_axi_response_i,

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

  gdt_shootdown_unit #(
    .Cfg(LayoutCfg)
  ) u_shootdown (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .cluster_id_i           (cluster_id_i),
    .rst_no                 (rst_no),
    .ctrl_o                 (ctrl_o),
    .fence_valid_i          (fence_valid_i),
    .fence_ready_o          (fence_ready_o),
    .fence_i                (fence_i),
    .fence_done_o           (fence_done_o),
    .leaf_valid_o           (leaf_valid_o),
    .leaf_flit_o            (leaf_flit_o),
    .leaf_ack_valid_i       (leaf_ack_valid_i),
    .leaf_ack_ready_o       (leaf_ack_ready_o),
    .leaf_ack_flit_i        (leaf_ack_flit_i),
    .core_events_i          (core_events_i),
    .err_axi_unexpected_id_i(err_axi_unexpected_id_i),
    .err_axi_response_i     (err_axi_response_i),
    .fabric_tx_valid_o      (fabric_tx_valid_o),
    .fabric_tx_ready_i      (fabric_tx_ready_i),
    .fabric_tx_data_o       (fabric_tx_data_o),
    .fabric_rx_valid_i      (fabric_rx_valid_i),
    .fabric_rx_ready_o      (fabric_rx_ready_o),
    .fabric_rx_data_i       (fabric_rx_data_i),
    .apb_psel_i             (apb_psel_i),
    .apb_penable_i          (apb_penable_i),
    .apb_pwrite_i           (apb_pwrite_i),
    .apb_paddr_i            (apb_paddr_i),
    .apb_pwdata_i           (apb_pwdata_i),
    .apb_pstrb_i            (apb_pstrb_i),
    .apb_pprot_i            (apb_pprot_i),
    .apb_pready_o           (apb_pready_o),
    .apb_prdata_o           (apb_prdata_o),
    .apb_pslverr_o          (apb_pslverr_o)
  );

endmodule
