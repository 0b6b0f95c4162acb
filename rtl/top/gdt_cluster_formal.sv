// Cluster in the formal configuration, the second shipped build
module gdt_cluster_formal
  import gdt_pkg::*;
(
  input logic                      clk_i,
  input logic                      rst_ni,
  input logic [ClusterIdWidth-1:0] cluster_id_i,

  // core ports
  input  logic      [FormalCfg.NumCores-1:0] core_req_valid_i,
  output logic      [FormalCfg.NumCores-1:0] core_req_ready_o,
  input  core_req_t [FormalCfg.NumCores-1:0] core_req_i,
  output logic      [FormalCfg.NumCores-1:0] core_hit_valid_o,
  output core_rsp_t [FormalCfg.NumCores-1:0] core_hit_o,
  output logic      [FormalCfg.NumCores-1:0] core_refill_valid_o,
  output core_rsp_t [FormalCfg.NumCores-1:0] core_refill_o,
  input  rob_idx_t  [FormalCfg.NumCores-1:0] core_retire_ptr_i,
  input  logic      [FormalCfg.NumCores-1:0] core_squash_valid_i,
  input  rob_idx_t  [FormalCfg.NumCores-1:0] core_squash_idx_i,
  input  csr_t      [FormalCfg.NumCores-1:0] core_csr_i,

  // AXI5 master
  output logic    axi_aw_valid_o,
  input  logic    axi_aw_ready_i,
  output axi_aw_t axi_aw_o,
  output logic    axi_w_valid_o,
  input  logic    axi_w_ready_i,
  output axi_w_t  axi_w_o,
  input  logic    axi_b_valid_i,
  output logic    axi_b_ready_o,
  input  axi_b_t  axi_b_i,
  output logic    axi_ar_valid_o,
  input  logic    axi_ar_ready_i,
  output axi_ar_t axi_ar_o,
  input  logic    axi_r_valid_i,
  output logic    axi_r_ready_o,
  input  axi_r_t  axi_r_i,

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

  gdt_cluster #(
    .Cfg  (FormalCfg),
    .req_t(core_req_t),
    .rsp_t(core_rsp_t)
  ) u_cluster (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cluster_id_i       (cluster_id_i),
    .core_req_valid_i   (core_req_valid_i),
    .core_req_ready_o   (core_req_ready_o),
    .core_req_i         (core_req_i),
    .core_hit_valid_o   (core_hit_valid_o),
    .core_hit_o         (core_hit_o),
    .core_refill_valid_o(core_refill_valid_o),
    .core_refill_o      (core_refill_o),
    .core_retire_ptr_i  (core_retire_ptr_i),
    .core_squash_valid_i(core_squash_valid_i),
    .core_squash_idx_i  (core_squash_idx_i),
    .core_csr_i         (core_csr_i),
    .axi_aw_valid_o     (axi_aw_valid_o),
    .axi_aw_ready_i     (axi_aw_ready_i),
    .axi_aw_o           (axi_aw_o),
    .axi_w_valid_o      (axi_w_valid_o),
    .axi_w_ready_i      (axi_w_ready_i),
    .axi_w_o            (axi_w_o),
    .axi_b_valid_i      (axi_b_valid_i),
    .axi_b_ready_o      (axi_b_ready_o),
    .axi_b_i            (axi_b_i),
    .axi_ar_valid_o     (axi_ar_valid_o),
    .axi_ar_ready_i     (axi_ar_ready_i),
    .axi_ar_o           (axi_ar_o),
    .axi_r_valid_i      (axi_r_valid_i),
    .axi_r_ready_o      (axi_r_ready_o),
    .axi_r_i            (axi_r_i),
    .fabric_tx_valid_o  (fabric_tx_valid_o),
    .fabric_tx_ready_i  (fabric_tx_ready_i),
    .fabric_tx_data_o   (fabric_tx_data_o),
    .fabric_rx_valid_i  (fabric_rx_valid_i),
    .fabric_rx_ready_o  (fabric_rx_ready_o),
    .fabric_rx_data_i   (fabric_rx_data_i),
    .apb_psel_i         (apb_psel_i),
    .apb_penable_i      (apb_penable_i),
    .apb_pwrite_i       (apb_pwrite_i),
    .apb_paddr_i        (apb_paddr_i),
    .apb_pwdata_i       (apb_pwdata_i),
    .apb_pstrb_i        (apb_pstrb_i),
    .apb_pprot_i        (apb_pprot_i),
    .apb_pready_o       (apb_pready_o),
    .apb_prdata_o       (apb_prdata_o),
    .apb_pslverr_o      (apb_pslverr_o)
  );

endmodule
