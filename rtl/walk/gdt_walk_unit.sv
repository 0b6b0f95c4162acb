// Walk subsystem: the walk scheduler with its walk caches, the walker and the
// AXI5 master. The scheduler hands each PTE read to the walker, which returns
// the next step or the end of the walk, and every memory access leaves through
// the AXI master. The unit takes the cluster's synchronized reset.
module gdt_walk_unit
  import gdt_pkg::*;
#(
  parameter gdt_cfg_t Cfg = ReleaseCfg
) (
  input logic  clk_i,
  input logic  rst_ni,
  input ctrl_t ctrl_i,

  // cores
  input  rob_idx_t  [Cfg.NumCores-1:0]                     retire_ptr_i,
  input  logic      [Cfg.NumCores-1:0]                     walk_req_valid_i,
  output logic      [Cfg.NumCores-1:0]                     walk_req_ready_o,
  input  walk_req_t [Cfg.NumCores-1:0]                     walk_req_i,
  input  logic      [Cfg.NumCores-1:0][MaxMissEntries-1:0] miss_live_i,
  input  logic      [Cfg.NumCores-1:0][MaxMissEntries-1:0] miss_nonspec_i,
  output logic                                             walk_rsp_valid_o,
  output walk_rsp_t                                        walk_rsp_o,
  input  logic      [Cfg.NumCores-1:0]                     wc_fill_valid_i,
  output logic      [Cfg.NumCores-1:0]                     wc_fill_ready_o,
  input  wc_fill_t  [Cfg.NumCores-1:0]                     wc_fill_i,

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
  logic                    at_req_spec;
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
    .rst_ni            (rst_ni),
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
    .at_req_spec_o     (at_req_spec),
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
    .rst_ni            (rst_ni),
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
    .rst_ni             (rst_ni),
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
    .at_req_spec_i      (at_req_spec),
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


`ifndef SYNTHESIS
  // AXI5 rules of doc/interface.rst
  localparam int unsigned NumAxiIds = 2 ** AxiIdWidth;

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

  assign ar_fire    = axi_ar_valid_o && axi_ar_ready_i;
  assign r_fire     = axi_r_valid_i && axi_r_ready_o;
  assign r_read     = reads_q[axi_r_i.id];
  assign r_atomic   = atomic_q && !atomic_r_q && axi_r_i.id == atomic_id_q;
  assign r_expected = r_read || r_atomic;
  assign aw_fire    = axi_aw_valid_o && axi_aw_ready_i;
  assign w_fire     = axi_w_valid_o && axi_w_ready_i;
  assign b_fire     = axi_b_valid_i && axi_b_ready_o;
  assign b_expected = atomic_q && !atomic_b_q && axi_b_i.id == atomic_id_q;

  // read IDs outstanding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
    end else begin
      if (r_fire && r_read) reads_q[axi_r_i.id] <= 1'b0;
      if (ar_fire) reads_q[axi_ar_o.id] <= 1'b1;
    end
  end

  // AtomicCompare outstanding, from AW until both R and B are in
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_swap_beat_q   <= 1'b0;
      w_bursts_owed_q <= '0;
    end else begin
      if (w_fire) w_swap_beat_q <= !axi_w_o.last;
      w_bursts_owed_q <= w_bursts_owed_q + 3'(signed'({1'b0, aw_fire})) -
                         3'(signed'({1'b0, w_fire && axi_w_o.last}));
    end
  end

  // quiet in reset
  a_quiet_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !axi_ar_valid_o && !axi_aw_valid_o && !axi_w_valid_o && !axi_r_ready_o &&
                !axi_b_ready_o);

  // AXI channels
  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_ar_valid_o && !axi_ar_ready_i |=> axi_ar_valid_o && $stable(
    axi_ar_o
  ));
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_aw_valid_o && !axi_aw_ready_i |=> axi_aw_valid_o && $stable(
    axi_aw_o
  ));
  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_w_valid_o && !axi_w_ready_i |=> axi_w_valid_o && $stable(
    axi_w_o
  ));
  a_ar_page_table_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_ar_valid_o |-> axi_ar_o.len == '0 && axi_ar_o.size == 3'd3 && axi_ar_o.burst == 2'b01 &&
                       axi_ar_o.prot == 3'b001 &&
                       axi_ar_o.cache == (axi_ar_o.user[0] ? 4'b1011 : 4'b1111));
  // These two sample the reset instead of being disabled by it, because the
  // readies rise at the very edge at which the synchronizer releases it.
  a_r_ready :
  assert property (@(posedge clk_i) rst_ni |-> axi_r_ready_o);
  a_b_ready :
  assert property (@(posedge clk_i) rst_ni |-> axi_b_ready_o);
  a_read_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_fire |-> !reads_q[axi_ar_o.id] && !(atomic_q && atomic_id_q == axi_ar_o.id) &&
                !(axi_aw_valid_o && axi_aw_o.id == axi_ar_o.id));
  a_atomic_compare :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_aw_valid_o |-> axi_aw_o.atop == 6'b110001 && axi_aw_o.len == 8'd1 &&
                       axi_aw_o.size == 3'd3 && axi_aw_o.addr[2:0] == '0 &&
                       axi_aw_o.burst == (axi_aw_o.addr[3] ? 2'b10 : 2'b01) &&
                       axi_aw_o.cache == 4'b1111 && axi_aw_o.prot == 3'b001 &&
                       !axi_aw_o.lock && axi_aw_o.qos == '0 && axi_aw_o.user == '0);
  a_atomic_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_fire |-> !atomic_q && !reads_q[axi_aw_o.id]);
  a_w_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_w_valid_o |-> axi_w_o.strb == '1 && axi_w_o.user == '0 &&
                      axi_w_o.last == w_swap_beat_q);
  a_w_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_w_valid_o |-> w_bursts_owed_q + 3'(signed'({1'b0, axi_aw_valid_o})) == 3'sd1);
  a_w_bursts_matched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_bursts_owed_q inside {-3'sd1, 3'sd0, 3'sd1});
  // A beat with nothing outstanding on its ID is dropped and flagged in the
  // next cycle, and so is an error response.
  a_r_unexpected_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_fire && !r_expected |=> err_unexpected_id_o);
  a_b_unexpected_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_fire && !b_expected |=> err_unexpected_id_o);
  a_error_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (r_fire && r_expected && axi_r_i.resp[1]) || (b_fire && b_expected && axi_b_i.resp[1]) |=>
      err_response_o);

  // tree leaf
  a_ack_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(
    ack_flit_o
  ));

  for (genvar c = 0; c < Cfg.NumCores; c++) begin : g_fill_check
    a_wc_fill_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wc_fill_valid_i[c] |-> wc_fill_i[c].entry.kind inside {WcVs, WcG, WcGpa});
  end
`endif

endmodule
