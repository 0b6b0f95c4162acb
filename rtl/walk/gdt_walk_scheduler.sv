// Walk scheduler. It holds the walk contexts, single-stage or nested, which
// walk in parallel on one PTE step unit and one AXI read port, and it sends
// each result to all of its targets at once, one result per cycle, with the
// walk-cache entries the walk read. Requests are merged and given contexts
// in gdt_walk_alloc, and gdt_walk_fence is the walker leaf of the
// invalidation tree. A walk starts from the longest prefix in the VS cache,
// and every G-stage translation it needs starts from the GPA or G cache,
// both reached through gdt_walk_cache_ports. A commit walk that stops at a
// PTE needing A or D hands an AtomicCompare to the AXI master through
// gdt_walk_atomic and walks again from the root once it is answered.
module gdt_walk_scheduler
  import gdt_pkg::*;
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
    input  logic        [        XLEN-1:0]                     done_pte_new_i
);

  localparam int unsigned NumCtx = Cfg.WalkContexts;
  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned CtxIdxWidth = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  typedef logic [MaxCores-1:0][MaxMissEntries-1:0] targets_t;
  typedef logic [CtxIdxWidth-1:0] ctx_idx_t;

  // Lookup: waits for a walk-cache answer. Issue: waits for its next PTE
  // read. Busy: read or step outstanding. Done: holds a result to send.
  // Atomic: waits to hand over an AtomicCompare. AtomicBusy: one is
  // outstanding.
  typedef enum logic [2:0] {
    CtxFree,
    CtxIssue,
    CtxBusy,
    CtxDone,
    CtxLookup,
    CtxAtomic,
    CtxAtomicBusy
  } ctx_state_e;

  typedef struct packed {
    vpn_t     vpn;
    tlb_ctx_t ctx;
    logic     shared_ids;
    logic     needs_d;
    logic     g_mxr;
  } walk_key_t;

  typedef struct packed {
    logic [3:0] mode;
    ppn_t       root_ppn;
    logic [3:0] g_mode;
    ppn_t       g_root_ppn;
  } walk_modes_t;

  // the requester a commit walk may update A and D for
  typedef struct packed {
    logic    ad;
    logic    commit;
    access_e access;
    priv_e   priv;
    logic    sum;
    logic    mxr;
  } walk_access_t;

  // control part of a context, reset
  typedef struct packed {
    ctx_state_e state;
    logic       abandoned;  // out of the merge table, result discarded
    logic       restart;    // a fence hit it while busy
    logic       drop;       // dropped result still to send
    logic       fenced;     // a fence hit its finished result
    logic       look_vs;    // VS cache lookup still to make
    logic       look_g;     // GPA and G cache lookup still to make
    logic       vs_cached;  // a guest walk that started from a VS cache entry
    targets_t   targets;
  } ctx_ctrl_t;

  // Data part of a context, valid while the state says so. Once done, walk
  // keeps the state of the last step, so its VS level bounds the result.
  typedef struct packed {
    walk_key_t    key;
    walk_modes_t  modes;
    walk_access_t access;
    walk_state_t  walk;
    walk_end_t   result;
    epoch_t      epoch;
  } ctx_data_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // shared_ids takes no part in the walk itself
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic walk_info_t info_of(walk_key_t key, walk_modes_t modes,
                                         walk_access_t access);
    walk_info_t info;
    info.vpn        = key.vpn;
    info.virt       = key.ctx.virt;
    info.needs_d    = key.needs_d;
    info.mode       = modes.mode;
    info.root_ppn   = modes.root_ppn;
    info.g_mode     = modes.g_mode;
    info.g_root_ppn = modes.g_root_ppn;
    info.g_mxr      = key.g_mxr;
    info.ad         = access.ad;
    info.commit     = access.commit;
    info.access     = access.access;
    info.priv       = access.priv;
    info.sum        = access.sum;
    info.mxr        = access.mxr;
    return info;
  endfunction

  // Lookups a walk makes before its first read: the VS cache for its VPN,
  // and the GPA and G caches for the first guest physical page it translates
  function automatic logic [1:0] start_looks(walk_info_t info);
    walk_state_t start;
    start = walk_start(info);
    return {info.mode != SatpBare, start.g_stage};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  ctx_ctrl_t              ctrl_q      [NumCtx];
  ctx_ctrl_t              ctrl_d      [NumCtx];
  ctx_data_t              data_q      [NumCtx];
  ctx_data_t              data_d      [NumCtx];

  // Context occupancy, a view of ctrl_q for the testbench's state compare
  logic      [NumCtx-1:0] ctx_valid_q;

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      ctx_valid_q[c] = ctrl_q[c].state != CtxFree;
    end
  end

  // ---------------------------------------------------------------------------
  // Context views
  // ---------------------------------------------------------------------------
  logic        [NumCtx-1:0] ctx_free;
  logic        [NumCtx-1:0] ctx_lookup;
  logic        [NumCtx-1:0] ctx_pending;
  logic        [NumCtx-1:0] ctx_global;
  logic        [NumCtx-1:0] ctx_look_vs;
  logic        [NumCtx-1:0] ctx_look_g;
  logic        [NumCtx-1:0] in_table;
  logic        [NumCtx-1:0] vs_used;
  targets_t    [NumCtx-1:0] ctx_targets;
  walk_req_t   [NumCtx-1:0] ctx_key;
  vpn_t        [NumCtx-1:0] ctx_vpn;
  tlb_ctx_t    [NumCtx-1:0] ctx_tags;
  walk_info_t  [NumCtx-1:0] ctx_info;
  walk_state_t [NumCtx-1:0] ctx_walk;
  logic        [NumCtx-1:0] issue_grant;
  logic                     issue;
  logic        [NumCtx-1:0] vs_answer;
  logic                     vs_found;

  // A walk leaves the merge table in the cycle it is abandoned, so a request
  // presented in that cycle takes a new context instead of joining it. A
  // guest walk that took a VS cache entry is hit by every scope by guest
  // physical address of its VMID, because the scope cleans every such entry.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ctx_free[c] = ctrl_q[c].state == CtxFree;
      ctx_lookup[c] = ctrl_q[c].state == CtxLookup;
      ctx_pending[c] = (ctrl_q[c].state inside {CtxBusy, CtxLookup}) || (issue && issue_grant[c]);
      ctx_global[c] = (ctrl_q[c].state == CtxDone) && data_q[c].result.g;
      ctx_look_vs[c] = ctrl_q[c].look_vs;
      ctx_look_g[c] = ctrl_q[c].look_g;
      in_table[c] = (ctrl_q[c].state inside {CtxLookup, CtxIssue, CtxBusy, CtxAtomic, CtxAtomicBusy}) &&
                    !ctrl_q[c].abandoned;
      vs_used[c] = ctrl_q[c].vs_cached || (vs_answer[c] && vs_found);
      ctx_targets[c] = ctrl_q[c].targets;
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ctx_vpn[c]            = data_q[c].key.vpn;
      ctx_tags[c]           = data_q[c].key.ctx;
      ctx_info[c]           = info_of(data_q[c].key, data_q[c].modes, data_q[c].access);
      ctx_walk[c]           = data_q[c].walk;

      ctx_key[c]            = '0;
      ctx_key[c].vpn        = data_q[c].key.vpn;
      ctx_key[c].ctx        = data_q[c].key.ctx;
      ctx_key[c].shared_ids = data_q[c].key.shared_ids;
      ctx_key[c].needs_d    = data_q[c].key.needs_d;
      ctx_key[c].g_mxr      = data_q[c].key.g_mxr;
      ctx_key[c].commit     = data_q[c].access.commit;
    end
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
  logic        [  NumCtx-1:0]             abandon;
  logic        [NumCores-1:0][NumCtx-1:0] merge;
  logic                                   alloc;
  ctx_id_t                                free_ctx;
  logic        [NumCores-1:0]             alloc_grant;
  walk_key_t                              alloc_key;
  walk_modes_t                            alloc_modes;
  walk_access_t                           alloc_access;
  logic                                   alloc_ends;
  logic        [         1:0]             alloc_looks;
  walk_state_t                            alloc_walk;
  walk_end_t                              alloc_result;
  targets_t                               alloc_target;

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

  // Start of a new walk. Every core's request is decoded ahead of the
  // allocation, and the one-hot grant picks one, so the walk start logic
  // stays off the path through the merge compare and the age order.
  // Refused modes, a vsatp root beyond the guest physical width and the
  // Bare-Bare guest end before any read.
  always_comb begin
    alloc_key    = '0;
    alloc_modes  = '0;
    alloc_access = '0;
    alloc_ends   = 1'b0;
    alloc_looks  = '0;
    alloc_walk   = '0;
    alloc_result = '0;
    alloc_target = '0;
    for (int k = 0; k < NumCores; k++) begin
      walk_key_t   key;
      walk_modes_t  modes;
      walk_access_t access;
      walk_info_t   info;
      key.vpn          = walk_req_i[k].vpn;
      key.ctx          = walk_req_i[k].ctx;
      key.shared_ids   = walk_req_i[k].shared_ids;
      key.needs_d      = walk_req_i[k].needs_d;
      key.g_mxr        = walk_req_i[k].g_mxr;
      modes.mode       = walk_req_i[k].mode;
      modes.root_ppn   = walk_req_i[k].root_ppn;
      modes.g_mode     = walk_req_i[k].g_mode;
      modes.g_root_ppn = walk_req_i[k].g_root_ppn;
      access.ad        = ctrl_i.ad_hardware;
      access.commit    = walk_req_i[k].commit;
      access.access    = walk_req_i[k].access;
      access.priv      = walk_req_i[k].priv;
      access.sum       = walk_req_i[k].sum;
      access.mxr       = walk_req_i[k].mxr;
      info             = info_of(key, modes, access);
      if (alloc_grant[k]) begin
        alloc_key    = walk_key_t'(alloc_key | key);
        alloc_modes  = walk_modes_t'(alloc_modes | modes);
        alloc_access = walk_access_t'(alloc_access | access);
        alloc_ends   = alloc_ends | walk_start_ends(info);
        alloc_looks  = alloc_looks | start_looks(info);
        alloc_walk   = walk_state_t'(alloc_walk | walk_start(info));
        alloc_result = walk_end_t'(alloc_result | walk_start_result(info));
      end
      if (alloc_grant[k]) alloc_target[walk_req_i[k].core][walk_req_i[k].miss] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Walk caches
  // ---------------------------------------------------------------------------
  // answer cycles, read by the unit testbench for its hit counts
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     vs_rsp_q;
  logic                     g_rsp_q;
  /* verilator lint_on UNUSEDSIGNAL */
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
  ctx_idx_t              issue_idx;

  always_comb begin
    nonspec = '0;
    for (int k = 0; k < NumCores; k++) begin
      nonspec[k] = miss_nonspec_i[k];
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      issue_want[c] = ((ctrl_q[c].state == CtxIssue) || direct[c]) && !abandon[c];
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

  // A read is speculative unless a target's oldest waiter is not
  assign rd_req_valid_o = issue_want != '0;
  assign rd_req_ctx_o   = ctx_id_t'(issue_idx);
  assign rd_req_addr_o  = data_q[issue_idx].walk.addr;
  assign rd_req_spec_o  = (ctrl_q[issue_idx].targets & nonspec) == '0;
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
  assign step_state_o = data_q[step_idx].walk;
  assign step_info_o  = ctx_info[step_idx];

  // ---------------------------------------------------------------------------
  // AtomicCompare
  // ---------------------------------------------------------------------------
  logic [NumCtx-1:0] atomic_take;
  logic [NumCtx-1:0] atomic_want;
  pa_t  [NumCtx-1:0] ctx_addr;
  logic [NumCtx-1:0] handed;
  logic [NumCtx-1:0] atomic_answer;
  logic              atomic_error;

  // An abandoned context never hands its AtomicCompare over
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      atomic_want[c] = (ctrl_q[c].state == CtxAtomic) && !abandon[c];
      ctx_addr[c]    = data_q[c].walk.addr;
    end
  end

  gdt_walk_atomic #(
      .NumCtx(NumCtx)
  ) u_atomic (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .take_i          (atomic_take),
      .pte_i           (done_pte_i),
      .pte_new_i       (done_pte_new_i),
      .want_i          (atomic_want),
      .ctx_addr_i      (ctx_addr),
      .handed_o        (handed),
      .answer_o        (atomic_answer),
      .answer_error_o  (atomic_error),
      .at_req_valid_o  (at_req_valid_o),
      .at_req_ready_i  (at_req_ready_i),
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
  logic      [NumCtx-1:0] fill_take;
  logic      [NumCtx-1:0] gpa_answer;
  logic      [NumCtx-1:0] ctx_send;
  logic      [NumCtx-1:0] ctx_drop;
  logic      [NumCtx-1:0] ctx_nested;
  walk_end_t [NumCtx-1:0] ctx_result;
  epoch_t    [NumCtx-1:0] ctx_epoch;
  logic      [NumCtx-1:0] sent;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      gpa_answer[c] = g_answer[c] && gpa_found;
      ctx_send[c]   = (ctrl_q[c].state == CtxDone) || ctrl_q[c].drop;
      ctx_drop[c]   = ctrl_q[c].drop;
      ctx_nested[c] = walk_g_translated(ctx_info[c]);
      ctx_result[c] = data_q[c].result;
      ctx_epoch[c]  = data_q[c].epoch;
    end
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
  // Context next state
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic       done;
      logic       drop_left;
      logic       from_root;
      walk_info_t info;

      ctrl_d[c]       = ctrl_q[c];
      data_d[c]       = data_q[c];
      info            = ctx_info[c];
      record_clear[c] = 1'b0;
      fill_take[c]    = 1'b0;
      atomic_take[c]  = 1'b0;
      from_root       = 1'b0;
      done            = done_valid_i && (done_ctx_i == ctx_id_t'(c));
      drop_left       = ctrl_q[c].drop && !sent[c];

      // merges
      for (int k = 0; k < NumCores; k++) begin
        if (merge[k][c]) ctrl_d[c].targets[walk_req_i[k].core][walk_req_i[k].miss] = 1'b1;
      end

      // result sent
      if (sent[c]) begin
        ctrl_d[c].drop = 1'b0;
        if (ctrl_q[c].state == CtxDone) ctrl_d[c].state = CtxFree;
      end

      // walk-cache answers
      if (vs_answer[c]) begin
        data_d[c].walk      = vs_walk;
        ctrl_d[c].look_vs   = 1'b0;
        ctrl_d[c].look_g    = vs_found ? walk_g_translated(info) : ctrl_q[c].look_g;
        ctrl_d[c].vs_cached = ctrl_q[c].vs_cached || (vs_found && info.virt);
        ctrl_d[c].state     = ctrl_d[c].look_g ? CtxLookup : CtxIssue;
      end
      if (g_answer[c]) begin
        data_d[c].walk   = g_walk;
        ctrl_d[c].look_g = 1'b0;
        ctrl_d[c].state  = CtxIssue;
      end

      // Fences. A busy walk restarts when its outstanding step returns. A
      // finished result that a scope covers keeps its epoch from then on, so
      // the receiver drops it even after later scopes miss it. Other
      // finished results move to the new epoch.
      if (in_scope[c] && (ctrl_q[c].state == CtxDone)) ctrl_d[c].fenced = 1'b1;
      // An AtomicCompare not yet handed over is dropped with the walk.
      if (in_scope[c]) begin
        if ((ctrl_q[c].state inside {CtxIssue, CtxLookup}) ||
            ((ctrl_q[c].state == CtxAtomic) && !handed[c])) begin
          {ctrl_d[c].look_vs, ctrl_d[c].look_g} = start_looks(info);
          ctrl_d[c].state                       = CtxLookup;
          ctrl_d[c].vs_cached                   = 1'b0;
          data_d[c].walk                        = walk_start(info);
          record_clear[c]                       = 1'b1;
        end
        if ((ctrl_q[c].state inside {CtxBusy, CtxAtomicBusy}) || (issue && issue_grant[c]) ||
            handed[c]) begin
          ctrl_d[c].restart = 1'b1;
        end
      end else if (apply && (ctrl_q[c].state == CtxDone) && !ctrl_q[c].drop &&
                   !ctrl_q[c].fenced) begin
        data_d[c].epoch = epoch_d;
      end

      // PTE read or AtomicCompare handed to the AXI master
      if (issue && issue_grant[c]) ctrl_d[c].state = CtxBusy;
      if (handed[c]) ctrl_d[c].state = CtxAtomicBusy;

      // abandon
      if (abandon[c]) begin
        ctrl_d[c].abandoned = 1'b1;
        ctrl_d[c].drop      = 1'b1;
        data_d[c].epoch     = epoch_d;
        if (ctrl_q[c].state inside {CtxIssue, CtxLookup, CtxAtomic}) ctrl_d[c].state = CtxDone;
      end

      // step outcome
      if (done) begin
        if (ctrl_q[c].abandoned || abandon[c]) begin
          ctrl_d[c].state = (drop_left || abandon[c]) ? CtxDone : CtxFree;
        end else if (ctrl_q[c].restart || in_scope[c]) begin
          from_root = 1'b1;
        end else if (done_atomic_i) begin
          ctrl_d[c].state = CtxAtomic;
          data_d[c].walk  = done_state_i;
          atomic_take[c]  = 1'b1;
        end else if (done_end_i) begin
          ctrl_d[c].state  = CtxDone;
          data_d[c].result = done_result_i;
          data_d[c].epoch  = epoch_d;
        end else begin
          // a G-stage translation starts from the GPA and G caches
          ctrl_d[c].look_g = done_state_i.g_stage && !data_q[c].walk.g_stage;
          ctrl_d[c].state  = ctrl_d[c].look_g ? CtxLookup : CtxIssue;
          data_d[c].walk   = done_state_i;
          fill_take[c]     = done_fill_valid_i;
        end
      end

      // AtomicCompare answered. The walk starts again from the root whether
      // the compare matched or not, and an error ends it.
      if (atomic_answer[c]) begin
        if (ctrl_q[c].abandoned || abandon[c]) begin
          ctrl_d[c].state = (drop_left || abandon[c]) ? CtxDone : CtxFree;
        end else if (atomic_error) begin
          ctrl_d[c].state        = CtxDone;
          ctrl_d[c].restart      = 1'b0;
          data_d[c].result       = '0;
          data_d[c].result.fault = 1'b1;
          data_d[c].result.cause = CauseLoadAccess;
          data_d[c].epoch        = epoch_d;
        end else begin
          from_root = 1'b1;
        end
      end

      // walk from the root
      if (from_root) begin
        {ctrl_d[c].look_vs, ctrl_d[c].look_g} = start_looks(info);
        ctrl_d[c].state                       = CtxLookup;
        ctrl_d[c].restart                     = 1'b0;
        ctrl_d[c].vs_cached                   = 1'b0;
        data_d[c].walk                        = walk_start(info);
        record_clear[c]                       = 1'b1;
      end

      // Allocation. The data of a free context means nothing, so the next
      // free one loads the granted request in every cycle, and only the
      // control part waits for the merge compare.
      if (ctx_free[c] && (free_ctx == ctx_id_t'(c))) begin
        data_d[c].key    = alloc_key;
        data_d[c].modes  = alloc_modes;
        data_d[c].access = alloc_access;
        data_d[c].walk   = alloc_walk;
        data_d[c].result = alloc_result;
        data_d[c].epoch  = epoch_d;
      end
      if (alloc && (free_ctx == ctx_id_t'(c))) begin
        ctrl_d[c] = '0;
        {ctrl_d[c].look_vs, ctrl_d[c].look_g} = alloc_looks;
        ctrl_d[c].state = alloc_ends ? CtxDone : CtxLookup;
        ctrl_d[c].targets = alloc_target;
        record_clear[c] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCtx; c++) ctrl_q[c] <= '0;
    end else begin
      ctrl_q <= ctrl_d;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= data_d;
  end

  // other units' controls, and the retire pointer, which the miss handlers judge
  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i, retire_ptr_i};

`ifndef SYNTHESIS
  a_step_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_valid_i |-> ctrl_q[step_idx].state == CtxBusy);
  a_done_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_i |-> ctrl_q[ctx_idx_t'(done_ctx_i)].state == CtxBusy);
  a_atomic_answer_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    at_rsp_valid_i |-> ctrl_q[ctx_idx_t'(at_rsp_ctx_i)].state == CtxAtomicBusy);
  a_read_or_atomic :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rd_rsp_valid_i && at_rsp_valid_i && (rd_rsp_ctx_i == at_rsp_ctx_i)));
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc |-> ctrl_q[ctx_idx_t'(free_ctx)].state == CtxFree);

  // reads since the walk started or restarted
  // A commit walk that translates a VS leaf's table page for a store makes
  // four G-stage reads more and reads the leaf again.
  localparam int unsigned CommitReadLimit = NestedReadLimit + 5;
  localparam int unsigned ReadCountWidth = $clog2(CommitReadLimit + 2);
  localparam logic [ReadCountWidth-1:0] ReadLimit = ReadCountWidth'(NestedReadLimit);
  localparam logic [ReadCountWidth-1:0] CommitLimit = ReadCountWidth'(CommitReadLimit);

  logic [ReadCountWidth-1:0] reads_q[NumCtx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCtx; c++) reads_q[c] <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (record_clear[c]) reads_q[c] <= '0;
        else if (issue && issue_grant[c] && (reads_q[c] <= CommitLimit)) begin
          reads_q[c] <= reads_q[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_check
    a_read_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_q[c] |-> reads_q[c] <= (data_q[c].access.commit ? CommitLimit : ReadLimit));
    a_atomic_commit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      handed[c] |-> data_q[c].access.commit && data_q[c].access.ad);
    a_commit_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_q[c] && data_q[c].access.commit |-> $onehot(ctrl_q[c].targets));
    a_atomic_from_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ctrl_q[c].state != CtxAtomic) && !(done_valid_i && done_atomic_i && (done_ctx_i == ctx_id_t'(c)))
      |=> ctrl_q[c].state != CtxAtomic);
    a_record_guest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_q[c] && record_used[c] |-> data_q[c].key.ctx.virt && ctx_nested[c]);
    a_single_stage_walk :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ctrl_q[c].state inside {CtxLookup, CtxIssue, CtxBusy}) && !data_q[c].key.ctx.virt |->
      !data_q[c].walk.g_stage);
    // a finished guest leaf passed the G-stage A and U checks, so its gperm
    // allows a read or a fetch, and a single-stage leaf has none
    a_guest_leaf :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ctrl_q[c].state == CtxDone) && !ctrl_q[c].abandoned && !data_q[c].result.fault &&
      !data_q[c].result.update |->
      data_q[c].result.perm.a &&
      (data_q[c].key.ctx.virt ? (data_q[c].result.gperm.r || data_q[c].result.gperm.x)
                              : (data_q[c].result.gperm == '0) && !data_q[c].result.vs_bare));
    a_looking :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_q[c].state == CtxLookup |-> ctrl_q[c].look_vs || ctrl_q[c].look_g);
    a_guest_gpa :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ctrl_q[c].state == CtxDone) && !ctrl_q[c].abandoned && !data_q[c].key.ctx.virt |->
      (data_q[c].result.gpa == '0) && !data_q[c].result.implicit);
  end
  a_quiet_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> walk_req_ready_o == '0 && !walk_rsp_valid_o && !ack_valid_o &&
                wc_fill_ready_o == '0);
`endif

endmodule
