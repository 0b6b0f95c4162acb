// Walk scheduler. It holds the walk contexts, single-stage or nested, which
// walk in parallel and share one PTE step unit, the three walk caches and one
// AXI read port. A request that matches a walk in flight (same 4 KiB VPN,
// translation context and needs-D) joins that walk's targets, and otherwise
// the oldest presenting request takes a free context. A walk starts from the
// longest prefix in the VS cache, and every G-stage translation it needs
// starts from the GPA or G cache. Every result goes to all of its targets at
// once, one result per cycle, with the walk-cache entries it read. As the
// walker leaf of the invalidation tree, it cleans the caches, restarts the
// walks a fence covers (by VA, or by the guest physical pages a nested walk
// has used) and abandons walks that no live miss entry waits for.
module gdt_walk_scheduler
  import gdt_pkg::*;
#(
    parameter gdt_cfg_t Cfg = ReleaseCfg
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  ctrl_t                                            ctrl_i,
    input  rob_idx_t  [Cfg.NumCores-1:0]                     retire_ptr_i,
    input  logic      [Cfg.NumCores-1:0]                     walk_req_valid_i,
    output logic      [Cfg.NumCores-1:0]                     walk_req_ready_o,
    input  walk_req_t [Cfg.NumCores-1:0]                     walk_req_i,
    input  logic      [Cfg.NumCores-1:0][MaxMissEntries-1:0] miss_live_i,
    input  logic      [Cfg.NumCores-1:0][MaxMissEntries-1:0] miss_nonspec_i,
    output logic                                             walk_rsp_valid_o,
    output walk_rsp_t                                        walk_rsp_o,
    // walk-cache fills promoted by the cores, each core in its retire order
    input  logic      [Cfg.NumCores-1:0]                     wc_fill_valid_i,
    output logic      [Cfg.NumCores-1:0]                     wc_fill_ready_o,
    input  wc_fill_t  [Cfg.NumCores-1:0]                     wc_fill_i,
    // tree leaf (the walker leaf)
    input  logic                                             inv_valid_i,
    input  inv_flit_t                                        inv_flit_i,
    output logic                                             ack_valid_o,
    input  logic                                             ack_ready_i,
    output inv_flit_t                                        ack_flit_o,
    // reads toward gdt_axi_master (present/admit)
    output logic                                             rd_req_valid_o,
    input  logic                                             rd_req_ready_i,
    output ctx_id_t                                          rd_req_ctx_o,
    output pa_t                                              rd_req_addr_o,
    output logic                                             rd_req_spec_o,
    input  logic                                             rd_rsp_valid_i,
    input  ctx_id_t                                          rd_rsp_ctx_i,
    input  logic      [AxiDataWidth-1:0]                     rd_rsp_data_i,
    input  logic                                             rd_rsp_error_i,
    // steps through gdt_walker
    output logic                                             step_valid_o,
    output ctx_id_t                                          step_ctx_o,
    output logic      [        XLEN-1:0]                     step_pte_o,
    output logic                                             step_error_o,
    output walk_state_t                                      step_state_o,
    output walk_info_t                                       step_info_o,
    input  logic                                             done_valid_i,
    input  ctx_id_t                                          done_ctx_i,
    input  logic                                             done_end_i,
    input  walk_state_t                                      done_state_i,
    input  walk_end_t                                        done_result_i,
    input  logic                                             done_gleaf_valid_i,
    input  vpn_t                                             done_gleaf_page_i,
    input  logic      [  LevelWidth-1:0]                     done_gleaf_level_i,
    input  logic                                             done_fill_valid_i,
    input  wc_entry_t                                        done_fill_i
);

  localparam int unsigned NumCtx = Cfg.WalkContexts;
  localparam int unsigned NumCores = Cfg.NumCores;
  // VS-stage table pages of an Sv48 walk and its final page
  localparam int unsigned GpaSlots = 5;
  localparam int unsigned CoreIdxWidth = (NumCores > 1) ? $clog2(NumCores) : 1;
  localparam int unsigned CtxIdxWidth = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned AckCountWidth = 2;

  typedef logic [MaxCores-1:0][MaxMissEntries-1:0] targets_t;
  typedef logic [CtxIdxWidth-1:0] ctx_idx_t;

  // Lookup: waits for a walk-cache answer. Issue: waits for its next PTE
  // read. Busy: read or step outstanding. Done: holds a result to send.
  typedef enum logic [2:0] {
    CtxFree,
    CtxIssue,
    CtxBusy,
    CtxDone,
    CtxLookup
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
    logic [WalkFills-1:0] fill_valid;
    targets_t   targets;
  } ctx_ctrl_t;

  // Data part of a context, valid while the state says so. Once done, walk
  // keeps the state of the last step, so its VS level bounds the result.
  typedef struct packed {
    walk_key_t   key;
    walk_modes_t modes;
    walk_state_t walk;
    walk_end_t   result;
    epoch_t      epoch;
    wc_entry_t [WalkFills-1:0] fills;
  } ctx_data_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // mstatus.MXR decides G-stage reads of VS-stage tables, so guest walks
  // merge only under the same MXR
  function automatic logic key_match(walk_key_t a, walk_key_t b);
    logic core_ok;
    logic vmid_ok;
    core_ok = a.shared_ids || (a.ctx.core == b.ctx.core);
    vmid_ok = !a.ctx.virt || ((a.ctx.vmid == b.ctx.vmid) && (a.g_mxr == b.g_mxr));
    return (a.vpn == b.vpn) && (a.ctx.virt == b.ctx.virt) &&
           (a.ctx.asid == b.ctx.asid) && vmid_ok && core_ok &&
           (a.shared_ids == b.shared_ids) && (a.needs_d == b.needs_d);
  endfunction

  // shared_ids takes no part in the walk itself
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic walk_info_t info_of(walk_key_t key, walk_modes_t modes);
    walk_info_t info;
    info.vpn        = key.vpn;
    info.virt       = key.ctx.virt;
    info.needs_d    = key.needs_d;
    info.mode       = modes.mode;
    info.root_ppn   = modes.root_ppn;
    info.g_mode     = modes.g_mode;
    info.g_root_ppn = modes.g_root_ppn;
    info.g_mxr      = key.g_mxr;
    return info;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Walk-cache entries read by a walk, with the tags of its key. A nested
  // walk keeps its deepest VS-stage entry, the GPA entry of its last table
  // page and the deepest G-stage entry of its final page, one slot each. Any
  // other walk keeps its VS-stage entries by level.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic wc_entry_t fill_tagged(wc_entry_t fill, walk_key_t key);
    wc_entry_t result;
    result      = fill;
    result.core = key.ctx.core;
    result.vmid = key.ctx.virt ? key.ctx.vmid : '0;
    if (fill.kind == WcVs) begin
      result.virt = key.ctx.virt;
      result.asid = key.ctx.asid;
    end
    return result;
  endfunction

  function automatic int unsigned fill_slot(wc_entry_t fill, logic nested);
    if (!nested) return int'(fill.level) - 1;
    case (fill.kind)
      WcVs:    return 0;
      WcGpa:   return 1;
      default: return 2;
    endcase
  endfunction

  // Lookups a walk makes before its first read: the VS cache for its VPN,
  // and the GPA and G caches for the first guest physical page it translates
  function automatic logic [1:0] start_looks(walk_info_t info);
    walk_state_t start;
    start = walk_start(info);
    return {info.mode != SatpBare, start.g_stage};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A walk at a level can end in a leaf that covers every VPN sharing the
  // bits above that level, so an address fence anywhere in that range hits
  // it. A walk not yet at its leaf is taken as non-global.
  function automatic logic walk_in_scope(scope_t scope, vpn_t vpn, tlb_ctx_t ctx,
                                         logic [LevelWidth-1:0] level, logic any_global);
    tlb_entry_t probe;
    vpn_t       mask;
    mask        = {VpnWidth{1'b1}} << (WalkIndexWidth * level);
    probe       = '0;
    probe.vpn   = (vpn & mask) | (scope.vpn & ~mask);
    probe.level = Level4K;
    probe.virt  = ctx.virt;
    probe.asid  = ctx.asid;
    probe.vmid  = ctx.vmid;
    probe.g     = any_global;
    probe.core  = ctx.core;
    return scope_match(scope, probe);
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                          running_q;
  epoch_t                        epoch_q;
  epoch_t                        epoch_d;
  logic      [AckCountWidth-1:0] acks_q;
  ctx_ctrl_t                     ctrl_q    [NumCtx];

  // Context occupancy, a view of ctrl_q for the testbench's state compare
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumCtx-1:0] ctx_valid_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int unsigned c = 0; c < NumCtx; c++) begin
      ctx_valid_q[c] = ctrl_q[c].state != CtxFree;
    end
  end
  ctx_ctrl_t                     ctrl_d    [NumCtx];
  ctx_data_t                     data_q    [NumCtx];
  ctx_data_t                     data_d    [NumCtx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Fence flits
  // ---------------------------------------------------------------------------
  logic              apply;
  logic              apply_last;
  logic [NumCtx-1:0] issue_grant;
  logic              issue;
  logic              ack_taken;
  logic              gpa_scope;
  logic [NumCtx-1:0] in_scope;
  logic [NumCtx-1:0] va_hit;
  logic [NumCtx-1:0] gpa_hit;
  logic [NumCtx-1:0] pending_hit;
  logic [NumCtx-1:0] record_hit;
  logic [NumCtx-1:0] record_used;
  logic [NumCtx-1:0] record_clear;
  logic [NumCtx-1:0] vs_used;
  // walk-cache answers, one cycle after their lookup
  logic              vs_rsp_q;
  ctx_idx_t          vs_ctx_q;
  logic              g_rsp_q;
  ctx_idx_t          g_ctx_q;
  logic [NumCtx-1:0] vs_answer;
  logic [NumCtx-1:0] g_answer;
  logic              vs_found;
  wc_entry_t         vs_entry;
  logic              gpa_found;
  wc_entry_t         gpa_entry;
  logic              g_found;
  wc_entry_t         g_entry;

  assign apply      = inv_valid_i && (inv_flit_i.kind == FlitScope);
  assign apply_last = apply && inv_flit_i.last;
  assign epoch_d    = apply ? inv_flit_i.epoch : epoch_q;
  assign ack_taken  = ack_valid_o && ack_ready_i;

  assign gpa_scope = inv_flit_i.scope.kind == ScopeGpa;

  // A scope by guest physical address hits the pages a guest walk has used,
  // and while a G-stage read or lookup is in flight, the page it translates
  // at the size of that read's level, because the read may return a
  // covering leaf. It also hits a guest walk that took a VS cache entry,
  // because the scope cleans every such entry of its VMID.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      vs_answer[c] = vs_rsp_q && (vs_ctx_q == ctx_idx_t'(c)) && (ctrl_q[c].state == CtxLookup);
      g_answer[c]  = g_rsp_q && (g_ctx_q == ctx_idx_t'(c)) && (ctrl_q[c].state == CtxLookup);
      vs_used[c]   = ctrl_q[c].vs_cached || (vs_answer[c] && vs_found);
      va_hit[c] = walk_in_scope(
        inv_flit_i.scope,
        data_q[c].key.vpn,
        data_q[c].key.ctx,
        data_q[c].walk.vs_level,
        (ctrl_q[c].state == CtxDone) && data_q[c].result.g
      );
      pending_hit[c] = ((ctrl_q[c].state inside {CtxBusy, CtxLookup}) || (issue && issue_grant[c])) &&
          data_q[c].walk.g_stage &&
          (((data_q[c].walk.gpa[GpaWidth-1:PageOffWidth] ^ inv_flit_i.scope.vpn) &
            ({VpnWidth{1'b1}} << (WalkIndexWidth * data_q[c].walk.g_level))) == '0);
      gpa_hit[c] = data_q[c].key.ctx.virt && (data_q[c].key.ctx.vmid == inv_flit_i.scope.vmid) &&
          (record_hit[c] || pending_hit[c] || vs_used[c]);
      in_scope[c] = apply && (ctrl_q[c].state != CtxFree) && (gpa_scope ? gpa_hit[c] : va_hit[c]);
    end
  end

  gdt_walk_gpa_record #(
      .NumCtx(NumCtx),
      .Slots (GpaSlots)
  ) u_gpa_record (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (record_clear),
      .add_valid_i (done_valid_i && done_gleaf_valid_i),
      .add_ctx_i   (done_ctx_i),
      .add_page_i  (done_gleaf_page_i),
      .add_level_i (done_gleaf_level_i),
      .cached_valid_i(g_rsp_q && gpa_found && (ctrl_q[g_ctx_q].state == CtxLookup)),
      .cached_ctx_i  (ctx_id_t'(g_ctx_q)),
      .cached_page_i (vpn_t'(data_q[g_ctx_q].walk.gpa[GpaWidth-1:PageOffWidth])),
      .cached_level_i(gpa_entry.level),
      .scope_page_i(inv_flit_i.scope.vpn),
      .hit_o       (record_hit),
      .used_o      (record_used)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
      acks_q  <= '0;
    end else begin
      epoch_q <= epoch_d;
      acks_q  <= acks_q + AckCountWidth'(apply_last) - AckCountWidth'(ack_taken);
    end
  end

  assign ack_valid_o = acks_q != '0;

  always_comb begin
    ack_flit_o       = '0;
    ack_flit_o.kind  = FlitAck;
    ack_flit_o.leaf  = leaf_id_t'(leaf_walker(Cfg));
    ack_flit_o.last  = 1'b1;
    ack_flit_o.epoch = epoch_q;
  end

  // ---------------------------------------------------------------------------
  // Abandon and merge
  // ---------------------------------------------------------------------------
  targets_t                             live;
  targets_t                             nonspec;
  logic      [  NumCtx-1:0]             in_table;
  logic      [  NumCtx-1:0]             abandon;
  walk_key_t [NumCores-1:0]             req_key;
  logic      [NumCores-1:0][NumCtx-1:0] merge;
  logic      [NumCores-1:0]             merge_hit;

  always_comb begin
    live    = '0;
    nonspec = '0;
    for (int k = 0; k < NumCores; k++) begin
      live[k]    = miss_live_i[k];
      nonspec[k] = miss_nonspec_i[k];
    end
  end

  // A walk leaves the merge table in the cycle it is abandoned, so a request
  // presented in that cycle takes a new context instead of joining it.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      in_table[c] = (ctrl_q[c].state inside {CtxLookup, CtxIssue, CtxBusy}) &&
          !ctrl_q[c].abandoned;
      abandon[c]  = in_table[c] && ((ctrl_q[c].targets & live) == '0);
    end
    for (int k = 0; k < NumCores; k++) begin
      req_key[k].vpn        = walk_req_i[k].vpn;
      req_key[k].ctx        = walk_req_i[k].ctx;
      req_key[k].shared_ids = walk_req_i[k].shared_ids;
      req_key[k].needs_d    = walk_req_i[k].needs_d;
      req_key[k].g_mxr      = walk_req_i[k].g_mxr;
      for (int c = 0; c < NumCtx; c++) begin
        merge[k][c] = walk_req_valid_i[k] && in_table[c] && !abandon[c] &&
            key_match(req_key[k], data_q[c].key);
      end
      merge_hit[k] = merge[k] != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation by age
  // ---------------------------------------------------------------------------
  logic     [    NumCores-1:0] candidate;
  logic     [    NumCores-1:0] oldest;
  logic     [    NumCores-1:0] alloc_grant;
  logic     [CoreIdxWidth-1:0] alloc_core;
  logic                        free_found;
  ctx_id_t                     free_ctx;
  logic                        alloc;
  walk_modes_t                 alloc_modes;
  walk_info_t                  alloc_info;
  core_id_t                    alloc_owner;
  miss_id_t                    alloc_miss;
  logic                        alloc_ends;

  always_comb begin
    for (int k = 0; k < NumCores; k++) begin
      candidate[k] = walk_req_valid_i[k] && !merge_hit[k];
    end
    for (int k = 0; k < NumCores; k++) begin
      oldest[k] = candidate[k];
      for (int j = 0; j < NumCores; j++) begin
        if (candidate[j] && (walk_req_i[j].age < walk_req_i[k].age)) oldest[k] = 1'b0;
      end
    end
  end

  always_comb begin
    free_found = 1'b0;
    free_ctx   = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (ctrl_q[c].state == CtxFree) begin
        free_found = 1'b1;
        free_ctx   = ctx_id_t'(c);
      end
    end
  end

  // ties among the oldest go round-robin
  gdt_rr_arb #(
      .N(NumCores)
  ) u_alloc_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (oldest),
      .advance_i  (alloc),
      .grant_o    (alloc_grant),
      .grant_idx_o(alloc_core)
  );

  assign alloc = running_q && free_found && (oldest != '0);

  // refused modes, a vsatp root beyond the guest physical width and the
  // Bare-Bare guest end before any read
  assign alloc_modes.mode       = walk_req_i[alloc_core].mode;
  assign alloc_modes.root_ppn   = walk_req_i[alloc_core].root_ppn;
  assign alloc_modes.g_mode     = walk_req_i[alloc_core].g_mode;
  assign alloc_modes.g_root_ppn = walk_req_i[alloc_core].g_root_ppn;
  assign alloc_info  = info_of(req_key[alloc_core], alloc_modes);
  assign alloc_owner = walk_req_i[alloc_core].core;
  assign alloc_miss  = walk_req_i[alloc_core].miss;
  assign alloc_ends  = walk_start_ends(alloc_info);

  always_comb begin
    for (int k = 0; k < NumCores; k++) begin
      walk_req_ready_o[k] = running_q && (merge_hit[k] || (alloc && alloc_grant[k]));
    end
  end

  // ---------------------------------------------------------------------------
  // Walk caches
  // ---------------------------------------------------------------------------
  // The VS cache has a lookup port of its own, and the GPA and G caches share
  // one, because they look up the same guest physical page. A context makes
  // one lookup at a time, the VS cache first.
  logic        [    NumCtx-1:0] vs_want;
  logic        [    NumCtx-1:0] vs_grant;
  ctx_idx_t                     vs_idx;
  logic                         vs_ready;
  logic                         vs_fire;
  logic        [    NumCtx-1:0] g_want;
  logic        [    NumCtx-1:0] g_grant;
  ctx_idx_t                     g_idx;
  logic                         g_ready;
  logic                         gpa_ready;
  logic                         g_fire;
  wc_entry_t                    vs_probe;
  wc_entry_t                    g_probe;
  wc_entry_t                    gpa_probe;
  walk_state_t                  vs_walk;
  walk_state_t                  g_walk;
  logic        [    NumCtx-1:0] direct;
  logic        [NumCores-1:0]   fill_grant;
  logic        [CoreIdxWidth-1:0] fill_core;
  logic                         fill_valid;
  wc_fill_t                     fill;
  logic                         vs_fill_ready;
  logic                         g_fill_ready;
  logic                         gpa_fill_ready;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic waiting;
      waiting    = (ctrl_q[c].state == CtxLookup) && !vs_answer[c] && !g_answer[c];
      vs_want[c] = waiting && ctrl_q[c].look_vs;
      g_want[c]  = waiting && !ctrl_q[c].look_vs && ctrl_q[c].look_g;
    end
  end

  gdt_rr_arb #(
      .N(NumCtx)
  ) u_vs_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (vs_want),
      .advance_i  (vs_fire),
      .grant_o    (vs_grant),
      .grant_idx_o(vs_idx)
  );

  gdt_rr_arb #(
      .N(NumCtx)
  ) u_g_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (g_want),
      .advance_i  (g_fire),
      .grant_o    (g_grant),
      .grant_idx_o(g_idx)
  );

  assign vs_fire = (vs_want != '0) && vs_ready;
  assign g_fire  = (g_want != '0) && g_ready && gpa_ready;

  always_comb begin
    vs_probe       = '0;
    vs_probe.kind  = WcVs;
    vs_probe.level = data_q[vs_idx].walk.vs_level;
    vs_probe.page  = data_q[vs_idx].key.vpn;
    vs_probe.virt  = data_q[vs_idx].key.ctx.virt;
    vs_probe.asid  = data_q[vs_idx].key.ctx.asid;
    vs_probe.vmid  = data_q[vs_idx].key.ctx.vmid;
    vs_probe.core  = data_q[vs_idx].key.ctx.core;
    g_probe        = '0;
    g_probe.kind   = WcG;
    g_probe.level  = 2'd3;
    g_probe.page   = vpn_t'(data_q[g_idx].walk.gpa[GpaWidth-1:PageOffWidth]);
    g_probe.virt   = 1'b1;
    g_probe.vmid   = data_q[g_idx].key.ctx.vmid;
    g_probe.core   = data_q[g_idx].key.ctx.core;
    gpa_probe      = g_probe;
    gpa_probe.kind = WcGpa;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vs_rsp_q <= 1'b0;
      g_rsp_q  <= 1'b0;
    end else begin
      vs_rsp_q <= vs_fire;
      g_rsp_q  <= g_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vs_fire) vs_ctx_q <= vs_idx;
    if (g_fire) g_ctx_q <= g_idx;
  end

  // fills, round-robin among the cores
  gdt_rr_arb #(
      .N(NumCores)
  ) u_fill_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (wc_fill_valid_i),
      .advance_i  (fill_valid),
      .grant_o    (fill_grant),
      .grant_idx_o(fill_core)
  );

  assign fill_valid = running_q && (wc_fill_valid_i != '0);
  assign fill       = wc_fill_i[fill_core];

  always_comb begin
    for (int k = 0; k < NumCores; k++) begin
      wc_fill_ready_o[k] = running_q && fill_grant[k];
    end
  end

  gdt_walk_cache #(
      .Entries(Cfg.VsWalkCacheEntries)
  ) u_wc_vs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .shared_ids_i  (ctrl_i.shared_ids),
      .lookup_valid_i(vs_fire),
      .lookup_ready_o(vs_ready),
      .lookup_probe_i(vs_probe),
      .lookup_mxr_i  (data_q[vs_idx].key.g_mxr),
      .hit_o         (vs_found),
      .hit_entry_o   (vs_entry),
      .fill_valid_i  (fill_valid && (fill.entry.kind == WcVs)),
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
      .lookup_valid_i(g_fire),
      .lookup_ready_o(g_ready),
      .lookup_probe_i(g_probe),
      .lookup_mxr_i  (data_q[g_idx].key.g_mxr),
      .hit_o         (g_found),
      .hit_entry_o   (g_entry),
      .fill_valid_i  (fill_valid && (fill.entry.kind == WcG)),
      .fill_ready_o  (g_fill_ready),
      .fill_i        (fill),
      .epoch_i       (epoch_d),
      .scope_valid_i (apply),
      .scope_i       (inv_flit_i.scope)
  );

  // Table pages only: the final page of a walk is never a GPA entry
  gdt_walk_cache #(
      .Entries(Cfg.GpaCacheEntries)
  ) u_wc_gpa (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .shared_ids_i  (ctrl_i.shared_ids),
      .lookup_valid_i(g_fire && !data_q[g_idx].walk.g_final),
      .lookup_ready_o(gpa_ready),
      .lookup_probe_i(gpa_probe),
      .lookup_mxr_i  (data_q[g_idx].key.g_mxr),
      .hit_o         (gpa_found),
      .hit_entry_o   (gpa_entry),
      .fill_valid_i  (fill_valid && (fill.entry.kind == WcGpa)),
      .fill_ready_o  (gpa_fill_ready),
      .fill_i        (fill),
      .epoch_i       (epoch_d),
      .scope_valid_i (apply),
      .scope_i       (inv_flit_i.scope)
  );

  // Walk state after an answer. A VS hit at level L resumes the walk at
  // level L - 1, and for a nested walk that table's guest physical page is
  // looked up next. A GPA hit gives the host page of the table, and a G hit
  // at level L resumes the G-stage walk at level L - 1.
  always_comb begin
    walk_info_t            info;
    logic [LevelWidth-1:0] vs_next;
    logic [LevelWidth-1:0] g_next;
    pa_t                   table_addr;
    info       = info_of(data_q[vs_ctx_q].key, data_q[vs_ctx_q].modes);
    vs_walk    = data_q[vs_ctx_q].walk;
    vs_next    = vs_entry.level - 1'b1;
    table_addr = {vs_entry.ppn, walk_index(info.vpn, vs_next), {PteAddrLsbs{1'b0}}};
    if (vs_found) begin
      vs_walk.vs_level   = vs_next;
      vs_walk.any_global = vs_walk.any_global || vs_entry.g;
      vs_walk.g_stage    = 1'b0;
      vs_walk.addr       = table_addr;
      if (walk_g_translated(info)) begin
        vs_walk.g_stage = 1'b1;
        vs_walk.g_final = 1'b0;
        vs_walk.g_level = 2'd3;
        vs_walk.gpa     = table_addr;
        vs_walk.addr    = g_root_addr(info.g_root_ppn, table_addr);
      end
    end

    g_walk = data_q[g_ctx_q].walk;
    g_next = g_entry.level - 1'b1;
    if (gpa_found) begin
      g_walk.g_stage = 1'b0;
      g_walk.addr    = {gpa_entry.ppn, g_walk.gpa[PageOffWidth-1:0]};
    end else if (g_found) begin
      g_walk.g_level = g_next;
      g_walk.addr    = {
        g_entry.ppn,
        g_walk.gpa[PageOffWidth+WalkIndexWidth*g_next+:WalkIndexWidth],
        {PteAddrLsbs{1'b0}}
      };
    end
  end

  // A context whose lookups all missed keeps its address and may issue in
  // the answer cycle, so a miss costs only the lookup cycle.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      direct[c] = (vs_answer[c] && !vs_found && !ctrl_q[c].look_g) ||
                  (g_answer[c] && !gpa_found && !g_found);
    end
  end

  // ---------------------------------------------------------------------------
  // PTE reads
  // ---------------------------------------------------------------------------
  logic     [NumCtx-1:0] issue_want;
  ctx_idx_t              issue_idx;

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

  assign step_valid_o   = rd_rsp_valid_i;
  assign step_ctx_o     = rd_rsp_ctx_i;
  assign step_pte_o     = rd_rsp_data_i;
  assign step_error_o   = rd_rsp_error_i;
  assign step_idx       = ctx_idx_t'(rd_rsp_ctx_i);
  assign step_state_o   = data_q[step_idx].walk;
  assign step_info_o    = info_of(data_q[step_idx].key, data_q[step_idx].modes);

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  logic      [NumCtx-1:0] send_want;
  logic      [NumCtx-1:0] send_grant;
  ctx_idx_t               send_idx;
  logic                   send;
  walk_rsp_t              send_rsp;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      send_want[c] = (ctrl_q[c].state == CtxDone) || ctrl_q[c].drop;
    end
  end

  gdt_rr_arb #(
      .N(NumCtx)
  ) u_send_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (send_want),
      .advance_i  (1'b1),
      .grant_o    (send_grant),
      .grant_idx_o(send_idx)
  );

  assign send = send_want != '0;

  always_comb begin
    send_rsp = '0;
    send_rsp.targets = ctrl_q[send_idx].targets;
    send_rsp.dropped = ctrl_q[send_idx].drop;
    send_rsp.fault = !ctrl_q[send_idx].drop && data_q[send_idx].result.fault;
    send_rsp.cause = send_rsp.fault ? data_q[send_idx].result.cause : CauseNone;
    send_rsp.implicit = send_rsp.fault && data_q[send_idx].result.implicit;
    send_rsp.gpa = ctrl_q[send_idx].drop ? '0 : data_q[send_idx].result.gpa;
    send_rsp.epoch = data_q[send_idx].epoch;
    send_rsp.fills.valid = send_rsp.dropped || send_rsp.fault ? '0 : ctrl_q[send_idx].fill_valid;
    send_rsp.fills.entry = data_q[send_idx].fills;
    send_rsp.entry.level = data_q[send_idx].result.level;
    send_rsp.entry.vpn = data_q[send_idx].key.vpn & level_mask(send_rsp.entry.level);
    send_rsp.entry.virt = data_q[send_idx].key.ctx.virt;
    send_rsp.entry.asid = data_q[send_idx].key.ctx.asid;
    send_rsp.entry.vmid = data_q[send_idx].key.ctx.vmid;
    send_rsp.entry.core = data_q[send_idx].key.ctx.core;
    send_rsp.entry.g = data_q[send_idx].result.g;
    send_rsp.entry.ppn = data_q[send_idx].result.ppn;
    send_rsp.entry.perm = data_q[send_idx].result.perm;
    send_rsp.entry.gperm = data_q[send_idx].result.gperm;
    send_rsp.entry.vs_bare = data_q[send_idx].result.vs_bare;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) walk_rsp_valid_o <= 1'b0;
    else walk_rsp_valid_o <= send;
  end

  always_ff @(posedge clk_i) begin
    if (send) walk_rsp_o <= send_rsp;
  end

  // ---------------------------------------------------------------------------
  // Context next state
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic       sent;
      logic       done;
      logic        drop_left;
      walk_info_t  info;
      wc_entry_t   fill_read;
      int unsigned fill_at;

      ctrl_d[c] = ctrl_q[c];
      data_d[c] = data_q[c];
      info      = info_of(data_q[c].key, data_q[c].modes);
      fill_read = '0;
      fill_at   = 0;
      record_clear[c] = 1'b0;
      sent      = send && send_grant[c];
      done      = done_valid_i && (done_ctx_i == ctx_id_t'(c));
      drop_left = ctrl_q[c].drop && !sent;

      // merges
      for (int k = 0; k < NumCores; k++) begin
        if (merge[k][c]) ctrl_d[c].targets[walk_req_i[k].core][walk_req_i[k].miss] = 1'b1;
      end

      // result sent
      if (sent) begin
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
        if (gpa_found) ctrl_d[c].fill_valid[1] = 1'b0;
      end

      // read entries a scope covers are not filled
      for (int f = 0; f < WalkFills; f++) begin
        if (apply && wc_scope_match(inv_flit_i.scope, data_q[c].fills[f])) begin
          ctrl_d[c].fill_valid[f] = 1'b0;
        end
      end

      // Fences. A busy walk restarts when its outstanding step returns. A
      // finished result that a scope covers keeps its epoch from then on, so
      // the receiver drops it even after later scopes miss it. Other
      // finished results move to the new epoch.
      if (in_scope[c] && (ctrl_q[c].state == CtxDone)) ctrl_d[c].fenced = 1'b1;
      if (in_scope[c]) begin
        if (ctrl_q[c].state inside {CtxIssue, CtxLookup}) begin
          {ctrl_d[c].look_vs, ctrl_d[c].look_g} = start_looks(info);
          ctrl_d[c].state      = CtxLookup;
          ctrl_d[c].vs_cached  = 1'b0;
          ctrl_d[c].fill_valid = '0;
          data_d[c].walk       = walk_start(info);
          record_clear[c]      = 1'b1;
        end
        if ((ctrl_q[c].state == CtxBusy) || (issue && issue_grant[c])) begin
          ctrl_d[c].restart = 1'b1;
        end
      end else if (apply && (ctrl_q[c].state == CtxDone) && !ctrl_q[c].drop &&
                   !ctrl_q[c].fenced) begin
        data_d[c].epoch = epoch_d;
      end

      // PTE read handed to the AXI master
      if (issue && issue_grant[c]) ctrl_d[c].state = CtxBusy;

      // abandon
      if (abandon[c]) begin
        ctrl_d[c].abandoned = 1'b1;
        ctrl_d[c].drop      = 1'b1;
        data_d[c].epoch     = epoch_d;
        if (ctrl_q[c].state inside {CtxIssue, CtxLookup}) ctrl_d[c].state = CtxDone;
      end

      // step outcome
      if (done) begin
        if (ctrl_q[c].abandoned || abandon[c]) begin
          ctrl_d[c].state = (drop_left || abandon[c]) ? CtxDone : CtxFree;
        end else if (ctrl_q[c].restart || in_scope[c]) begin
          {ctrl_d[c].look_vs, ctrl_d[c].look_g} = start_looks(info);
          ctrl_d[c].state      = CtxLookup;
          ctrl_d[c].restart    = 1'b0;
          ctrl_d[c].vs_cached  = 1'b0;
          ctrl_d[c].fill_valid = '0;
          data_d[c].walk       = walk_start(info);
          record_clear[c]      = 1'b1;
        end else if (done_end_i) begin
          ctrl_d[c].state  = CtxDone;
          data_d[c].result = done_result_i;
          data_d[c].epoch  = epoch_d;
        end else begin
          // a G-stage translation starts from the GPA and G caches
          ctrl_d[c].look_g = done_state_i.g_stage && !data_q[c].walk.g_stage;
          ctrl_d[c].state  = ctrl_d[c].look_g ? CtxLookup : CtxIssue;
          data_d[c].walk   = done_state_i;
          if (done_fill_valid_i) begin
            fill_read = fill_tagged(done_fill_i, data_q[c].key);
            fill_at   = fill_slot(fill_read, walk_g_translated(info));
            if (!(apply && wc_scope_match(inv_flit_i.scope, fill_read))) begin
              ctrl_d[c].fill_valid[fill_at] = 1'b1;
              data_d[c].fills[fill_at]      = fill_read;
            end
          end
        end
      end

      // allocation
      if (alloc && (free_ctx == ctx_id_t'(c))) begin
        ctrl_d[c] = '0;
        {ctrl_d[c].look_vs, ctrl_d[c].look_g} = start_looks(alloc_info);
        ctrl_d[c].state = alloc_ends ? CtxDone : CtxLookup;
        ctrl_d[c].targets[alloc_owner][alloc_miss] = 1'b1;
        data_d[c].key    = req_key[alloc_core];
        data_d[c].modes  = alloc_modes;
        data_d[c].walk   = walk_start(alloc_info);
        data_d[c].result = walk_start_result(alloc_info);
        data_d[c].epoch  = epoch_d;
        record_clear[c]  = 1'b1;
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

  // Answers are used for their level, PPN and G bit, and grants by index
  logic unused_answers;
  assign unused_answers = ^{vs_entry, gpa_entry, g_entry, vs_grant, g_grant};

  // Held for A/D update and nested walks in the next release
  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i, retire_ptr_i, walk_req_i, inv_flit_i.leaf};

`ifndef SYNTHESIS
  logic dup_key;
  always_comb begin
    dup_key = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      for (int d = c + 1; d < NumCtx; d++) begin
        if (in_table[c] && in_table[d] && key_match(data_q[c].key, data_q[d].key)) begin
          dup_key = 1'b1;
        end
      end
    end
  end

  a_one_ctx_per_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dup_key);
  a_rsp_has_targets :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_rsp_valid_o |-> walk_rsp_o.targets != '0);
  a_rsp_one_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_rsp_valid_o |-> !(walk_rsp_o.dropped && walk_rsp_o.fault));
  a_ack_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_valid_o && !ack_ready_i |=> ack_valid_o);
  // Results are labelled with the epoch of the last scope applied, which is
  // exact only while every scope brings a new epoch
  a_new_epoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply |-> inv_flit_i.epoch != epoch_q);
  a_ack_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_last |-> acks_q != '1);
  a_step_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_rsp_valid_i |-> ctrl_q[step_idx].state == CtxBusy);
  a_done_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_i |-> ctrl_q[ctx_idx_t'(done_ctx_i)].state == CtxBusy);
  a_one_alloc_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> $onehot(alloc_grant));

  // reads since the walk started or restarted
  localparam int unsigned ReadCountWidth = $clog2(NestedReadLimit + 2);
  localparam logic [ReadCountWidth-1:0] ReadLimit = ReadCountWidth'(NestedReadLimit);

  logic [ReadCountWidth-1:0] reads_q[NumCtx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCtx; c++) reads_q[c] <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (record_clear[c]) reads_q[c] <= '0;
        else if (issue && issue_grant[c] && (reads_q[c] <= ReadLimit)) begin
          reads_q[c] <= reads_q[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_check
    a_read_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) reads_q[c] <= ReadLimit);
    a_record_guest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_used[c] |-> data_q[c].key.ctx.virt &&
                         walk_g_translated(info_of(data_q[c].key, data_q[c].modes)));
    a_single_stage_walk :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ctrl_q[c].state inside {CtxLookup, CtxIssue, CtxBusy}) && !data_q[c].key.ctx.virt |->
      !data_q[c].walk.g_stage);
    // a finished guest leaf passed the G-stage A and U checks, so its gperm
    // allows a read or a fetch, and a single-stage leaf has none
    a_guest_leaf :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ctrl_q[c].state == CtxDone) && !ctrl_q[c].abandoned && !data_q[c].result.fault |->
      data_q[c].result.perm.a &&
      (data_q[c].key.ctx.virt ? (data_q[c].result.gperm.r || data_q[c].result.gperm.x)
                              : (data_q[c].result.gperm == '0) && !data_q[c].result.vs_bare));
    a_looking :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_q[c].state == CtxLookup |-> ctrl_q[c].look_vs || ctrl_q[c].look_g);
    a_fill_kind :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_q[c].fill_valid[0] && walk_g_translated(info_of(data_q[c].key, data_q[c].modes)) |->
      data_q[c].fills[0].kind == WcVs);
    a_guest_gpa :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ctrl_q[c].state == CtxDone) && !ctrl_q[c].abandoned && !data_q[c].key.ctx.virt |->
      (data_q[c].result.gpa == '0) && !data_q[c].result.implicit);
  end
  a_quiet_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> walk_req_ready_o == '0 && !walk_rsp_valid_o && !ack_valid_o &&
                wc_fill_ready_o == '0);
  a_fill_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid |-> vs_fill_ready && g_fill_ready && gpa_fill_ready);
  a_one_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(wc_fill_ready_o & wc_fill_valid_i));
  a_one_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(vs_fire && g_fire && (vs_idx == g_idx)));
  a_no_fill_on_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_rsp_valid_o && (walk_rsp_o.fault || walk_rsp_o.dropped) |-> walk_rsp_o.fills.valid == '0);

  // a held request's age may change as its core retires
  walk_req_t [NumCores-1:0] req_fixed;

  always_comb begin
    for (int k = 0; k < NumCores; k++) begin
      req_fixed[k]     = walk_req_i[k];
      req_fixed[k].age = '0;
    end
  end

  for (genvar k = 0; k < NumCores; k++) begin : g_req_check
    a_req_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_req_valid_i[k] && !walk_req_ready_o[k] |=>
      walk_req_valid_i[k] && $stable(
        req_fixed[k]
    ));
  end
`endif

endmodule
