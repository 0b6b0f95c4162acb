// Walk scheduler. It holds the walk contexts, single-stage or nested, which
// walk in parallel and share one PTE step unit and one AXI read port. A
// request that matches a walk in flight (same 4 KiB VPN, translation context
// and needs-D) joins that walk's targets, and otherwise the oldest presenting
// request takes a free context. Every result goes to all of its targets at
// once, one result per cycle. As the walker leaf of the invalidation tree, it
// restarts the walks a fence covers (by VA, or by the guest physical pages a
// nested walk has used) and abandons walks that no live miss entry waits for.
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
    input  logic      [  LevelWidth-1:0]                     done_gleaf_level_i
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

  // Issue: waits for its next PTE read. Busy: read or step outstanding.
  // Done: holds a result to send.
  typedef enum logic [1:0] {
    CtxFree,
    CtxIssue,
    CtxBusy,
    CtxDone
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

  assign apply      = inv_valid_i && (inv_flit_i.kind == FlitScope);
  assign apply_last = apply && inv_flit_i.last;
  assign epoch_d    = apply ? inv_flit_i.epoch : epoch_q;
  assign ack_taken  = ack_valid_o && ack_ready_i;

  assign gpa_scope = inv_flit_i.scope.kind == ScopeGpa;

  // A scope by guest physical address hits the pages a guest walk has used,
  // and while a G-stage read is in flight, the page it translates at the
  // size of that read's level, because the read may return a covering leaf.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      va_hit[c] = walk_in_scope(
        inv_flit_i.scope,
        data_q[c].key.vpn,
        data_q[c].key.ctx,
        data_q[c].walk.vs_level,
        (ctrl_q[c].state == CtxDone) && data_q[c].result.g
      );
      pending_hit[c] = ((ctrl_q[c].state == CtxBusy) || (issue && issue_grant[c])) &&
          data_q[c].walk.g_stage &&
          (((data_q[c].walk.gpa[GpaWidth-1:PageOffWidth] ^ inv_flit_i.scope.vpn) &
            ({VpnWidth{1'b1}} << (WalkIndexWidth * data_q[c].walk.g_level))) == '0);
      gpa_hit[c] = data_q[c].key.ctx.virt && (data_q[c].key.ctx.vmid == inv_flit_i.scope.vmid) &&
          (record_hit[c] || pending_hit[c]);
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
      in_table[c] = (ctrl_q[c].state inside {CtxIssue, CtxBusy}) && !ctrl_q[c].abandoned;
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
  // PTE reads
  // ---------------------------------------------------------------------------
  logic     [NumCtx-1:0] issue_want;
  ctx_idx_t              issue_idx;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      issue_want[c] = (ctrl_q[c].state == CtxIssue) && !abandon[c];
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
      logic       drop_left;
      walk_info_t info;

      ctrl_d[c] = ctrl_q[c];
      data_d[c] = data_q[c];
      info      = info_of(data_q[c].key, data_q[c].modes);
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

      // Fences. A busy walk restarts when its outstanding step returns. A
      // finished result that a scope covers keeps its epoch from then on, so
      // the receiver drops it even after later scopes miss it. Other
      // finished results move to the new epoch.
      if (in_scope[c] && (ctrl_q[c].state == CtxDone)) ctrl_d[c].fenced = 1'b1;
      if (in_scope[c]) begin
        if (ctrl_q[c].state == CtxIssue) begin
          data_d[c].walk  = walk_start(info);
          record_clear[c] = 1'b1;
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
        if (ctrl_q[c].state == CtxIssue) ctrl_d[c].state = CtxDone;
      end

      // step outcome
      if (done) begin
        if (ctrl_q[c].abandoned || abandon[c]) begin
          ctrl_d[c].state = (drop_left || abandon[c]) ? CtxDone : CtxFree;
        end else if (ctrl_q[c].restart || in_scope[c]) begin
          ctrl_d[c].state   = CtxIssue;
          ctrl_d[c].restart = 1'b0;
          data_d[c].walk    = walk_start(info);
          record_clear[c]   = 1'b1;
        end else if (done_end_i) begin
          ctrl_d[c].state  = CtxDone;
          data_d[c].result = done_result_i;
          data_d[c].epoch  = epoch_d;
        end else begin
          ctrl_d[c].state = CtxIssue;
          data_d[c].walk  = done_state_i;
        end
      end

      // allocation
      if (alloc && (free_ctx == ctx_id_t'(c))) begin
        ctrl_d[c] = '0;
        ctrl_d[c].state = alloc_ends ? CtxDone : CtxIssue;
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
      (ctrl_q[c].state inside {CtxIssue, CtxBusy}) && !data_q[c].key.ctx.virt |->
      !data_q[c].walk.g_stage);
    // a finished guest leaf passed the G-stage A and U checks, so its gperm
    // allows a read or a fetch, and a single-stage leaf has none
    a_guest_leaf :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ctrl_q[c].state == CtxDone) && !ctrl_q[c].abandoned && !data_q[c].result.fault |->
      data_q[c].result.perm.a &&
      (data_q[c].key.ctx.virt ? (data_q[c].result.gperm.r || data_q[c].result.gperm.x)
                              : (data_q[c].result.gperm == '0) && !data_q[c].result.vs_bare));
    a_guest_gpa :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ctrl_q[c].state == CtxDone) && !ctrl_q[c].abandoned && !data_q[c].key.ctx.virt |->
      (data_q[c].result.gpa == '0) && !data_q[c].result.implicit);
  end
  a_quiet_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> walk_req_ready_o == '0 && !walk_rsp_valid_o && !ack_valid_o);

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
