// Gooding-TLB cluster top: four core TLBs, four L2 slices, the walk
// subsystem with its AXI5 master, and the shootdown engine with its
// invalidation tree and register block.
module gdt_cluster
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter gdt_cfg_t Cfg   = ReleaseCfg,
  parameter type      req_t = core_req_t,
  parameter type      rsp_t = core_rsp_t
) (
  input logic                      clk_i,
  input logic                      rst_ni,
  input logic [ClusterIdWidth-1:0] cluster_id_i,

  // core ports
  input  logic     [Cfg.NumCores-1:0] core_req_valid_i,
  output logic     [Cfg.NumCores-1:0] core_req_ready_o,
  input  req_t     [Cfg.NumCores-1:0] core_req_i,
  output logic     [Cfg.NumCores-1:0] core_hit_valid_o,
  output rsp_t     [Cfg.NumCores-1:0] core_hit_o,
  output logic     [Cfg.NumCores-1:0] core_refill_valid_o,
  output rsp_t     [Cfg.NumCores-1:0] core_refill_o,
  input  rob_idx_t [Cfg.NumCores-1:0] core_retire_ptr_i,
  input  logic     [Cfg.NumCores-1:0] core_squash_valid_i,
  input  rob_idx_t [Cfg.NumCores-1:0] core_squash_idx_i,
  input  csr_t     [Cfg.NumCores-1:0] core_csr_i,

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

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned NumLeaves = Cfg.NumLeaves;
  localparam int unsigned WalkerLeaf = NumCores + NumSlices;
  localparam int unsigned FabricLeaf = NumCores + NumSlices + 1;

  logic rst_n;
  ctrl_t ctrl;

  // reset
  gdt_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // core TLB to slice crossbar
  logic         [NumCores-1:0] slc_req_valid;
  logic         [NumCores-1:0] slc_req_ready;
  slice_req_t   [NumCores-1:0] slc_req;
  logic         [NumCores-1:0] slc_rsp_valid;
  slice_rsp_t   [NumCores-1:0] slc_rsp;
  logic         [NumCores-1:0] prm_valid;
  logic         [NumCores-1:0] prm_ready;
  promo_t       [NumCores-1:0] prm;

  // walk-cache fills
  logic         [NumCores-1:0] wc_fill_valid;
  logic         [NumCores-1:0] wc_fill_ready;
  wc_fill_t     [NumCores-1:0] wc_fill;

  // walks
  logic         [NumCores-1:0] walk_req_valid;
  logic         [NumCores-1:0] walk_req_ready;
  walk_req_t    [NumCores-1:0] walk_req;
  logic                        walk_rsp_valid;
  walk_rsp_t                   walk_rsp;
  logic         [NumCores-1:0][MaxMissEntries-1:0] miss_live;
  logic         [NumCores-1:0][MaxMissEntries-1:0] miss_nonspec;

  // fences
  logic         [NumCores-1:0] fence_valid;
  logic         [NumCores-1:0] fence_ready;
  fence_req_t   [NumCores-1:0] fence;
  logic         [NumCores-1:0] fence_done;
  logic                        fence_event;
  logic                        bcast_room;
  logic         [NumCores-1:0] bcast_pending;
  logic      [NumClusters-1:0] fabric_synced;
  logic           [TagWidth:0] fabric_outstanding;

  // tree
  logic                        root_down_valid;
  logic                        root_down_ready;
  inv_flit_t                   root_down_flit;
  logic                        root_up_valid;
  logic                        root_up_ready;
  inv_flit_t                   root_up_flit;
  logic         [NumLeaves-1:0] leaf_valid;
  inv_flit_t    [NumLeaves-1:0] leaf_flit;
  logic         [NumLeaves-1:0] leaf_ack_valid;
  logic         [NumLeaves-1:0] leaf_ack_ready;
  inv_flit_t    [NumLeaves-1:0] leaf_ack_flit;

  // events and errors
  core_events_t [NumCores-1:0] core_events;
  logic                        err_axi_unexpected_id;
  logic                        err_axi_response;
  logic                        err_fabric_malformed;

  // core TLBs
  for (genvar c = 0; c < NumCores; c++) begin : g_core
    gdt_core_tlb #(
      .Cfg   (Cfg),
      .CoreId(c),
      .req_t (req_t),
      .rsp_t (rsp_t)
    ) u_core_tlb (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .ctrl_i          (ctrl),
      .req_valid_i     (core_req_valid_i[c]),
      .req_ready_o     (core_req_ready_o[c]),
      .req_i           (core_req_i[c]),
      .hit_valid_o     (core_hit_valid_o[c]),
      .hit_o           (core_hit_o[c]),
      .refill_valid_o  (core_refill_valid_o[c]),
      .refill_o        (core_refill_o[c]),
      .retire_ptr_i    (core_retire_ptr_i[c]),
      .squash_valid_i  (core_squash_valid_i[c]),
      .squash_idx_i    (core_squash_idx_i[c]),
      .csr_i           (core_csr_i[c]),
      .slc_req_valid_o (slc_req_valid[c]),
      .slc_req_ready_i (slc_req_ready[c]),
      .slc_req_o       (slc_req[c]),
      .slc_rsp_valid_i (slc_rsp_valid[c]),
      .slc_rsp_i       (slc_rsp[c]),
      .prm_valid_o     (prm_valid[c]),
      .prm_ready_i     (prm_ready[c]),
      .prm_o           (prm[c]),
      .wc_fill_valid_o (wc_fill_valid[c]),
      .wc_fill_ready_i (wc_fill_ready[c]),
      .wc_fill_o       (wc_fill[c]),
      .walk_req_valid_o(walk_req_valid[c]),
      .walk_req_ready_i(walk_req_ready[c]),
      .walk_req_o      (walk_req[c]),
      .walk_rsp_valid_i(walk_rsp_valid),
      .walk_rsp_i      (walk_rsp),
      .miss_live_o     (miss_live[c]),
      .miss_nonspec_o  (miss_nonspec[c]),
      .fence_valid_o   (fence_valid[c]),
      .fence_ready_i   (fence_ready[c]),
      .fence_o         (fence[c]),
      .fence_done_i    (fence_done[c]),
      .inv_valid_i     (leaf_valid[c]),
      .inv_flit_i      (leaf_flit[c]),
      .ack_valid_o     (leaf_ack_valid[c]),
      .ack_ready_i     (leaf_ack_ready[c]),
      .ack_flit_o      (leaf_ack_flit[c]),
      .events_o        (core_events[c])
    );
  end

  // slices
  logic       [NumSlices-1:0][NumCores-1:0] xbar_req_valid;
  logic       [NumSlices-1:0][NumCores-1:0] xbar_req_ready;
  slice_req_t [NumCores-1:0]                xbar_req;
  logic       [NumSlices-1:0]               xbar_rsp_valid;
  slice_rsp_t [NumSlices-1:0]               xbar_rsp;
  logic       [NumSlices-1:0][NumCores-1:0] xbar_prm_valid;
  logic       [NumSlices-1:0][NumCores-1:0] xbar_prm_ready;
  promo_t     [NumCores-1:0]                xbar_prm;

  gdt_slice_xbar #(
    .Cfg(Cfg)
  ) u_slice_xbar (
    .core_req_valid_i(slc_req_valid),
    .core_req_ready_o(slc_req_ready),
    .core_req_i      (slc_req),
    .core_rsp_valid_o(slc_rsp_valid),
    .core_rsp_o      (slc_rsp),
    .core_prm_valid_i(prm_valid),
    .core_prm_ready_o(prm_ready),
    .core_prm_i      (prm),
    .slc_req_valid_o (xbar_req_valid),
    .slc_req_ready_i (xbar_req_ready),
    .slc_req_o       (xbar_req),
    .slc_rsp_valid_i (xbar_rsp_valid),
    .slc_rsp_i       (xbar_rsp),
    .slc_prm_valid_o (xbar_prm_valid),
    .slc_prm_ready_i (xbar_prm_ready),
    .slc_prm_o       (xbar_prm)
  );

  // Sweep state is read only by the testbench's latency checks.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumSlices-1:0] sweep_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    gdt_l2_slice #(
      .Cfg    (Cfg),
      .SliceId(s)
    ) u_slice (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .ctrl_i      (ctrl),
      .lk_valid_i  (xbar_req_valid[s]),
      .lk_ready_o  (xbar_req_ready[s]),
      .lk_req_i    (xbar_req),
      .rsp_valid_o (xbar_rsp_valid[s]),
      .rsp_o       (xbar_rsp[s]),
      .prm_valid_i (xbar_prm_valid[s]),
      .prm_ready_o (xbar_prm_ready[s]),
      .prm_i       (xbar_prm),
      .inv_valid_i (leaf_valid[NumCores+s]),
      .inv_flit_i  (leaf_flit[NumCores+s]),
      .ack_valid_o (leaf_ack_valid[NumCores+s]),
      .ack_ready_i (leaf_ack_ready[NumCores+s]),
      .ack_flit_o  (leaf_ack_flit[NumCores+s]),
      .sweep_busy_o(sweep_busy[s])
    );
  end

  // walks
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
  logic [1:0]              done_pte_new;  // A and D after the update

  gdt_walk_scheduler #(
    .Cfg(Cfg)
  ) u_walk_scheduler (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .ctrl_i            (ctrl),
    .retire_ptr_i      (core_retire_ptr_i),
    .walk_req_valid_i  (walk_req_valid),
    .walk_req_ready_o  (walk_req_ready),
    .walk_req_i        (walk_req),
    .miss_live_i       (miss_live),
    .miss_nonspec_i    (miss_nonspec),
    .walk_rsp_valid_o  (walk_rsp_valid),
    .walk_rsp_o        (walk_rsp),
    .wc_fill_valid_i   (wc_fill_valid),
    .wc_fill_ready_o   (wc_fill_ready),
    .wc_fill_i         (wc_fill),
    .inv_valid_i       (leaf_valid[WalkerLeaf]),
    .inv_flit_i        (leaf_flit[WalkerLeaf]),
    .ack_valid_o       (leaf_ack_valid[WalkerLeaf]),
    .ack_ready_i       (leaf_ack_ready[WalkerLeaf]),
    .ack_flit_o        (leaf_ack_flit[WalkerLeaf]),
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
    .Cfg(Cfg)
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
    .err_unexpected_id_o(err_axi_unexpected_id),
    .err_response_o     (err_axi_response)
  );

  // shootdown
  gdt_shootdown_engine #(
    .Cfg(Cfg)
  ) u_engine (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .fence_valid_i  (fence_valid),
    .fence_ready_o  (fence_ready),
    .fence_i        (fence),
    .fence_done_o   (fence_done),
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
    .rst_ni         (rst_n),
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
    .rst_ni                 (rst_n),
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
    .core_events_i          (core_events),
    .fence_event_i          (fence_event),
    .err_axi_unexpected_id_i(err_axi_unexpected_id),
    .err_axi_response_i     (err_axi_response),
    .err_fabric_malformed_i (err_fabric_malformed),
    .fabric_synced_i        (fabric_synced),
    .fabric_outstanding_i   (fabric_outstanding)
  );

