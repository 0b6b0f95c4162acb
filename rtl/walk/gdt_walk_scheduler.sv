// Walk scheduler. It holds the walk contexts, single-stage or nested, which
// walk in parallel on one PTE step unit and one AXI read port, and it sends
// each result to all of its targets at once, one result per cycle, with the
// walk-cache entries the walk read. Requests are merged and given contexts
// in gdt_walk_alloc, the contexts and their next state live in
// gdt_walk_contexts, and gdt_walk_fence is the walker leaf of the
// invalidation tree. A walk starts from the longest prefix in the VS cache,
// and every G-stage translation it needs starts from the GPA or G cache,
// both reached through gdt_walk_cache_ports. A commit walk that stops at a
// PTE needing A or D hands an AtomicCompare to the AXI master through
// gdt_walk_atomic and walks again from the root once it is answered.
module gdt_walk_scheduler
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter gdt_cfg_t Cfg = ReleaseCfg
) (
  input  logic                                               clk_i,
  input  logic                                               rst_ni,
  input  ctrl_t                                              ctrl_i,
  input  rob_idx_t    [Cfg.NumCores-1:0]                     retire_ptr_i,
  input  logic        [Cfg.NumCores-1:0]                     walk_req_valid_i,
  output logic        [Cfg.NumCores-1:0]                     walk_req_ready_o,
  input  walk_req_t   [Cfg.NumCores-1:0]                     walk_req_i,
  input  logic        [Cfg.NumCores-1:0][MaxMissEntries-1:0] miss_live_i,
  input  logic        [Cfg.NumCores-1:0][MaxMissEntries-1:0] miss_nonspec_i,
  output logic                                               walk_rsp_valid_o,
  output walk_rsp_t                                          walk_rsp_o,
  // walk-cache fills promoted by the cores, each core in its retire order
  input  logic        [Cfg.NumCores-1:0]                     wc_fill_valid_i,
  output logic        [Cfg.NumCores-1:0]                     wc_fill_ready_o,
  input  wc_fill_t    [Cfg.NumCores-1:0]                     wc_fill_i,
  // tree leaf (the walker leaf)
  input  logic                                               inv_valid_i,
  input  inv_flit_t                                          inv_flit_i,
  output logic                                               ack_valid_o,
  input  logic                                               ack_ready_i,
  output inv_flit_t                                          ack_flit_o,
  // reads toward gdt_axi_master (present/admit)
  output logic                                               rd_req_valid_o,
  input  logic                                               rd_req_ready_i,
  output ctx_id_t                                            rd_req_ctx_o,
  output pa_t                                                rd_req_addr_o,
  output logic                                               rd_req_spec_o,
  input  logic                                               rd_rsp_valid_i,
  input  ctx_id_t                                            rd_rsp_ctx_i,
  input  logic        [AxiDataWidth-1:0]                     rd_rsp_data_i,
  input  logic                                               rd_rsp_error_i,
  // AtomicCompare toward gdt_axi_master (present/admit)
  output logic                                               at_req_valid_o,
  input  logic                                               at_req_ready_i,
  output logic                                               at_req_spec_o,
  output ctx_id_t                                            at_req_ctx_o,
  output pa_t                                                at_req_addr_o,
  output logic        [        XLEN-1:0]                     at_req_compare_o,
  output logic        [        XLEN-1:0]                     at_req_swap_o,
  input  logic                                               at_rsp_valid_i,
  input  ctx_id_t                                            at_rsp_ctx_i,
  input  logic                                               at_rsp_error_i,
  input  logic        [        XLEN-1:0]                     at_rsp_data_i,
  // steps through gdt_walker
  output logic                                               step_valid_o,
  output ctx_id_t                                            step_ctx_o,
  output logic        [        XLEN-1:0]                     step_pte_o,
  output logic                                               step_error_o,
  output walk_state_t                                        step_state_o,
  output walk_info_t                                         step_info_o,
  input  logic                                               done_valid_i,
  input  ctx_id_t                                            done_ctx_i,
  input  logic                                               done_end_i,
  input  walk_state_t                                        done_state_i,
  input  walk_end_t                                          done_result_i,
  input  logic                                               done_gleaf_valid_i,
  input  vpn_t                                               done_gleaf_page_i,
  input  logic        [  LevelWidth-1:0]                     done_gleaf_level_i,
  input  logic                                               done_fill_valid_i,
  input  wc_entry_t                                          done_fill_i,
  input  logic                                               done_atomic_i,
  input  logic        [        XLEN-1:0]                     done_pte_i,
  // A and D of the PTE with its update
  input  logic        [             1:0]                     done_pte_new_i
);

  localparam int unsigned NumCtx = Cfg.WalkContexts;
  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned CtxIdxWidth = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  typedef logic [MaxCores-1:0][MaxMissEntries-1:0] targets_t;
  typedef logic [CtxIdxWidth-1:0] ctx_idx_t;

  // ---------------------------------------------------------------------------
  // Context views
  // ---------------------------------------------------------------------------
  // ctx_valid_q is context occupancy, read by the testbench's state compare
  logic        [NumCtx-1:0] ctx_valid_q;
  logic        [NumCtx-1:0] ctx_free;
  logic        [NumCtx-1:0] ctx_lookup;
  logic        [NumCtx-1:0] ctx_issue;
  logic        [NumCtx-1:0] ctx_atomic;
  logic        [NumCtx-1:0] ctx_pending;
  logic        [NumCtx-1:0] ctx_global;
  logic        [NumCtx-1:0] ctx_look_vs;
  logic        [NumCtx-1:0] ctx_look_g;
  logic        [NumCtx-1:0] in_table;
  logic        [NumCtx-1:0] vs_used;
  logic        [NumCtx-1:0] ctx_send;
  logic        [NumCtx-1:0] ctx_drop;
  logic        [NumCtx-1:0] ctx_nested;
  targets_t    [NumCtx-1:0] ctx_targets;
  walk_req_t   [NumCtx-1:0] ctx_key;
  vpn_t        [NumCtx-1:0] ctx_vpn;
  tlb_ctx_t    [NumCtx-1:0] ctx_tags;
  walk_info_t  [NumCtx-1:0] ctx_info;
  walk_state_t [NumCtx-1:0] ctx_walk;
  walk_end_t   [NumCtx-1:0] ctx_result;
  epoch_t      [NumCtx-1:0] ctx_epoch;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) ctx_nested[c] = walk_g_translated(ctx_info[c]);
  end

  // ---------------------------------------------------------------------------
  // Fence flits
  // ---------------------------------------------------------------------------
  logic                     apply;
  epoch_t                   epoch_d;
  logic    [    NumCtx-1:0] in_scope;
  logic    [    NumCtx-1:0] record_used;
  logic    [    NumCtx-1:0] record_clear;
  logic                     gpa_cached_valid;
  ctx_id_t                  gpa_cached_ctx;
  vpn_t                     gpa_cached_page;
  logic    [LevelWidth-1:0] gpa_cached_level;

  gdt_walk_fence #(
    .Cfg(Cfg)
  ) u_fence (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .inv_valid_i          (inv_valid_i),
    .inv_flit_i           (inv_flit_i),
    .ack_valid_o          (ack_valid_o),
    .ack_ready_i          (ack_ready_i),
    .ack_flit_o           (ack_flit_o),
    .apply_o              (apply),
    .epoch_o              (epoch_d),
    .ctx_valid_i          (ctx_valid_q),
    .ctx_pending_i        (ctx_pending),
    .ctx_global_i         (ctx_global),
    .ctx_vs_used_i        (vs_used),
    .ctx_vpn_i            (ctx_vpn),
    .ctx_tags_i           (ctx_tags),
    .ctx_walk_i           (ctx_walk),
    .in_scope_o           (in_scope),
    .record_clear_i       (record_clear),
    .record_add_valid_i   (done_valid_i && done_gleaf_valid_i),
    .record_add_ctx_i     (done_ctx_i),
    .record_add_page_i    (done_gleaf_page_i),
    .record_add_level_i   (done_gleaf_level_i),
    .record_cached_valid_i(gpa_cached_valid),
    .record_cached_ctx_i  (gpa_cached_ctx),
    .record_cached_page_i (gpa_cached_page),
    .record_cached_level_i(gpa_cached_level),
    .record_used_o        (record_used)
  );

  // ---------------------------------------------------------------------------
  // Merge and allocation
  // ---------------------------------------------------------------------------
  logic    [  NumCtx-1:0]             abandon;
  logic    [NumCores-1:0][NumCtx-1:0] merge;
  logic                               alloc;
  ctx_id_t                            free_ctx;
  logic    [NumCores-1:0]             alloc_grant;

  gdt_walk_alloc #(
    .NumCores(NumCores),
    .NumCtx  (NumCtx)
  ) u_alloc (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .walk_req_valid_i(walk_req_valid_i),
    .walk_req_ready_o(walk_req_ready_o),
    .walk_req_i      (walk_req_i),
    .miss_live_i     (miss_live_i),
    .ctx_free_i      (ctx_free),
    .ctx_in_table_i  (in_table),
    .ctx_targets_i   (ctx_targets),
    .ctx_key_i       (ctx_key),
    .abandon_o       (abandon),
    .merge_o         (merge),
    .alloc_o         (alloc),
    .alloc_ctx_o     (free_ctx),
    .alloc_grant_o   (alloc_grant)
  );

  // ---------------------------------------------------------------------------
  // Walk caches
  // ---------------------------------------------------------------------------
  // answer cycles, read by the unit testbench for its hit counts
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     vs_rsp_q;
  logic                     g_rsp_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [NumCtx-1:0] vs_answer;
  logic                     vs_found;
  logic        [NumCtx-1:0] g_answer;
  logic        [NumCtx-1:0] direct;
  walk_state_t              vs_walk;
  walk_state_t              g_walk;
  logic                     vs_lookup;
  logic                     vs_ready;
  wc_entry_t                vs_probe;
  logic                     vs_mxr;
  wc_entry_t                vs_entry;
  logic                     g_lookup;
  logic                     g_ready;
  wc_entry_t                g_probe;
  logic                     g_mxr;
  logic                     g_found;
  wc_entry_t                g_entry;
  logic                     gpa_lookup;
  logic                     gpa_ready;
  wc_entry_t                gpa_probe;
  logic                     gpa_found;
  wc_entry_t                gpa_entry;
  logic                     vs_fill_offer;
  logic                     g_fill_offer;
  logic                     gpa_fill_offer;
  wc_fill_t                 fill_offer;
  logic                     fill_offer_covered;
  logic                     vs_fill_valid;
  logic                     g_fill_valid;
  logic                     gpa_fill_valid;
  wc_fill_t                 fill_q;
  wc_fill_t                 fill;
  logic                     vs_fill_ready;
  logic                     g_fill_ready;
  logic                     gpa_fill_ready;

  gdt_walk_cache_ports #(
    .NumCores(NumCores),
    .NumCtx  (NumCtx)
  ) u_cache_ports (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .scope_valid_i     (apply),
    .ctx_lookup_i      (ctx_lookup),
    .ctx_look_vs_i     (ctx_look_vs),
    .ctx_look_g_i      (ctx_look_g),
    .ctx_tags_i        (ctx_tags),
    .ctx_info_i        (ctx_info),
    .ctx_walk_i        (ctx_walk),
    .vs_rsp_o          (vs_rsp_q),
    .g_rsp_o           (g_rsp_q),
    .vs_answer_o       (vs_answer),
    .vs_walk_o         (vs_walk),
    .g_answer_o        (g_answer),
    .g_walk_o          (g_walk),
    .direct_o          (direct),
    .gpa_cached_valid_o(gpa_cached_valid),
    .gpa_cached_ctx_o  (gpa_cached_ctx),
    .gpa_cached_page_o (gpa_cached_page),
    .gpa_cached_level_o(gpa_cached_level),
    .vs_valid_o        (vs_lookup),
    .vs_ready_i        (vs_ready),
    .vs_probe_o        (vs_probe),
    .vs_mxr_o          (vs_mxr),
    .vs_hit_i          (vs_found),
    .vs_entry_i        (vs_entry),
    .g_valid_o         (g_lookup),
    .g_ready_i         (g_ready),
    .g_probe_o         (g_probe),
    .g_mxr_o           (g_mxr),
    .g_hit_i           (g_found),
    .g_entry_i         (g_entry),
    .gpa_valid_o       (gpa_lookup),
    .gpa_ready_i       (gpa_ready),
    .gpa_probe_o       (gpa_probe),
    .gpa_hit_i         (gpa_found),
    .gpa_entry_i       (gpa_entry),
    .wc_fill_valid_i   (wc_fill_valid_i),
    .wc_fill_ready_o   (wc_fill_ready_o),
    .wc_fill_i         (wc_fill_i),
    .vs_fill_valid_o   (vs_fill_offer),
    .g_fill_valid_o    (g_fill_offer),
    .gpa_fill_valid_o  (gpa_fill_offer),
    .fill_o            (fill_offer),
    .vs_fill_ready_i   (vs_fill_ready),
    .g_fill_ready_i    (g_fill_ready),
    .gpa_fill_ready_i  (gpa_fill_ready)
  );

  // Promoted fills are registered on their way to the caches, so the fill
  // arbitration and the caches' overlap compare fall in separate cycles. A
  // scope applied while a fill waits here drops it as the cache would have,
  // and the cache checks it again against the scope and epoch of the next
  // cycle.
  assign fill_offer_covered = apply && wc_scope_match(inv_flit_i.scope, fill_offer.entry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vs_fill_valid  <= 1'b0;
      g_fill_valid   <= 1'b0;
      gpa_fill_valid <= 1'b0;
    end else begin
      vs_fill_valid  <= vs_fill_offer && !fill_offer_covered;
      g_fill_valid   <= g_fill_offer && !fill_offer_covered;
      gpa_fill_valid <= gpa_fill_offer && !fill_offer_covered;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vs_fill_offer || g_fill_offer || gpa_fill_offer) fill_q <= fill_offer;
  end

  assign fill = fill_q;

  gdt_walk_cache #(
    .Entries(Cfg.VsWalkCacheEntries)
  ) u_wc_vs (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .shared_ids_i  (ctrl_i.shared_ids),
    .lookup_valid_i(vs_lookup),
    .lookup_ready_o(vs_ready),
    .lookup_probe_i(vs_probe),
    .lookup_mxr_i  (vs_mxr),
    .hit_o         (vs_found),
    .hit_entry_o   (vs_entry),
    .fill_valid_i  (vs_fill_valid),
    .fill_ready_o  (vs_fill_ready),
    .fill_i        (fill),
    .epoch_i       (epoch_d),
    .scope_valid_i (apply),
    .scope_i       (inv_flit_i.scope)
  );

  gdt_walk_cache #(
    .Entries(Cfg.GWalkCacheEntries)
  ) u_wc_g (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .shared_ids_i  (ctrl_i.shared_ids),
    .lookup_valid_i(g_lookup),
    .lookup_ready_o(g_ready),
    .lookup_probe_i(g_probe),
    .lookup_mxr_i  (g_mxr),
    .hit_o         (g_found),
    .hit_entry_o   (g_entry),
    .fill_valid_i  (g_fill_valid),
    .fill_ready_o  (g_fill_ready),
    .fill_i        (fill),
    .epoch_i       (epoch_d),
    .scope_valid_i (apply),
    .scope_i       (inv_flit_i.scope)
  );

  gdt_walk_cache #(
    .Entries(Cfg.GpaCacheEntries)
  ) u_wc_gpa (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .shared_ids_i  (ctrl_i.shared_ids),
    .lookup_valid_i(gpa_lookup),
    .lookup_ready_o(gpa_ready),
    .lookup_probe_i(gpa_probe),
    .lookup_mxr_i  (g_mxr),
    .hit_o         (gpa_found),
    .hit_entry_o   (gpa_entry),
    .fill_valid_i  (gpa_fill_valid),
    .fill_ready_o  (gpa_fill_ready),
    .fill_i        (fill),
    .epoch_i       (epoch_d),
    .scope_valid_i (apply),
    .scope_i       (inv_flit_i.scope)
  );

  // ---------------------------------------------------------------------------
  // PTE reads
  // ---------------------------------------------------------------------------
  targets_t              nonspec;
  logic     [NumCtx-1:0] issue_want;
  logic     [NumCtx-1:0] issue_grant;
  ctx_idx_t              issue_idx;
  logic     [NumCtx-1:0] ctx_spec;
  logic                  issue;

  always_comb begin
    nonspec = '0;
    for (int k = 0; k < NumCores; k++) begin
      nonspec[k] = miss_nonspec_i[k];
    end
  end

  // A read is speculative unless a target's oldest waiter is not
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      issue_want[c] = ctx_issue[c] || direct[c];
      ctx_spec[c]   = (ctx_targets[c] & nonspec) == '0;
    end
  end

  gdt_rr_arb #(
    .N(NumCtx)
  ) u_issue_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (issue_want),
    .advance_i  (issue),
    .grant_o    (issue_grant),
    .grant_idx_o(issue_idx)
  );

  // The pick ignores the abandon, which arrives late, and an abandoned pick
  // sends nothing in that cycle. The address and the speculative flag are
  // selected one-hot.
  always_comb begin
    rd_req_addr_o = '0;
    for (int c = 0; c < NumCtx; c++) begin
      if (issue_grant[c]) rd_req_addr_o = rd_req_addr_o | ctx_walk[c].addr;
    end
  end

  assign rd_req_valid_o = (issue_grant & ~abandon) != '0;
  assign rd_req_ctx_o   = ctx_id_t'(issue_idx);
  assign rd_req_spec_o  = (issue_grant & ctx_spec) != '0;
  assign issue          = rd_req_valid_o && rd_req_ready_i;

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  ctx_idx_t step_idx;

  assign step_valid_o = rd_rsp_valid_i;
  assign step_ctx_o   = rd_rsp_ctx_i;
  assign step_pte_o   = rd_rsp_data_i;
  assign step_error_o = rd_rsp_error_i;
  assign step_idx     = ctx_idx_t'(rd_rsp_ctx_i);
  assign step_state_o = ctx_walk[step_idx];
  assign step_info_o  = ctx_info[step_idx];

  // ---------------------------------------------------------------------------
  // AtomicCompare
  // ---------------------------------------------------------------------------
  logic [NumCtx-1:0] atomic_take;
  pa_t  [NumCtx-1:0] ctx_addr;
  logic [NumCtx-1:0] handed;
  logic [NumCtx-1:0] atomic_answer;
  logic              atomic_error;
  logic              atomic_match;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) ctx_addr[c] = ctx_walk[c].addr;
  end

  gdt_walk_atomic #(
    .NumCtx(NumCtx)
  ) u_atomic (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .take_i          (atomic_take),
    .pte_i           (done_pte_i),
    .ad_new_i        (done_pte_new_i),
    .want_i          (ctx_atomic),
    .abandon_i       (abandon),
    .spec_i          (ctx_spec),
    .ctx_addr_i      (ctx_addr),
    .handed_o        (handed),
    .answer_o        (atomic_answer),
    .answer_error_o  (atomic_error),
    .answer_match_o  (atomic_match),
    .at_req_valid_o  (at_req_valid_o),
    .at_req_ready_i  (at_req_ready_i),
    .at_req_spec_o   (at_req_spec_o),
    .at_req_ctx_o    (at_req_ctx_o),
    .at_req_addr_o   (at_req_addr_o),
    .at_req_compare_o(at_req_compare_o),
    .at_req_swap_o   (at_req_swap_o),
    .at_rsp_valid_i  (at_rsp_valid_i),
    .at_rsp_ctx_i    (at_rsp_ctx_i),
    .at_rsp_error_i  (at_rsp_error_i),
    .at_rsp_data_i   (at_rsp_data_i)
  );

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  logic [NumCtx-1:0] fill_take;
  logic [NumCtx-1:0] gpa_answer;
  logic [NumCtx-1:0] sent;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) gpa_answer[c] = g_answer[c] && gpa_found;
  end

  gdt_walk_results #(
    .NumCtx(NumCtx)
  ) u_results (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .clear_i         (record_clear),
    .take_i          (fill_take),
    .entry_i         (done_fill_i),
    .gpa_cached_i    (gpa_answer),
    .scope_valid_i   (apply),
    .scope_i         (inv_flit_i.scope),
    .ctx_send_i      (ctx_send),
    .ctx_drop_i      (ctx_drop),
    .ctx_nested_i    (ctx_nested),
    .ctx_targets_i   (ctx_targets),
    .ctx_vpn_i       (ctx_vpn),
    .ctx_tags_i      (ctx_tags),
    .ctx_result_i    (ctx_result),
    .ctx_epoch_i     (ctx_epoch),
    .sent_o          (sent),
    .walk_rsp_valid_o(walk_rsp_valid_o),
    .walk_rsp_o      (walk_rsp_o)
  );

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------
  gdt_walk_contexts #(
    .NumCores(NumCores),
    .NumCtx  (NumCtx)
  ) u_contexts (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ad_hardware_i    (ctrl_i.ad_hardware),
    .walk_req_i       (walk_req_i),
    .alloc_grant_i    (alloc_grant),
    .alloc_i          (alloc),
    .alloc_ctx_i      (free_ctx),
    .merge_i          (merge),
    .abandon_i        (abandon),
    .vs_answer_i      (vs_answer),
    .vs_found_i       (vs_found),
    .vs_walk_i        (vs_walk),
    .g_answer_i       (g_answer),
    .g_walk_i         (g_walk),
    .apply_i          (apply),
    .epoch_i          (epoch_d),
    .in_scope_i       (in_scope),
    .issue_i          (issue),
    .issue_grant_i    (issue_grant),
    .step_valid_i     (rd_rsp_valid_i),
    .step_ctx_i       (rd_rsp_ctx_i),
    .done_valid_i     (done_valid_i),
    .done_ctx_i       (done_ctx_i),
    .done_end_i       (done_end_i),
    .done_state_i     (done_state_i),
    .done_result_i    (done_result_i),
    .done_fill_valid_i(done_fill_valid_i),
    .done_atomic_i    (done_atomic_i),
    .handed_i         (handed),
    .atomic_answer_i  (atomic_answer),
    .atomic_error_i   (atomic_error),
    .atomic_match_i   (atomic_match),
    .atomic_take_o    (atomic_take),
    .sent_i           (sent),
    .fill_take_o      (fill_take),
    .record_clear_o   (record_clear),
    .ctx_valid_o      (ctx_valid_q),
    .ctx_free_o       (ctx_free),
    .ctx_lookup_o     (ctx_lookup),
    .ctx_issue_o      (ctx_issue),
    .ctx_atomic_o     (ctx_atomic),
    .ctx_pending_o    (ctx_pending),
    .ctx_global_o     (ctx_global),
    .ctx_look_vs_o    (ctx_look_vs),
    .ctx_look_g_o     (ctx_look_g),
    .ctx_in_table_o   (in_table),
    .ctx_vs_used_o    (vs_used),
    .ctx_send_o       (ctx_send),
    .ctx_drop_o       (ctx_drop),
    .ctx_targets_o    (ctx_targets),
    .ctx_key_o        (ctx_key),
    .ctx_vpn_o        (ctx_vpn),
    .ctx_tags_o       (ctx_tags),
    .ctx_info_o       (ctx_info),
    .ctx_walk_o       (ctx_walk),
    .ctx_result_o     (ctx_result),
    .ctx_epoch_o      (ctx_epoch)
  );

  // other units' controls, and the retire pointer, which the miss handlers judge
  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i, retire_ptr_i};

`ifndef SYNTHESIS
  a_read_or_atomic :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rd_rsp_valid_i && at_rsp_valid_i && (rd_rsp_ctx_i == at_rsp_ctx_i)));
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_check
    a_record_guest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_q[c] && record_used[c] |-> ctx_tags[c].virt && ctx_nested[c]);
  end
  a_quiet_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> walk_req_ready_o == '0 && !walk_rsp_valid_o && !ack_valid_o &&
                wc_fill_ready_o == '0);
`endif

endmodule
