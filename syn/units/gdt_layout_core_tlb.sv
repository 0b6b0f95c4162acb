// Core TLB of core 0 at the layout configuration. Its reset arrives already
// synchronized, from the shootdown unit as in the cluster.
module gdt_layout_core_tlb
  import gdt_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  ctrl_t                     ctrl_i,

  // core port
  input  logic                      req_valid_i,
  output logic                      req_ready_o,
  input  core_req_t                 req_i,
  output logic                      hit_valid_o,
  output core_rsp_t                 hit_o,
  output logic                      refill_valid_o,
  output core_rsp_t                 refill_o,
  input  rob_idx_t                  retire_ptr_i,
  input  logic                      squash_valid_i,
  input  rob_idx_t                  squash_idx_i,
  input  csr_t                      csr_i,

  // slices
  output logic                      slc_req_valid_o,
  input  logic                      slc_req_ready_i,
  output slice_req_t                slc_req_o,
  input  logic                      slc_rsp_valid_i,
  input  slice_rsp_t                slc_rsp_i,
  output logic                      prm_valid_o,
  input  logic                      prm_ready_i,
  output promo_t                    prm_o,

  // walks
  output logic                      wc_fill_valid_o,
  input  logic                      wc_fill_ready_i,
  output wc_fill_t                  wc_fill_o,
  output logic                      walk_req_valid_o,
  input  logic                      walk_req_ready_i,
  output walk_req_t                 walk_req_o,
  input  logic                      walk_rsp_valid_i,
  input  walk_rsp_t                 walk_rsp_i,
  output logic [MaxMissEntries-1:0] miss_live_o,
  output logic [MaxMissEntries-1:0] miss_nonspec_o,

  // fences
  output logic                      fence_valid_o,
  input  logic                      fence_ready_i,
  output fence_req_t                fence_o,
  input  logic                      fence_done_i,

  // tree leaf
  input  logic                      inv_valid_i,
  input  inv_flit_t                 inv_flit_i,
  output logic                      ack_valid_o,
  input  logic                      ack_ready_i,
  output inv_flit_t                 ack_flit_o,

  output core_events_t              events_o
);

  gdt_core_tlb #(
    .Cfg   (LayoutCfg),
    .CoreId(0),
    .req_t (core_req_t),
    .rsp_t (core_rsp_t)
  ) u_core_tlb (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ctrl_i          (ctrl_i),
    .req_valid_i     (req_valid_i),
    .req_ready_o     (req_ready_o),
    .req_i           (req_i),
    .hit_valid_o     (hit_valid_o),
    .hit_o           (hit_o),
    .refill_valid_o  (refill_valid_o),
    .refill_o        (refill_o),
    .retire_ptr_i    (retire_ptr_i),
    .squash_valid_i  (squash_valid_i),
    .squash_idx_i    (squash_idx_i),
    .csr_i           (csr_i),
    .slc_req_valid_o (slc_req_valid_o),
    .slc_req_ready_i (slc_req_ready_i),
    .slc_req_o       (slc_req_o),
    .slc_rsp_valid_i (slc_rsp_valid_i),
    .slc_rsp_i       (slc_rsp_i),
    .prm_valid_o     (prm_valid_o),
    .prm_ready_i     (prm_ready_i),
    .prm_o           (prm_o),
    .wc_fill_valid_o (wc_fill_valid_o),
    .wc_fill_ready_i (wc_fill_ready_i),
    .wc_fill_o       (wc_fill_o),
    .walk_req_valid_o(walk_req_valid_o),
    .walk_req_ready_i(walk_req_ready_i),
    .walk_req_o      (walk_req_o),
    .walk_rsp_valid_i(walk_rsp_valid_i),
    .walk_rsp_i      (walk_rsp_i),
    .miss_live_o     (miss_live_o),
    .miss_nonspec_o  (miss_nonspec_o),
    .fence_valid_o   (fence_valid_o),
    .fence_ready_i   (fence_ready_i),
    .fence_o         (fence_o),
    .fence_done_i    (fence_done_i),
    .inv_valid_i     (inv_valid_i),
    .inv_flit_i      (inv_flit_i),
    .ack_valid_o     (ack_valid_o),
    .ack_ready_i     (ack_ready_i),
    .ack_flit_o      (ack_flit_o),
    .events_o        (events_o)
  );

endmodule