`ifndef SYNTHESIS
  // Port rules of doc/interface.rst, held from the cycle after the reset
  // synchronizer releases the ports
  localparam int unsigned NumAxiIds = 2 ** AxiIdWidth;
  localparam int unsigned RobCount = 2 ** RobIdxWidth;

  logic ar_fire;
  logic r_fire;
  logic r_read;
  logic r_atomic;
  logic r_expected;
  logic [NumAxiIds-1:0] reads_q;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic b_expected;
  logic atomic_q;
  logic [AxiIdWidth-1:0] atomic_id_q;
  logic atomic_r_q;
  logic atomic_b_q;
  logic w_swap_beat_q;
  logic signed [2:0] w_bursts_owed_q;
  logic [NumCores-1:0] accept;
  logic [NumCores-1:0][RobCount-1:0] asked_q;
  logic [ApbAddrWidth+ApbDataWidth+ApbDataWidth/8+3:0] apb_request;

  assign ar_fire     = axi_ar_valid_o && axi_ar_ready_i;
  assign r_fire      = axi_r_valid_i && axi_r_ready_o;
  assign r_read      = reads_q[axi_r_i.id];
  assign r_atomic    = atomic_q && !atomic_r_q && axi_r_i.id == atomic_id_q;
  assign r_expected  = r_read || r_atomic;
  assign aw_fire     = axi_aw_valid_o && axi_aw_ready_i;
  assign w_fire      = axi_w_valid_o && axi_w_ready_i;
  assign b_fire      = axi_b_valid_i && axi_b_ready_o;
  assign b_expected  = atomic_q && !atomic_b_q && axi_b_i.id == atomic_id_q;
  assign accept      = core_req_valid_i & core_req_ready_o;
  assign apb_request = {apb_paddr_i, apb_pwrite_i, apb_pwdata_i, apb_pstrb_i, apb_pprot_i};

  // read IDs outstanding
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else begin
      if (r_fire && r_read) reads_q[axi_r_i.id] <= 1'b0;
      if (ar_fire) reads_q[axi_ar_o.id] <= 1'b1;
    end
  end

  // AtomicCompare outstanding, from AW until both R and B are in
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      atomic_q    <= 1'b0;
      atomic_id_q <= '0;
      atomic_r_q  <= 1'b0;
      atomic_b_q  <= 1'b0;
    end else if (aw_fire) begin
      atomic_q    <= 1'b1;
      atomic_id_q <= axi_aw_o.id;
      atomic_r_q  <= 1'b0;
      atomic_b_q  <= 1'b0;
    end else begin
      if (r_fire && r_atomic) atomic_r_q <= 1'b1;
      if (b_fire && b_expected) atomic_b_q <= 1'b1;
      if ((atomic_r_q || (r_fire && r_atomic)) && (atomic_b_q || (b_fire && b_expected))) begin
        atomic_q <= 1'b0;
      end
    end
  end

  // W bursts owed: AW handshakes less last W beats, so -1 while the data
  // runs ahead of its address
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      w_swap_beat_q   <= 1'b0;
      w_bursts_owed_q <= '0;
    end else begin
      if (w_fire) w_swap_beat_q <= !axi_w_o.last;
      w_bursts_owed_q <= w_bursts_owed_q + 3'(signed'({1'b0, aw_fire})) -
                         3'(signed'({1'b0, w_fire && axi_w_o.last}));
    end
  end

  // Accepted requests still owed an answer, by ROB index. A squash and an
  // answer clear the index, an acceptance sets it.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      asked_q <= '0;
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        for (int r = 0; r < RobCount; r++) begin
          if (accept[c] && core_req_i[c].rob == rob_idx_t'(r)) begin
            asked_q[c][r] <= 1'b1;
          end else if ((core_squash_valid_i[c] && rob_squashed(
              rob_idx_t'(r), core_squash_idx_i[c], core_retire_ptr_i[c]
            )) || (core_hit_valid_o[c] && core_hit_o[c].rob == rob_idx_t'(r)) ||
              (core_refill_valid_o[c] && core_refill_o[c].rob == rob_idx_t'(r))) begin
            asked_q[c][r] <= 1'b0;
          end
        end
      end
    end
  end

  // quiet in reset
  a_quiet_in_reset :
  assert property (@(posedge clk_i)
    !rst_n |-> core_req_ready_o == '0 && core_hit_valid_o == '0 && core_refill_valid_o == '0 &&
               !axi_ar_valid_o && !axi_aw_valid_o && !axi_w_valid_o && !axi_r_ready_o &&
               !axi_b_ready_o && !fabric_tx_valid_o && !fabric_rx_ready_o && !apb_pready_o);

  // AXI channels
  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    axi_ar_valid_o && !axi_ar_ready_i |=> axi_ar_valid_o && $stable(
    axi_ar_o
  ));
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    axi_aw_valid_o && !axi_aw_ready_i |=> axi_aw_valid_o && $stable(
    axi_aw_o
  ));
  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    axi_w_valid_o && !axi_w_ready_i |=> axi_w_valid_o && $stable(
    axi_w_o
  ));
  a_ar_page_table_read :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    axi_ar_valid_o |-> axi_ar_o.len == '0 && axi_ar_o.size == 3'd3 && axi_ar_o.burst == 2'b01 &&
                       axi_ar_o.prot == 3'b001 &&
                       axi_ar_o.cache == (axi_ar_o.user[0] ? 4'b1011 : 4'b1111));
  // These two sample the reset instead of being disabled by it, because the
  // readies rise at the very edge at which the synchronizer releases it.
  a_r_ready :
  assert property (@(posedge clk_i) rst_n |-> axi_r_ready_o);
  a_b_ready :
  assert property (@(posedge clk_i) rst_n |-> axi_b_ready_o);
  a_read_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    ar_fire |-> !reads_q[axi_ar_o.id] && !(atomic_q && atomic_id_q == axi_ar_o.id) &&
                !(axi_aw_valid_o && axi_aw_o.id == axi_ar_o.id));
  a_atomic_compare :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    axi_aw_valid_o |-> axi_aw_o.atop == 6'b110001 && axi_aw_o.len == 8'd1 &&
                       axi_aw_o.size == 3'd3 && axi_aw_o.addr[2:0] == '0 &&
                       axi_aw_o.burst == (axi_aw_o.addr[3] ? 2'b10 : 2'b01) &&
                       axi_aw_o.cache == 4'b1111 && axi_aw_o.prot == 3'b001 &&
                       !axi_aw_o.lock && axi_aw_o.qos == '0 && axi_aw_o.user == '0);
  a_atomic_alone :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    aw_fire |-> !atomic_q && !reads_q[axi_aw_o.id]);
  a_w_beat :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    axi_w_valid_o |-> axi_w_o.strb == '1 && axi_w_o.user == '0 &&
                      axi_w_o.last == w_swap_beat_q);
  a_w_owed :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    axi_w_valid_o |-> w_bursts_owed_q + 3'(signed'({1'b0, axi_aw_valid_o})) == 3'sd1);
  a_w_bursts_matched :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    w_bursts_owed_q inside {-3'sd1, 3'sd0, 3'sd1});
  // A beat with nothing outstanding on its ID is dropped and sets the sticky
  // bit of ERR_STATUS two cycles later, and so does an error response.
  a_r_unexpected_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    r_fire && !r_expected |=> err_axi_unexpected_id ##1 u_regs.err_q[0]);
  a_b_unexpected_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    b_fire && !b_expected |=> err_axi_unexpected_id ##1 u_regs.err_q[0]);
  a_error_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    (r_fire && r_expected && axi_r_i.resp[1]) || (b_fire && b_expected && axi_b_i.resp[1]) |=>
      err_axi_response ##1 u_regs.err_q[1]);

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
  assert property (@(posedge clk_i) rst_n && apb_psel_i && apb_penable_i |-> apb_pready_o);
  a_apb_error_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_n)
    apb_pslverr_o |-> apb_psel_i && apb_penable_i && apb_pready_o);

  // One answer per accepted request. Fences are answered on the refill lane
  // only, and nothing answers an index that a squash of the same cycle
  // covers.
  for (genvar c = 0; c < NumCores; c++) begin : g_port_check
    a_hit_at_t2 :
    assert property (@(posedge clk_i) disable iff (!rst_n) core_hit_valid_o[c] |-> $past(
      accept[c], 2
    ) && !core_hit_o[c].fence_ack && core_hit_o[c].rob == $past(
      core_req_i[c].rob, 2
    ));
    a_hit_once :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      core_hit_valid_o[c] |-> asked_q[c][core_hit_o[c].rob] &&
                              !(core_squash_valid_i[c] &&
                                rob_squashed(
      core_hit_o[c].rob, core_squash_idx_i[c], core_retire_ptr_i[c]
    )));
    a_refill_once :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      core_refill_valid_o[c] |-> asked_q[c][core_refill_o[c].rob] &&
                                 !(core_squash_valid_i[c] &&
                                   rob_squashed(
      core_refill_o[c].rob, core_squash_idx_i[c], core_retire_ptr_i[c]
    )));
    a_lanes_apart :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      core_hit_valid_o[c] && core_refill_valid_o[c] |-> core_hit_o[c].rob != core_refill_o[c].rob);
    a_wc_fill_kind :
    assert property (@(posedge clk_i) disable iff (!rst_n)
      wc_fill_valid[c] |-> wc_fill[c].entry.kind inside {WcVs, WcG, WcGpa});
  end
`endif

endmodule
