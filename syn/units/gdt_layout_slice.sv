// L2 slice 0 at the layout configuration, with its four banks of macros. Its
// reset arrives already synchronized, from the shootdown unit as in the
// cluster.
module gdt_layout_slice
  import gdt_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  ctrl_t                                  ctrl_i,

  // lookups and promotions from the cores
  input  logic       [LayoutCfg.NumCores-1:0]    lk_valid_i,
  output logic       [LayoutCfg.NumCores-1:0]    lk_ready_o,
  input  slice_req_t [LayoutCfg.NumCores-1:0]    lk_req_i,
  output logic                                   rsp_valid_o,
  output slice_rsp_t                             rsp_o,
  input  logic       [LayoutCfg.NumCores-1:0]    prm_valid_i,
  output logic       [LayoutCfg.NumCores-1:0]    prm_ready_o,
  input  promo_t     [LayoutCfg.NumCores-1:0]    prm_i,

  // tree leaf
  input  logic                                   inv_valid_i,
  input  inv_flit_t                              inv_flit_i,
  output logic                                   ack_valid_o,
  input  logic                                   ack_ready_i,
  output inv_flit_t                              ack_flit_o,
  output logic                                   sweep_busy_o
);

  gdt_l2_slice #(
    .Cfg    (LayoutCfg),
    .SliceId(0)
  ) u_slice (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ctrl_i      (ctrl_i),
    .lk_valid_i  (lk_valid_i),
    .lk_ready_o  (lk_ready_o),
    .lk_req_i    (lk_req_i),
    .rsp_valid_o (rsp_valid_o),
    .rsp_o       (rsp_o),
    .prm_valid_i (prm_valid_i),
    .prm_ready_o (prm_ready_o),
    .prm_i       (prm_i),
    .inv_valid_i (inv_valid_i),
    .inv_flit_i  (inv_flit_i),
    .ack_valid_o (ack_valid_o),
    .ack_ready_i (ack_ready_i),
    .ack_flit_o  (ack_flit_o),
    .sweep_busy_o(sweep_busy_o)
  );

endmodule
