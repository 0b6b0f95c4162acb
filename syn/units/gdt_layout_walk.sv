// Walk subsystem at the layout configuration: the walk scheduler with its
// walk caches, the walker and the AXI5 master, behind one reset synchronizer
module gdt_layout_walk
  import gdt_pkg::*;
(
  input  logic                                                 clk_i,
  input  logic                                                 rst_ni,
  input  ctrl_t                                                ctrl_i,

  // cores
  input  rob_idx_t    [LayoutCfg.NumCores-1:0]                 retire_ptr_i,
  input  logic        [LayoutCfg.NumCores-1:0]                 walk_req_valid_i,
  output logic        [LayoutCfg.NumCores-1:0]                 walk_req_ready_o,
  input  walk_req_t   [LayoutCfg.NumCores-1:0]                 walk_req_i,
  input  logic        [LayoutCfg.NumCores-1:0][MaxMissEntries-1:0] miss_live_i,
  input  logic        [LayoutCfg.NumCores-1:0][MaxMissEntries-1:0] miss_nonspec_i,
  output logic                                                 walk_rsp_valid_o,
  output walk_rsp_t                                            walk_rsp_o,
  input  logic        [LayoutCfg.NumCores-1:0]                 wc_fill_valid_i,
  output logic        [LayoutCfg.NumCores-1:0]                 wc_fill_ready_o,
  input  wc_fill_t    [LayoutCfg.NumCores-1:0]                 wc_fill_i,

  // tree leaf
  input  logic                                                 inv_valid_i,
  input  inv_flit_t                                            inv_flit_i,
  output logic                                                 ack_valid_o,
  input  logic                                                 ack_ready_i,
  output inv_flit_t                                            ack_flit_o,

  // AXI5 master
  output logic                                                 axi_aw_valid_o,
  input  logic                                                 axi_aw_ready_i,
  output axi_aw_t                                              axi_aw_o,
  output logic                                                 axi_w_valid_o,
  input  logic                                                 axi_w_ready_i,
  output axi_w_t                                               axi_w_o,
  input  logic                                                 axi_b_valid_i,
  output logic                                                 axi_b_ready_o,
  input  axi_b_t                                               axi_b_i,
  output logic                                                 axi_ar_valid_o,
  input  logic                                                 axi_ar_ready_i,
  output axi_ar_t                                              axi_ar_o,
  input  logic                                                 axi_r_valid_i,
  output logic                                                 axi_r_ready_o,
  input  axi_r_t                                               axi_r_i,
  output logic                                                 err_unexpected_id_o,
  output logic                                                 err_response_o
);

  logic rst_n;

  logic                    rd_req_valid;
  logic                    rd_req_ready;
  ctx_id_t                 rd_req_ctx;
  pa_t                     rd_req_addr;
  logic                    rd_req_spec;
  logic                    rd_rsp_valid;
  ctx_id_t                 rd_rsp_ctx;
  logic [AxiDataWidth-1:0] rd_rsp_data;
  logic                    rd_rsp_error;
  logic                    at_req_valid;
  logic                    at_req_ready;
  ctx_id_t                 at_req_ctx;
  pa_t                     at_req_addr;
  logic [XLEN-1:0]         at_req_compare;
  logic [XLEN-1:0]         at_req_swap;
  logic                    at_rsp_valid;
  ctx_id_t                 at_rsp_ctx;
  logic                    at_rsp_error;
  logic [XLEN-1:0]         at_rsp_data;
  logic                    step_valid;
  ctx_id_t                 step_ctx;
  logic [XLEN-1:0]         step_pte;
  logic                    step_error;
  walk_state_t             step_state;
  walk_info_t              step_info;
  logic                    done_valid;
  ctx_id_t                 done_ctx;
  logic                    done_end;
  walk_state_t             done_state;
  walk_end_t               done_result;
  logic                    done_gleaf_valid;
  vpn_t                    done_gleaf_page;
  logic [LevelWidth-1:0]   done_gleaf_level;
  logic                    done_fill_valid;
  wc_entry_t               done_fill;
  logic                    done_atomic;
  logic [XLEN-1:0]         done_pte;
  logic [XLEN-1:0]         done_pte_new;

  gdt_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  gdt_walk_scheduler #(
    .Cfg(LayoutCfg)
  ) u_walk_scheduler (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .ctrl_i            (ctrl_i),
    .retire_ptr_i      (retire_ptr_i),
    .walk_req_valid_i  (walk_req_valid_i),
    .walk_req_ready_o  (walk_req_ready_o),
    .walk_req_i        (walk_req_i),
    .miss_live_i       (miss_live_i),
    .miss_nonspec_i    (miss_nonspec_i),
    .walk_rsp_valid_o  (walk_rsp_valid_o),
    .walk_rsp_o        (walk_rsp_o),
    .wc_fill_valid_i   (wc_fill_valid_i),
    .wc_fill_ready_o   (wc_fill_ready_o),
    .wc_fill_i         (wc_fill_i),
    .inv_valid_i       (inv_valid_i),
    .inv_flit_i        (inv_flit_i),
    .ack_valid_o       (ack_valid_o),
    .ack_ready_i       (ack_ready_i),
    .ack_flit_o        (ack_flit_o),
    .rd_req_valid_o    (rd_req_valid),
    .rd_req_ready_i    (rd_req_ready),
    .rd_req_ctx_o      (rd_req_ctx),
    .rd_req_addr_o     (rd_req_addr),
    .rd_req_spec_o     (rd_req_spec),
    .rd_rsp_valid_i    (rd_rsp_valid),
    .rd_rsp_ctx_i      (rd_rsp_ctx),
    .rd_rsp_data_i     (rd_rsp_data),
    .rd_rsp_error_i    (rd_rsp_error),
    .at_req_valid_o    (at_req_valid),
    .at_req_ready_i    (at_req_ready),
    .at_req_ctx_o      (at_req_ctx),
    .at_req_addr_o     (at_req_addr),
    .at_req_compare_o  (at_req_compare),
    .at_req_swap_o     (at_req_swap),
    .at_rsp_valid_i    (at_rsp_valid),
    .at_rsp_ctx_i      (at_rsp_ctx),
    .at_rsp_error_i    (at_rsp_error),
    .at_rsp_data_i     (at_rsp_data),
    .step_valid_o      (step_valid),
    .step_ctx_o        (step_ctx),
    .step_pte_o        (step_pte),
    .step_error_o      (step_error),
    .step_state_o      (step_state),
    .step_info_o       (step_info),
    .done_valid_i      (done_valid),
    .done_ctx_i        (done_ctx),
    .done_end_i        (done_end),
    .done_state_i      (done_state),
    .done_result_i     (done_result),
    .done_gleaf_valid_i(done_gleaf_valid),
    .done_gleaf_page_i (done_gleaf_page),
    .done_gleaf_level_i(done_gleaf_level),
    .done_fill_valid_i (done_fill_valid),
    .done_fill_i       (done_fill),
    .done_atomic_i     (done_atomic),
    .done_pte_i        (done_pte),
    .done_pte_new_i    (done_pte_new)
  );

  gdt_walker u_walker (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .step_valid_i      (step_valid),
    .step_ctx_i        (step_ctx),
    .step_pte_i        (step_pte),
    .step_error_i      (step_error),
    .step_state_i      (step_state),
    .step_info_i       (step_info),
    .done_valid_o      (done_valid),
    .done_ctx_o        (done_ctx),
    .done_end_o        (done_end),
    .done_state_o      (done_state),
    .done_result_o     (done_result),
    .done_gleaf_valid_o(done_gleaf_valid),
    .done_gleaf_page_o (done_gleaf_page),
    .done_gleaf_level_o(done_gleaf_level),
    .done_fill_valid_o (done_fill_valid),
    .done_fill_o       (done_fill),
    .done_atomic_o     (done_atomic),
    .done_pte_o        (done_pte),
    .done_pte_new_o    (done_pte_new)
  );

  gdt_axi_master #(
    .Cfg(LayoutCfg)
  ) u_axi_master (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .rd_req_valid_i     (rd_req_valid),
    .rd_req_ready_o     (rd_req_ready),
    .rd_req_ctx_i       (rd_req_ctx),
    .rd_req_addr_i      (rd_req_addr),
    .rd_req_spec_i      (rd_req_spec),
    .rd_rsp_valid_o     (rd_rsp_valid),
    .rd_rsp_ctx_o       (rd_rsp_ctx),
    .rd_rsp_data_o      (rd_rsp_data),
    .rd_rsp_error_o     (rd_rsp_error),
    .at_req_valid_i     (at_req_valid),
    .at_req_ready_o     (at_req_ready),
    .at_req_ctx_i       (at_req_ctx),
    .at_req_addr_i      (at_req_addr),
    .at_req_compare_i   (at_req_compare),
    .at_req_swap_i      (at_req_swap),
    .at_rsp_valid_o     (at_rsp_valid),
    .at_rsp_ctx_o       (at_rsp_ctx),
    .at_rsp_error_o     (at_rsp_error),
    .at_rsp_data_o      (at_rsp_data),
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
