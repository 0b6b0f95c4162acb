// Walk contexts of the walk scheduler and their next state. Each context
// holds one walk, single-stage or nested, from its allocation to its result,
// and moves through lookup, issue, busy and done, or through atomic and
// atomic busy when a commit walk hands over an AtomicCompare. The scheduler
// gives it the answers of the walk caches, the step unit, the AXI master and
// the fence leaf, and reads the context views below.
module gdt_walk_contexts
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter int unsigned NumCores = 4,
  parameter int unsigned NumCtx   = 8
) (
  input  logic                                                         clk_i,
  input  logic                                                         rst_ni,
  input  logic                                                         ad_hardware_i,
  // merge and allocation
  input  walk_req_t   [NumCores-1:0]                                   walk_req_i,
  input  logic        [NumCores-1:0]                                   alloc_grant_i,
  input  logic                                                         alloc_i,
  input  ctx_id_t                                                      alloc_ctx_i,
  input  logic        [NumCores-1:0][  NumCtx-1:0]                     merge_i,
  input  logic        [  NumCtx-1:0]                                   abandon_i,
  // walk-cache answers
  input  logic        [  NumCtx-1:0]                                   vs_answer_i,
  input  logic                                                         vs_found_i,
  input  walk_state_t                                                  vs_walk_i,
  input  logic        [  NumCtx-1:0]                                   g_answer_i,
  input  walk_state_t                                                  g_walk_i,
  // fences
  input  logic                                                         apply_i,
  input  epoch_t                                                       epoch_i,
  input  logic        [  NumCtx-1:0]                                   in_scope_i,
  // PTE reads and steps
  input  logic                                                         issue_i,
  input  logic        [  NumCtx-1:0]                                   issue_grant_i,
  input  logic                                                         step_valid_i,
  input  ctx_id_t                                                      step_ctx_i,
  input  logic                                                         done_valid_i,
  input  ctx_id_t                                                      done_ctx_i,
  input  logic                                                         done_end_i,
  input  walk_state_t                                                  done_state_i,
  input  walk_end_t                                                    done_result_i,
  input  logic                                                         done_fill_valid_i,
  input  logic                                                         done_atomic_i,
  // AtomicCompare
  input  logic        [  NumCtx-1:0]                                   handed_i,
  input  logic        [  NumCtx-1:0]                                   atomic_answer_i,
  input  logic                                                         atomic_error_i,
  input  logic                                                         atomic_match_i,
  output logic        [  NumCtx-1:0]                                   atomic_take_o,
  // results and their records
  input  logic        [  NumCtx-1:0]                                   sent_i,
  output logic        [  NumCtx-1:0]                                   fill_take_o,
  output logic        [  NumCtx-1:0]                                   record_clear_o,
  // context views
  output logic        [  NumCtx-1:0]                                   ctx_valid_o,
  output logic        [  NumCtx-1:0]                                   ctx_free_o,
  output logic        [  NumCtx-1:0]                                   ctx_lookup_o,
  output logic        [  NumCtx-1:0]                                   ctx_issue_o,
  output logic        [  NumCtx-1:0]                                   ctx_atomic_o,
  output logic        [  NumCtx-1:0]                                   ctx_pending_o,
  output logic        [  NumCtx-1:0]                                   ctx_global_o,
  output logic        [  NumCtx-1:0]                                   ctx_look_vs_o,
  output logic        [  NumCtx-1:0]                                   ctx_look_g_o,
  output logic        [  NumCtx-1:0]                                   ctx_in_table_o,
  output logic        [  NumCtx-1:0]                                   ctx_vs_used_o,
  output logic        [  NumCtx-1:0]                                   ctx_send_o,
  output logic        [  NumCtx-1:0]                                   ctx_drop_o,
  output logic        [  NumCtx-1:0][MaxCores-1:0][MaxMissEntries-1:0] ctx_targets_o,
  output walk_req_t   [  NumCtx-1:0]                                   ctx_key_o,
  output vpn_t        [  NumCtx-1:0]                                   ctx_vpn_o,
  output tlb_ctx_t    [  NumCtx-1:0]                                   ctx_tags_o,
  output walk_info_t  [  NumCtx-1:0]                                   ctx_info_o,
  output walk_state_t [  NumCtx-1:0]                                   ctx_walk_o,
  output walk_end_t   [  NumCtx-1:0]                                   ctx_result_o,
  output epoch_t      [  NumCtx-1:0]                                   ctx_epoch_o
);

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
    walk_key_t            key;
    walk_modes_t          modes;
    walk_access_t access;
    walk_state_t          walk;
    walk_end_t            result;
    epoch_t               epoch;
  } ctx_data_t;

  // control fields that an abandon changes beside its flags
  typedef struct packed {
    ctx_state_e state;
    logic       restart;
    logic       look_vs;
    logic       look_g;
    logic       vs_cached;
  } ctx_gone_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // shared_ids takes no part in the walk itself
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic walk_info_t info_of(walk_key_t key, walk_modes_t modes, walk_access_t access);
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
  ctx_ctrl_t              ctrl_q [NumCtx];
  ctx_ctrl_t              ctrl_d [NumCtx];
  ctx_ctrl_t              ctrl   [NumCtx];
  ctx_ctrl_t              start_d;
  ctx_ctrl_t              start_q;
  logic      [NumCtx-1:0] taken_q;
  ctx_gone_t              gone_d [NumCtx];
  ctx_gone_t              gone_q [NumCtx];
  logic      [NumCtx-1:0] abandoned_q;
  ctx_data_t              data_q [NumCtx];
  ctx_data_t              data_d [NumCtx];

  // The abandon and the allocation decide late, after the live vectors and
  // the merge compare, so neither writes the control of its context. Each
  // cycle we register the control a context would take if it were abandoned,
  // and the control of a new walk, and a flag per context selects them for
  // one cycle.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ctrl[c] = ctrl_q[c];
      if (abandoned_q[c]) begin
        ctrl[c].abandoned = 1'b1;
        ctrl[c].drop      = 1'b1;
        ctrl[c].state     = gone_q[c].state;
        ctrl[c].restart   = gone_q[c].restart;
        ctrl[c].look_vs   = gone_q[c].look_vs;
        ctrl[c].look_g    = gone_q[c].look_g;
        ctrl[c].vs_cached = gone_q[c].vs_cached;
      end
      if (taken_q[c]) ctrl[c] = start_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Context views
  // ---------------------------------------------------------------------------
  // A walk leaves the merge table in the cycle it is abandoned, so a request
  // presented in that cycle takes a new context instead of joining it. A
  // guest walk that took a VS cache entry is hit by every scope by guest
  // physical address of its VMID, because the scope cleans every such entry.
  // A context waiting to issue counts as a read in flight, whether or not it
  // issues in this cycle, which keeps the issue arbitration off the scope
  // check.
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ctx_valid_o[c] = ctrl[c].state != CtxFree;
      ctx_free_o[c] = ctrl[c].state == CtxFree;
      ctx_lookup_o[c] = ctrl[c].state == CtxLookup;
      ctx_issue_o[c] = ctrl[c].state == CtxIssue;
      ctx_atomic_o[c] = ctrl[c].state == CtxAtomic;
      ctx_pending_o[c] = ctrl[c].state inside {CtxBusy, CtxLookup, CtxIssue};
      ctx_global_o[c] = (ctrl[c].state == CtxDone) && data_q[c].result.g;
      ctx_look_vs_o[c] = ctrl[c].look_vs;
      ctx_look_g_o[c] = ctrl[c].look_g;
      ctx_in_table_o[c] = (ctrl[c].state inside {CtxLookup, CtxIssue, CtxBusy, CtxAtomic,
                                                   CtxAtomicBusy}) && !ctrl[c].abandoned;
      ctx_vs_used_o[c] = ctrl[c].vs_cached || (vs_answer_i[c] && vs_found_i);
      ctx_send_o[c] = (ctrl[c].state == CtxDone) || ctrl[c].drop;
      ctx_drop_o[c] = ctrl[c].drop;
      ctx_targets_o[c] = ctrl[c].targets;
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ctx_vpn_o[c]            = data_q[c].key.vpn;
      ctx_tags_o[c]           = data_q[c].key.ctx;
      ctx_info_o[c]           = info_of(data_q[c].key, data_q[c].modes, data_q[c].access);
      ctx_walk_o[c]           = data_q[c].walk;
      ctx_result_o[c]         = data_q[c].result;
      ctx_epoch_o[c]          = data_q[c].epoch;

      ctx_key_o[c]            = '0;
      ctx_key_o[c].vpn        = data_q[c].key.vpn;
      ctx_key_o[c].ctx        = data_q[c].key.ctx;
      ctx_key_o[c].shared_ids = data_q[c].key.shared_ids;
      ctx_key_o[c].needs_d    = data_q[c].key.needs_d;
      ctx_key_o[c].g_mxr      = data_q[c].key.g_mxr;
      ctx_key_o[c].commit     = data_q[c].access.commit;
    end
  end

  // ---------------------------------------------------------------------------
  // Start of a new walk
  // ---------------------------------------------------------------------------
  walk_key_t          alloc_key;
  walk_modes_t        alloc_modes;
  walk_access_t       alloc_access;
  logic               alloc_ends;
  logic         [1:0] alloc_looks;
  walk_state_t        alloc_walk;
  walk_end_t          alloc_result;
  targets_t           alloc_target;

  // Every core's request is decoded ahead of the allocation, and the one-hot
  // grant picks one, so the walk start logic stays off the path through the
  // merge compare and the age order. Refused modes, a vsatp root beyond the
  // guest physical width and the Bare-Bare guest end before any read.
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
      walk_key_t    key;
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
      access.ad        = ad_hardware_i;
      access.commit    = walk_req_i[k].commit;
      access.access    = walk_req_i[k].access;
      access.priv      = walk_req_i[k].priv;
      access.sum       = walk_req_i[k].sum;
      access.mxr       = walk_req_i[k].mxr;
      info             = info_of(key, modes, access);
      if (alloc_grant_i[k]) begin
        alloc_key    = walk_key_t'(alloc_key | key);
        alloc_modes  = walk_modes_t'(alloc_modes | modes);
        alloc_access = walk_access_t'(alloc_access | access);
        alloc_ends   = alloc_ends | walk_start_ends(info);
        alloc_looks  = alloc_looks | start_looks(info);
        alloc_walk   = walk_state_t'(alloc_walk | walk_start(info));
        alloc_result = walk_end_t'(alloc_result | walk_start_result(info));
      end
      if (alloc_grant_i[k]) alloc_target[walk_req_i[k].core][walk_req_i[k].miss] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      logic       done;
      logic       drop_left;
      logic       from_root;
      logic       start_again;
      walk_info_t info;

      ctrl_d[c]         = ctrl[c];
      data_d[c]         = data_q[c];
      info              = ctx_info_o[c];
      record_clear_o[c] = 1'b0;
      fill_take_o[c]    = 1'b0;
      from_root         = 1'b0;
      done              = done_valid_i && (done_ctx_i == ctx_id_t'(c));
      drop_left         = ctrl[c].drop && !sent_i[c];

      // merges
      for (int k = 0; k < NumCores; k++) begin
        if (merge_i[k][c]) ctrl_d[c].targets[walk_req_i[k].core][walk_req_i[k].miss] = 1'b1;
      end

      // result sent
      if (sent_i[c]) begin
        ctrl_d[c].drop = 1'b0;
        if (ctrl[c].state == CtxDone) ctrl_d[c].state = CtxFree;
      end

      // walk-cache answers
      if (vs_answer_i[c]) begin
        ctrl_d[c].look_vs   = 1'b0;
        ctrl_d[c].look_g    = vs_found_i ? walk_g_translated(info) : ctrl[c].look_g;
        ctrl_d[c].vs_cached = ctrl[c].vs_cached || (vs_found_i && info.virt);
        ctrl_d[c].state     = ctrl_d[c].look_g ? CtxLookup : CtxIssue;
      end
      if (g_answer_i[c]) begin
        ctrl_d[c].look_g = 1'b0;
        ctrl_d[c].state  = CtxIssue;
      end

      // Fences. A busy walk restarts when its outstanding step returns. A
      // finished result that a scope covers keeps its epoch from then on, so
      // the receiver drops it even after later scopes miss it. Other
      // finished results move to the new epoch.
      if (in_scope_i[c] && (ctrl[c].state == CtxDone)) ctrl_d[c].fenced = 1'b1;
      // An AtomicCompare not yet handed over is dropped with the walk.
      if (in_scope_i[c]) begin
        if ((ctrl[c].state inside {CtxIssue, CtxLookup}) ||
            ((ctrl[c].state == CtxAtomic) && !handed_i[c])) begin
          {ctrl_d[c].look_vs, ctrl_d[c].look_g} = start_looks(info);
          ctrl_d[c].state                       = CtxLookup;
          ctrl_d[c].vs_cached                   = 1'b0;
          record_clear_o[c]                     = 1'b1;
        end
        if ((ctrl[c].state inside {CtxBusy, CtxAtomicBusy}) || (issue_i && issue_grant_i[c]) ||
            handed_i[c]) begin
          ctrl_d[c].restart = 1'b1;
        end
      end else if (apply_i && (ctrl[c].state == CtxDone) && !ctrl[c].drop && !ctrl[c].fenced) begin
        data_d[c].epoch = epoch_i;
      end

      // PTE read or AtomicCompare handed to the AXI master
      if (issue_i && issue_grant_i[c]) ctrl_d[c].state = CtxBusy;
      if (handed_i[c]) ctrl_d[c].state = CtxAtomicBusy;

      // An abandoned walk ends at once unless a read or an AtomicCompare is
      // still outstanding, and then when it is answered.
      gone_d[c].state = ((ctrl[c].state inside {CtxIssue, CtxLookup, CtxAtomic}) || done ||
                         atomic_answer_i[c]) ? CtxDone : ctrl_d[c].state;
      gone_d[c].restart = ctrl_d[c].restart;
      gone_d[c].look_vs = ctrl_d[c].look_vs;
      gone_d[c].look_g = ctrl_d[c].look_g;
      gone_d[c].vs_cached = ctrl_d[c].vs_cached;

      // step outcome
      if (done) begin
        if (ctrl[c].abandoned) begin
          ctrl_d[c].state = drop_left ? CtxDone : CtxFree;
        end else if (ctrl[c].restart || in_scope_i[c]) begin
          from_root = 1'b1;
        end else if (done_atomic_i) begin
          ctrl_d[c].state = CtxAtomic;
        end else if (done_end_i) begin
          ctrl_d[c].state = CtxDone;
          data_d[c].epoch = epoch_i;
        end else begin
          // a G-stage translation starts from the GPA and G caches
          ctrl_d[c].look_g = done_state_i.g_stage && !data_q[c].walk.g_stage;
          ctrl_d[c].state  = ctrl_d[c].look_g ? CtxLookup : CtxIssue;
        end
      end

      // AtomicCompare answered. After a match the PTE is read again and the
      // walk goes on, after a mismatch it starts again from the root, and an
      // error ends it. A fence that hit the walk meanwhile restarts it too.
      if (atomic_answer_i[c]) begin
        if (ctrl[c].abandoned) begin
          ctrl_d[c].state = drop_left ? CtxDone : CtxFree;
        end else if (atomic_error_i) begin
          ctrl_d[c].state   = CtxDone;
          ctrl_d[c].restart = 1'b0;
          data_d[c].epoch   = epoch_i;
        end else if (atomic_match_i && !ctrl[c].restart && !in_scope_i[c]) begin
          ctrl_d[c].state = CtxIssue;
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
        record_clear_o[c]                     = !abandon_i[c];
      end

      // Walk state, result and fill records. They follow the steps, answers
      // and restarts alone, and the control above decides whether they are
      // used, so the abandon and the issue grant stay off these bits and the
      // scope check only picks the start of the walk at the end. An abandoned
      // walk's state means nothing, and its records are cleared or dropped.
      start_again = (in_scope_i[c] && (ctrl[c].state inside {CtxIssue, CtxLookup, CtxAtomic})) ||
                    (done && (ctrl[c].restart || in_scope_i[c])) ||
                    (atomic_answer_i[c] && !atomic_error_i &&
                     !(atomic_match_i && !ctrl[c].restart && !in_scope_i[c]));
      if (vs_answer_i[c]) data_d[c].walk = vs_walk_i;
      else if (g_answer_i[c]) data_d[c].walk = g_walk_i;
      else if (done && !done_end_i) data_d[c].walk = done_state_i;
      if (start_again) data_d[c].walk = walk_start(info);

      if (done && done_end_i) data_d[c].result = done_result_i;
      if (atomic_answer_i[c] && atomic_error_i) begin
        data_d[c].result       = '0;
        data_d[c].result.fault = 1'b1;
        data_d[c].result.cause = CauseLoadAccess;
      end
      fill_take_o[c]   = done && done_fill_valid_i;
      atomic_take_o[c] = done && done_atomic_i;

      // Allocation. The data of a free context means nothing, so the next
      // free one loads the granted request in every cycle, and only the
      // control part waits for the merge compare.
      if (ctx_free_o[c] && (alloc_ctx_i == ctx_id_t'(c))) begin
        data_d[c].key    = alloc_key;
        data_d[c].modes  = alloc_modes;
        data_d[c].access = alloc_access;
        data_d[c].walk   = alloc_walk;
        data_d[c].result = alloc_result;
        data_d[c].epoch  = epoch_i;
      end
      if (abandon_i[c]) data_d[c].epoch = epoch_i;
      if (alloc_i && (alloc_ctx_i == ctx_id_t'(c))) record_clear_o[c] = 1'b1;
    end
  end

  always_comb begin
    start_d = '0;
    {start_d.look_vs, start_d.look_g} = alloc_looks;
    start_d.state = alloc_ends ? CtxDone : CtxLookup;
    start_d.targets = alloc_target;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCtx; c++) ctrl_q[c] <= '0;
      start_q <= '0;
      taken_q <= '0;
      for (int c = 0; c < NumCtx; c++) gone_q[c] <= '0;
      abandoned_q <= '0;
    end else begin
      ctrl_q  <= ctrl_d;
      start_q <= start_d;
      for (int c = 0; c < NumCtx; c++) taken_q[c] <= alloc_i && (alloc_ctx_i == ctx_id_t'(c));
      gone_q      <= gone_d;
      abandoned_q <= abandon_i;
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= data_d;
  end

`ifndef SYNTHESIS
  a_step_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    step_valid_i |-> (int'(step_ctx_i) < NumCtx) &&
                     (ctrl[ctx_idx_t'(step_ctx_i)].state == CtxBusy));
  a_done_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_i |-> ctrl[ctx_idx_t'(done_ctx_i)].state == CtxBusy);
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i |-> ctrl[ctx_idx_t'(alloc_ctx_i)].state == CtxFree);

  // reads since the walk started, restarted or was answered an update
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
        if (record_clear_o[c] || atomic_answer_i[c]) reads_q[c] <= '0;
        else if (issue_i && issue_grant_i[c] && (reads_q[c] <= CommitLimit)) begin
          reads_q[c] <= reads_q[c] + 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_check
    a_read_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_o[c] |-> reads_q[c] <= (data_q[c].access.commit ? CommitLimit : ReadLimit));
    a_atomic_answer_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      atomic_answer_i[c] |-> ctrl[c].state == CtxAtomicBusy);
    a_atomic_commit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      handed_i[c] |-> data_q[c].access.commit && data_q[c].access.ad);
    a_commit_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctx_valid_o[c] && data_q[c].access.commit |->
      $onehot(
      ctrl[c].targets
    ));
    a_atomic_from_step :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ctrl[c].state != CtxAtomic) &&
      !(done_valid_i && done_atomic_i && (done_ctx_i == ctx_id_t'(c)))
      |=> ctrl[c].state != CtxAtomic);
    a_single_stage_walk :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ctrl[c].state inside {CtxLookup, CtxIssue, CtxBusy}) && !data_q[c].key.ctx.virt |->
      !data_q[c].walk.g_stage);
    // a finished guest leaf passed the G-stage A and U checks, so its gperm
    // allows a read or a fetch, and a single-stage leaf has none
    a_guest_leaf :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ctrl[c].state == CtxDone) && !ctrl[c].abandoned && !data_q[c].result.fault &&
      !data_q[c].result.update |->
      data_q[c].result.perm.a &&
      (data_q[c].key.ctx.virt ? (data_q[c].result.gperm.r || data_q[c].result.gperm.x)
                              : (data_q[c].result.gperm == '0) && !data_q[c].result.vs_bare));
    // only a guest walk with a VS stage can end in an entry smaller than its
    // VS-stage leaf
    a_vs_level :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ctrl[c].state == CtxDone) && !ctrl[c].abandoned && !data_q[c].result.fault |->
      ((data_q[c].key.ctx.virt && !data_q[c].result.vs_bare) ?
       (data_q[c].result.vs_level >= data_q[c].result.level) :
       (data_q[c].result.vs_level == data_q[c].result.level)));
    a_looking :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl[c].state == CtxLookup |-> ctrl[c].look_vs || ctrl[c].look_g);
    a_guest_gpa :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ctrl[c].state == CtxDone) && !ctrl[c].abandoned && !data_q[c].key.ctx.virt |->
      (data_q[c].result.gpa == '0) && !data_q[c].result.implicit);
  end
`endif

endmodule
