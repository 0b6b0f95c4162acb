// Walk unit at the layout configuration. Its reset arrives already
// synchronized, from the shootdown unit as in the cluster.
module gdt_layout_walk
  import gdt_pkg::*;
(
  input logic  clk_i,
  input logic  rst_ni,
  input ctrl_t ctrl_i,

  // cores
  input  rob_idx_t  [LayoutCfg.NumCores-1:0]                     retire_ptr_i,
  input  logic      [LayoutCfg.NumCores-1:0]                     walk_req_valid_i,
  output logic      [LayoutCfg.NumCores-1:0]                     walk_req_ready_o,
  input  walk_req_t [LayoutCfg.NumCores-1:0]                     walk_req_i,
  input  logic      [LayoutCfg.NumCores-1:0][MaxMissEntries-1:0] miss_live_i,
  input  logic      [LayoutCfg.NumCores-1:0][MaxMissEntries-1:0] miss_nonspec_i,
  output logic                                                   walk_rsp_valid_o,
  output walk_rsp_t                                              walk_rsp_o,
  input  logic      [LayoutCfg.NumCores-1:0]                     wc_fill_valid_i,
  output logic      [LayoutCfg.NumCores-1:0]                     wc_fill_ready_o,
  input  wc_fill_t  [LayoutCfg.NumCores-1:0]                     wc_fill_i,

  // tree leaf
  input  logic      inv_valid_i,
  input  inv_flit_t inv_flit_i,
  output logic      ack_valid_o,
  input  logic      ack_ready_i,
  output inv_flit_t ack_flit_o,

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
  output logic    err_unexpected_id_o,
  output logic    err_response_o
);

  gdt_walk_unit #(
    .Cfg(LayoutCfg)
  ) u_walk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .ctrl_i             (ctrl_i),
    .retire_ptr_i       (retire_ptr_i),
    .walk_req_valid_i   (walk_req_valid_i),
    .walk_req_ready_o   (walk_req_ready_o),
    .walk_req_i         (walk_req_i),
    .miss_live_i        (miss_live_i),
    .miss_nonspec_i     (miss_nonspec_i),
    .walk_rsp_valid_o   (walk_rsp_valid_o),
    .walk_rsp_o         (walk_rsp_o),
    .wc_fill_valid_i    (wc_fill_valid_i),
    .wc_fill_ready_o    (wc_fill_ready_o),
    .wc_fill_i          (wc_fill_i),
    .inv_valid_i        (inv_valid_i),
    .inv_flit_i         (inv_flit_i),
    .ack_valid_o        (ack_valid_o),
    .ack_ready_i        (ack_ready_i),
    .ack_flit_o         (ack_flit_o),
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
    .err_unexpected_id_o(err_unexpected_id_o),
    .err_response_o     (err_response_o)
  );

endmodule
