// Gooding-TLB cluster top: four core TLBs, the slice crossbar and four L2
// slices, the walk unit with its AXI5 master, and the shootdown unit with the
// invalidation tree, fabric port, register block and reset synchronizer.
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

  logic rst_n;
  ctrl_t ctrl;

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

  // tree leaves
  logic         [NumLeaves-2:0] leaf_valid;
  inv_flit_t    [NumLeaves-2:0] leaf_flit;
  logic         [NumLeaves-2:0] leaf_ack_valid;
  logic         [NumLeaves-2:0] leaf_ack_ready;
  inv_flit_t    [NumLeaves-2:0] leaf_ack_flit;

  // events and errors
  core_events_t [NumCores-1:0] core_events;
  logic                        err_axi_unexpected_id;
  logic                        err_axi_response;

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
  gdt_walk_unit #(
    .Cfg(Cfg)
  ) u_walk (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .ctrl_i             (ctrl),
    .retire_ptr_i       (core_retire_ptr_i),
    .walk_req_valid_i   (walk_req_valid),
    .walk_req_ready_o   (walk_req_ready),
    .walk_req_i         (walk_req),
    .miss_live_i        (miss_live),
    .miss_nonspec_i     (miss_nonspec),
    .walk_rsp_valid_o   (walk_rsp_valid),
    .walk_rsp_o         (walk_rsp),
    .wc_fill_valid_i    (wc_fill_valid),
    .wc_fill_ready_o    (wc_fill_ready),
    .wc_fill_i          (wc_fill),
    .inv_valid_i        (leaf_valid[WalkerLeaf]),
    .inv_flit_i         (leaf_flit[WalkerLeaf]),
    .ack_valid_o        (leaf_ack_valid[WalkerLeaf]),
    .ack_ready_i        (leaf_ack_ready[WalkerLeaf]),
    .ack_flit_o         (leaf_ack_flit[WalkerLeaf]),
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

  // shootdown, registers and reset
  gdt_shootdown_unit #(
    .Cfg(Cfg)
  ) u_shootdown (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .cluster_id_i           (cluster_id_i),
    .rst_no                 (rst_n),
    .ctrl_o                 (ctrl),
    .fence_valid_i          (fence_valid),
    .fence_ready_o          (fence_ready),
    .fence_i                (fence),
    .fence_done_o           (fence_done),
    .leaf_valid_o           (leaf_valid),
    .leaf_flit_o            (leaf_flit),
    .leaf_ack_valid_i       (leaf_ack_valid),
    .leaf_ack_ready_o       (leaf_ack_ready),
    .leaf_ack_flit_i        (leaf_ack_flit),
    .core_events_i          (core_events),
    .err_axi_unexpected_id_i(err_axi_unexpected_id),
    .err_axi_response_i     (err_axi_response),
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

`ifndef SYNTHESIS
  // Port rules of doc/interface.rst, held from the cycle after the reset
  // synchronizer releases the ports. The AXI rules sit in the walk unit, and
  // the fabric and APB rules in the shootdown unit.
  localparam int unsigned RobCount = 2 ** RobIdxWidth;

  logic [NumCores-1:0] accept;
  logic [NumCores-1:0][RobCount-1:0] asked_q;

  assign accept = core_req_valid_i & core_req_ready_o;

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

  // Quiet in reset. The APB and fabric ports are checked in the shootdown
  // unit against their own port reset.
  a_quiet_in_reset :
  assert property (@(posedge clk_i)
    !rst_n |-> core_req_ready_o == '0 && core_hit_valid_o == '0 && core_refill_valid_o == '0 &&
               !axi_ar_valid_o && !axi_aw_valid_o && !axi_w_valid_o && !axi_r_ready_o &&
               !axi_b_ready_o);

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
  end
`endif

endmodule
