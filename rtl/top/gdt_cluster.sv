// Gooding-TLB cluster top: four core TLBs, four L2 slices, the walk
// subsystem with its AXI5 master, and the shootdown engine with its
// invalidation tree and register block.
module gdt_cluster
  import gdt_pkg::*;
#(
  parameter gdt_cfg_t Cfg        = ReleaseCfg,
  parameter type      req_t        = core_req_t,
  parameter type      rsp_t = core_rsp_t
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic [ClusterIdWidth-1:0]             cluster_id_i,

  // core ports
  input  logic        [Cfg.NumCores-1:0]        core_req_valid_i,
  output logic        [Cfg.NumCores-1:0]        core_req_ready_o,
  input  req_t [Cfg.NumCores-1:0]        core_req_i,
  output logic        [Cfg.NumCores-1:0]        core_hit_valid_o,
  output rsp_t [Cfg.NumCores-1:0]        core_hit_o,
  output logic        [Cfg.NumCores-1:0]        core_refill_valid_o,
  output rsp_t [Cfg.NumCores-1:0]        core_refill_o,
  input  rob_idx_t    [Cfg.NumCores-1:0]        core_retire_ptr_i,
  input  logic        [Cfg.NumCores-1:0]        core_squash_valid_i,
  input  rob_idx_t    [Cfg.NumCores-1:0]        core_squash_idx_i,
  input  csr_t        [Cfg.NumCores-1:0]        core_csr_i,

  // AXI5 master
  output logic                                  axi_aw_valid_o,
  input  logic                                  axi_aw_ready_i,
  output axi_aw_t                               axi_aw_o,
  output logic                                  axi_w_valid_o,
  input  logic                                  axi_w_ready_i,
  output axi_w_t                                axi_w_o,
  input  logic                                  axi_b_valid_i,
  output logic                                  axi_b_ready_o,
  input  axi_b_t                                axi_b_i,
  output logic                                  axi_ar_valid_o,
  input  logic                                  axi_ar_ready_i,
  output axi_ar_t                               axi_ar_o,
  input  logic                                  axi_r_valid_i,
  output logic                                  axi_r_ready_o,
  input  axi_r_t                                axi_r_i,

  // fabric port
  output logic                                  fabric_tx_valid_o,
  input  logic                                  fabric_tx_ready_i,
  output logic [FabricWidth-1:0]                fabric_tx_data_o,
  input  logic                                  fabric_rx_valid_i,
  output logic                                  fabric_rx_ready_o,
  input  logic [FabricWidth-1:0]                fabric_rx_data_i,

  // APB4 registers
  input  logic                                  apb_psel_i,
  input  logic                                  apb_penable_i,
  input  logic                                  apb_pwrite_i,
  input  logic [ApbAddrWidth-1:0]               apb_paddr_i,
  input  logic [ApbDataWidth-1:0]               apb_pwdata_i,
  input  logic [ApbDataWidth/8-1:0]             apb_pstrb_i,
  input  logic [2:0]                            apb_pprot_i,
  output logic                                  apb_pready_o,
  output logic [ApbDataWidth-1:0]               apb_prdata_o,
  output logic                                  apb_pslverr_o
);

endmodule
