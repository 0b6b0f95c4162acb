// Slice crossbar at the layout configuration. It holds no flops, so its
// paths run from port to port within the budgets of its neighbours.
module gdt_layout_xbar
  import gdt_pkg::*;
(
  input  logic       [ LayoutCfg.NumCores-1:0]                         core_req_valid_i,
  output logic       [ LayoutCfg.NumCores-1:0]                         core_req_ready_o,
  input  slice_req_t [ LayoutCfg.NumCores-1:0]                         core_req_i,
  output logic       [ LayoutCfg.NumCores-1:0]                         core_rsp_valid_o,
  output slice_rsp_t [ LayoutCfg.NumCores-1:0]                         core_rsp_o,
  input  logic       [ LayoutCfg.NumCores-1:0]                         core_prm_valid_i,
  output logic       [ LayoutCfg.NumCores-1:0]                         core_prm_ready_o,
  input  promo_t     [ LayoutCfg.NumCores-1:0]                         core_prm_i,
  output logic       [LayoutCfg.NumSlices-1:0][LayoutCfg.NumCores-1:0] slc_req_valid_o,
  input  logic       [LayoutCfg.NumSlices-1:0][LayoutCfg.NumCores-1:0] slc_req_ready_i,
  output slice_req_t [ LayoutCfg.NumCores-1:0]                         slc_req_o,
  input  logic       [LayoutCfg.NumSlices-1:0]                         slc_rsp_valid_i,
  input  slice_rsp_t [LayoutCfg.NumSlices-1:0]                         slc_rsp_i,
  output logic       [LayoutCfg.NumSlices-1:0][LayoutCfg.NumCores-1:0] slc_prm_valid_o,
  input  logic       [LayoutCfg.NumSlices-1:0][LayoutCfg.NumCores-1:0] slc_prm_ready_i,
  output promo_t     [ LayoutCfg.NumCores-1:0]                         slc_prm_o
);

  gdt_slice_xbar #(
    .Cfg(LayoutCfg)
  ) u_slice_xbar (
    .core_req_valid_i(core_req_valid_i),
    .core_req_ready_o(core_req_ready_o),
    .core_req_i      (core_req_i),
    .core_rsp_valid_o(core_rsp_valid_o),
    .core_rsp_o      (core_rsp_o),
    .core_prm_valid_i(core_prm_valid_i),
    .core_prm_ready_o(core_prm_ready_o),
    .core_prm_i      (core_prm_i),
    .slc_req_valid_o (slc_req_valid_o),
    .slc_req_ready_i (slc_req_ready_i),
    .slc_req_o       (slc_req_o),
    .slc_rsp_valid_i (slc_rsp_valid_i),
    .slc_rsp_i       (slc_rsp_i),
    .slc_prm_valid_o (slc_prm_valid_o),
    .slc_prm_ready_i (slc_prm_ready_i),
    .slc_prm_o       (slc_prm_o)
  );

endmodule
