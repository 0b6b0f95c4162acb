// Core TLB harness: gdt_core_tlb at the formal configuration with its
// environment held to the interface rules, one symbolic ROB index followed
// through requests, answers, squashes and promotions.
module gdt_core_tlb_fv
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter gdt_cfg_t    Cfg         = FormalCfg,
  parameter int unsigned RetireWidth = 3,    // most instructions retired per cycle
  parameter int unsigned WalkLatency = 4,    // prompt environment: walk answered by then
  parameter int unsigned FenceLatency = 4,   // prompt environment: fence done by then
  parameter int unsigned AnswerBound = 22,   // prompt environment: lookup answered by T+AnswerBound
  parameter bit          Prompt      = 1'b0, // environment answers promptly, no scopes
  parameter bit          FreeScopes  = 1'b0, // prompt environment with scopes that cover no key
  parameter int unsigned Window      = 16    // requests at most this far ahead of the retire pointer
) (
  input  logic       clk_i,
  input  ctrl_t      ctrl_i,
  input  logic       req_valid_i,
  input  core_req_t  req_i,
  input  rob_idx_t   retire_ptr_i,
  input  logic       squash_valid_i,
  input  rob_idx_t   squash_idx_i,
  input  csr_t       csr_i,
  input  logic       slc_req_ready_i,
  input  slice_rsp_t slc_rsp_i,
  input  logic       prm_ready_i,
  input  logic       walk_req_ready_i,
  input  logic       walk_rsp_valid_i,
  input  walk_rsp_t  walk_rsp_i,
  input  logic       fence_ready_i,
  input  logic       fence_done_i,
  input  logic       inv_valid_i,
  input  inv_flit_t  inv_flit_i,
  input  logic       ack_ready_i,
  input  rob_idx_t   track_rob_i      // symbolic ROB index, constant after reset
);

  localparam int unsigned CoreId        = 0;
  localparam int unsigned SliceLatency  = 5;
  localparam int unsigned AgeWidth      = 8;
  localparam int unsigned ShadowEntries = Cfg.ShadowEntries;
  localparam int unsigned WindowBits    = $clog2(Window);
  localparam int unsigned PageBits      = 3;
  localparam int unsigned FenceQueue    = 4;  // fence queue entries per core

  // Narrowed inputs
  // Addresses and translations vary over eight pages, two ASIDs and small
  // PPNs, and the CSRs select Bare or Sv48. Control paths see every case
  // that wider values could make, and the proof stays within minutes.
  core_req_t  req;
  csr_t       csr;
  slice_rsp_t slc_rsp;
  walk_rsp_t  walk_rsp;
  inv_flit_t  inv_flit;

  function automatic tlb_entry_t narrow_entry(tlb_entry_t entry);
    tlb_entry_t result;
    result          = '0;
    result.vpn      = vpn_t'(entry.vpn[PageBits-1:0]);
    result.level    = (entry.level == Level1G) ? Level2M : entry.level;
    result.vs_level = result.level;
    result.asid     = asid_t'(entry.asid[0]);
    result.g        = entry.g;
    result.ppn      = ppn_t'(entry.ppn[3:0]);
    result.perm     = entry.perm;
    return result;
  endfunction

  always_comb begin
    req            = req_i;
    req.va         = '0;
    req.va[PageOffWidth+:PageBits] = req_i.va[PageOffWidth+:PageBits];
    req.va[2:0]    = req_i.va[2:0];
    req.virt       = 1'b0;
    req.operand    = asid_t'(req_i.operand[0]);

    csr              = '0;
    csr.satp_mode    = csr_i.satp_mode[0] ? SatpSv48 : SatpBare;
    csr.satp_asid    = asid_t'(csr_i.satp_asid[0]);
    csr.mstatus_sum  = csr_i.mstatus_sum;
    csr.mstatus_mxr  = csr_i.mstatus_mxr;

    slc_rsp        = slc_rsp_i;
    slc_rsp.entry  = narrow_entry(slc_rsp_i.entry);

    walk_rsp         = '0;
    walk_rsp.targets = walk_rsp_i.targets;
    walk_rsp.dropped = walk_rsp_i.dropped;
    walk_rsp.cause   = walk_rsp_i.cause;
    walk_rsp.fault   = walk_rsp_i.fault;
    walk_rsp.entry   = narrow_entry(walk_rsp_i.entry);
    walk_rsp.epoch   = walk_rsp_i.epoch;

    inv_flit            = inv_flit_i;
    inv_flit.scope.vpn  = vpn_t'(inv_flit_i.scope.vpn[PageBits-1:0]);
    inv_flit.scope.asid = asid_t'(inv_flit_i.scope.asid[0]);
    inv_flit.scope.vmid = '0;
    inv_flit.scope.virt = 1'b0;
  end

  `include "gdt_fv_reset.svh"

  // Design outputs
  logic                      req_ready;
  logic                      hit_valid;
  core_rsp_t                 hit;
  logic                      refill_valid;
  core_rsp_t                 refill;
  logic                      slc_req_valid;
  slice_req_t                slc_req;
  logic                      slc_rsp_valid;
  logic                      prm_valid;
  promo_t                    prm;
  logic                      walk_req_valid;
  walk_req_t                 walk_req;
  logic [MaxMissEntries-1:0] miss_live;
  logic [MaxMissEntries-1:0] miss_nonspec;
  logic                      fence_valid;
  fence_req_t                fence;
  logic                      ack_valid;
  inv_flit_t                 ack_flit;
  core_events_t              events;

  gdt_core_tlb #(
    .Cfg   (Cfg),
    .CoreId(CoreId)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ctrl_i          (ctrl_i),
    .req_valid_i     (req_valid_i),
    .req_ready_o     (req_ready),
    .req_i           (req),
    .hit_valid_o     (hit_valid),
    .hit_o           (hit),
    .refill_valid_o  (refill_valid),
    .refill_o        (refill),
    .retire_ptr_i    (retire_ptr_i),
    .squash_valid_i  (squash_valid_i),
    .squash_idx_i    (squash_idx_i),
    .csr_i           (csr),
    .slc_req_valid_o (slc_req_valid),
    .slc_req_ready_i (slc_req_ready_i),
    .slc_req_o       (slc_req),
    .slc_rsp_valid_i (slc_rsp_valid),
    .slc_rsp_i       (slc_rsp),
    .prm_valid_o     (prm_valid),
    .prm_ready_i     (prm_ready_i),
    .prm_o           (prm),
    .wc_fill_valid_o (),
    .wc_fill_ready_i (1'b1),
    .wc_fill_o       (),
    .walk_req_valid_o(walk_req_valid),
    .walk_req_ready_i(walk_req_ready_i),
    .walk_req_o      (walk_req),
    .walk_rsp_valid_i(walk_rsp_valid_i),
    .walk_rsp_i      (walk_rsp),
    .miss_live_o     (miss_live),
    .miss_nonspec_o  (miss_nonspec),
    .fence_valid_o   (fence_valid),
    .fence_ready_i   (fence_ready_i),
    .fence_o         (fence),
    .fence_done_i    (fence_done_i),
    .inv_valid_i     (inv_valid_i),
    .inv_flit_i      (inv_flit),
    .ack_valid_o     (ack_valid),
    .ack_ready_i     (ack_ready_i),
    .ack_flit_o      (ack_flit),
    .events_o        (events)
  );

  // ---------------------------------------------------------------------------
  // Environment state
  // ---------------------------------------------------------------------------
  logic accept;
  logic squash_covers_track;

  assign accept = req_valid_i && req_ready;

  // Outstanding requests, kept in a window that moves with the retire
  // pointer. Bit k of outstanding_q stands for ROB index retire_prev_q + k,
  // and bit k of outstanding for retire_ptr_i + k.
  rob_idx_t                      retire_prev_q;
  rob_idx_t                      retire_step;
  logic [Window+RetireWidth-1:0] outstanding_q;
  logic [Window-1:0]             outstanding;
  logic [Window-1:0]             outstanding_d;
  logic                          retire_passes_outstanding;
  rob_idx_t                      request_age;

  function automatic logic in_window(rob_idx_t rob, rob_idx_t retire_ptr);
    return rob_age(rob, retire_ptr) < rob_idx_t'(Window);
  endfunction

  assign retire_step = rob_idx_t'(retire_ptr_i - retire_prev_q);
  assign request_age = rob_age(req.rob, retire_ptr_i);

  always_comb begin
    retire_passes_outstanding = 1'b0;
    for (int k = 0; k < RetireWidth; k++) begin
      if (k < int'(retire_step) && outstanding_q[k]) retire_passes_outstanding = 1'b1;
    end

    outstanding = '0;
    for (int k = 0; k < Window; k++) begin
      for (int d = 0; d <= RetireWidth; d++) begin
        if (int'(retire_step) == d) outstanding[k] = outstanding_q[k+d];
      end
    end

    outstanding_d = outstanding;
    for (int k = 0; k < Window; k++) begin
      if (squash_valid_i &&
          rob_squashed(rob_idx_t'(retire_ptr_i + k), squash_idx_i, retire_ptr_i)) begin
        outstanding_d[k] = 1'b0;
      end
    end
    if (hit_valid && in_window(hit.rob, retire_ptr_i)) begin
      outstanding_d[rob_age(hit.rob, retire_ptr_i)] = 1'b0;
    end
    if (refill_valid && in_window(refill.rob, retire_ptr_i)) begin
      outstanding_d[rob_age(refill.rob, retire_ptr_i)] = 1'b0;
    end
    if (accept && in_window(req.rob, retire_ptr_i) &&
        !(squash_valid_i && rob_squashed(req.rob, squash_idx_i, retire_ptr_i))) begin
      outstanding_d[request_age] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) retire_prev_q <= retire_ptr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) outstanding_q <= '0;
    else         outstanding_q <= (Window + RetireWidth)'(outstanding_d);
  end

  // Slice answers, five cycles after each admit
  logic     [SliceLatency-1:0] admit_pipe_q;
  miss_id_t [SliceLatency-1:0] admit_miss_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_pipe_q <= '0;
      admit_miss_q <= '0;
    end else begin
      admit_pipe_q <= {admit_pipe_q[SliceLatency-2:0], slc_req_valid && slc_req_ready_i};
      admit_miss_q <= {admit_miss_q[SliceLatency-2:0], slc_req.miss};
    end
  end

  assign slc_rsp_valid = admit_pipe_q[SliceLatency-1];

  // Walks asked for and not yet answered, per miss entry, with their age
  logic [MaxMissEntries-1:0]                walk_asked_q;
  logic [MaxMissEntries-1:0][AgeWidth-1:0]  walk_age_q;
  logic [MaxMissEntries-1:0]                walk_target;

  assign walk_target = walk_rsp_valid_i ? MaxMissEntries'(walk_rsp.targets[CoreId]) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_asked_q <= '0;
      walk_age_q   <= '0;
    end else begin
      for (int e = 0; e < MaxMissEntries; e++) begin
        if (walk_req_valid && walk_req_ready_i && walk_req.miss == miss_id_t'(e)) begin
          walk_asked_q[e] <= 1'b1;
          walk_age_q[e]   <= '0;
        end else if (walk_target[e]) begin
          walk_asked_q[e] <= 1'b0;
        end else if (walk_asked_q[e] && walk_age_q[e] != '1) begin
          walk_age_q[e] <= walk_age_q[e] + 1'b1;
        end
      end
    end
  end

  // Fences sent and not yet done
  logic [1:0]          fences_open_q;
  logic [AgeWidth-1:0] fence_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fences_open_q <= '0;
      fence_age_q   <= '0;
    end else begin
      fences_open_q <= fences_open_q + 2'(fence_valid && fence_ready_i) - 2'(fence_done_i);
      if (fence_valid && fence_ready_i) fence_age_q <= '0;
      else if (fence_age_q != '1)       fence_age_q <= fence_age_q + 1'b1;
    end
  end

  // Fence order bound
  // A new fence must be younger than the last fence taken. Once a squash
  // covers that fence, it must be younger than the squash index instead,
  // because the instructions up to that index kept their place in program
  // order. The bound lapses when the retire pointer passes it.
  rob_idx_t fence_bound_q;
  logic     fence_bound_live_q;
  logic     fence_bound_live;
  logic     fence_accept;
  logic     fence_in_order;

  assign fence_accept     = accept && is_fence(req.access) &&
                            !(squash_valid_i && rob_squashed(req.rob, squash_idx_i, retire_ptr_i));
  assign fence_bound_live = fence_bound_live_q && !rob_retired(fence_bound_q, retire_ptr_i);
  assign fence_in_order   = !fence_bound_live || rob_older(fence_bound_q, req.rob, retire_ptr_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_bound_q      <= '0;
      fence_bound_live_q <= 1'b0;
    end else if (fence_accept) begin
      fence_bound_q      <= req.rob;
      fence_bound_live_q <= 1'b1;
    end else if (!fence_bound_live) begin
      fence_bound_live_q <= 1'b0;
    end else if (squash_valid_i && rob_squashed(fence_bound_q, squash_idx_i, retire_ptr_i)) begin
      fence_bound_q <= squash_idx_i;
    end
  end

  // Epoch of the groups, which the engine numbers in order
  epoch_t epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) epoch_q <= '0;
    else if (inv_valid_i) epoch_q <= inv_flit.epoch;
  end

  // last scope of a group in the leaf's input register
  logic scope_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) scope_last_q <= 1'b0;
    else scope_last_q <= inv_valid_i && inv_flit.last;
  end

  // Symbolic ROB index
  rob_idx_t track_q;

  always_ff @(posedge clk_i) track_q <= track_rob_i;

  // ---------------------------------------------------------------------------
  // Interface rules
  // ---------------------------------------------------------------------------
  f_track_constant : assume property (@(posedge clk_i)
    !rst_ni || track_rob_i == track_q);

  // The design compares ROB indices only by their distance, so the retire
  // pointer may start at zero without loss of generality
  f_retire_start : assume property (@(posedge clk_i)
    rst_ni || retire_ptr_i == '0);

  // Retire pointer moves forward by at most RetireWidth and never past a
  // request still waiting for its answer
  f_retire_step : assume property (@(posedge clk_i)
    !rst_ni || int'(retire_step) <= RetireWidth);
  f_retire_order : assume property (@(posedge clk_i)
    !rst_ni || !retire_passes_outstanding);

  // A squash index lies in the ROB window, or is the retire pointer minus one
  f_squash_window : assume property (@(posedge clk_i)
    !rst_ni || !squash_valid_i || !rob_retired(squash_idx_i, retire_ptr_i) ||
    squash_idx_i == rob_idx_t'(retire_ptr_i - 1));

  // A request is in the window and its ROB index has nothing outstanding
  f_request_window : assume property (@(posedge clk_i)
    !rst_ni || !req_valid_i || in_window(req.rob, retire_ptr_i));
  f_request_unique : assume property (@(posedge clk_i)
    !rst_ni || !req_valid_i || !outstanding[WindowBits'(request_age)]);

  // The slice answers exactly five cycles after admitting, for that entry
  f_slice_answer : assume property (@(posedge clk_i)
    !rst_ni || !slc_rsp_valid ||
    (slc_rsp.core == core_id_t'(CoreId) && slc_rsp.miss == admit_miss_q[SliceLatency-1]));

  // Walk results only for entries that asked
  f_walk_targets : assume property (@(posedge clk_i)
    !rst_ni || (walk_target & ~walk_asked_q) == '0);

  // One fence done per fence sent
  f_fence_done : assume property (@(posedge clk_i)
    !rst_ni || !fence_done_i || fences_open_q != '0);

  // Scopes only, numbered in order, and a new group's last scope only once
  // the previous acknowledgment has gone. The leaf holds a scope for one
  // cycle before it applies it, so a last scope in that register counts as
  // an acknowledgment still owed.
  f_inv_scope : assume property (@(posedge clk_i)
    !rst_ni || !inv_valid_i || inv_flit.kind == FlitScope);
  f_inv_epoch : assume property (@(posedge clk_i)
    !rst_ni || !inv_valid_i || inv_flit.epoch == epoch_q ||
    inv_flit.epoch == epoch_t'(epoch_q + 1));
  f_inv_acked : assume property (@(posedge clk_i)
    !rst_ni || !inv_valid_i || !inv_flit.last || (!scope_last_q && (!ack_valid || ack_ready_i)));

  // Fences come in program order (interface specification, Fences), and the
  // fence queue relies on it, because a squash may then only drop its young
  // end. The proofs leave the order free, which only adds behaviour.
`ifndef FORMAL
  a_fence_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fence_accept |-> fence_in_order);
`endif

  // Prompt environment: the slice admits every lookup, every walk is
  // answered WalkLatency cycles after its request, fences finish within
  // their latency, nothing is dropped or stale, and no scopes or squashes
  // arrive
  if (Prompt) begin : g_prompt
    for (genvar e = 0; e < Cfg.MissEntries; e++) begin : g_walk
      f_walk_prompt : assume property (@(posedge clk_i)
        !rst_ni || !walk_asked_q[e] || (walk_target[e] == (walk_age_q[e] == AgeWidth'(WalkLatency))));
    end

    f_slice_ready : assume property (@(posedge clk_i) !rst_ni || slc_req_ready_i);
    f_walk_ready : assume property (@(posedge clk_i) !rst_ni || walk_req_ready_i);
    f_fence_ready : assume property (@(posedge clk_i) !rst_ni || fence_ready_i);
    f_fence_prompt : assume property (@(posedge clk_i)
      !rst_ni || fences_open_q == '0 || fence_age_q < AgeWidth'(FenceLatency) || fence_done_i);
    if (!FreeScopes) begin : g_no_scopes
      f_no_scopes : assume property (@(posedge clk_i) !rst_ni || !inv_valid_i);
    end
    f_no_squash : assume property (@(posedge clk_i) !rst_ni || !squash_valid_i);

    f_walk_kept : assume property (@(posedge clk_i)
      !rst_ni || !walk_rsp_valid_i || (!walk_rsp.dropped && walk_rsp.epoch == epoch_q));
    f_slice_current : assume property (@(posedge clk_i)
      !rst_ni || !slc_rsp_valid || slc_rsp.epoch == epoch_q);
    f_ack_ready : assume property (@(posedge clk_i) !rst_ni || ack_ready_i);
    f_prm_ready : assume property (@(posedge clk_i) !rst_ni || prm_ready_i);
  end

  // ---------------------------------------------------------------------------
  // Tracked request
  // ---------------------------------------------------------------------------
  logic                track_live_q;
  logic                track_fence_q;
  logic [AgeWidth-1:0] track_age_q;
  logic                track_accept;
  logic                track_hit_answer;
  logic                track_refill_answer;
  logic                track_answer;

  assign squash_covers_track = squash_valid_i && rob_squashed(track_q, squash_idx_i, retire_ptr_i);
  assign track_accept        = accept && req.rob == track_q && !squash_covers_track;
  assign track_hit_answer    = hit_valid && hit.rob == track_q;
  assign track_refill_answer = refill_valid && refill.rob == track_q;
  assign track_answer        = track_hit_answer || track_refill_answer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_live_q  <= 1'b0;
      track_fence_q <= 1'b0;
      track_age_q   <= '0;
    end else if (track_accept) begin
      track_live_q  <= 1'b1;
      track_fence_q <= is_fence(req.access);
      track_age_q   <= '0;
    end else begin
      if (track_answer || squash_covers_track) track_live_q <= 1'b0;
      if (track_age_q != '1) track_age_q <= track_age_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // One answer per request
  // ---------------------------------------------------------------------------
  // An answer belongs to a live request, and never to one whose squash is
  // presented in the same cycle
  f_answer_live : assert property (@(posedge clk_i)
    !rst_ni || !track_answer || (track_live_q && !squash_covers_track));

  // At most one answer, so never on both lanes at once
  f_answer_once : assert property (@(posedge clk_i)
    !rst_ni || !(track_hit_answer && track_refill_answer));

  // The hit lane answers exactly at T+2
  f_hit_at_two : assert property (@(posedge clk_i)
    !rst_ni || !track_hit_answer || (track_age_q == AgeWidth'(1) && !track_fence_q));

  // Fence acknowledgments answer fences, lookups get translations
  f_ack_kind : assert property (@(posedge clk_i)
    !rst_ni || !track_refill_answer || refill.fence_ack == track_fence_q);

  // Walk answer waiting on the refill lane
  // From the cycle the tracked lookup's waiter holds a result, ready stays
  // low, so only answers owed to requests already taken can go first: the
  // other waiters, at most one fence acknowledgment per fence queue entry,
  // and the cycles in which a scope is applied.
  logic                track_pending;
  logic [AgeWidth-1:0] wait_lost_q;
  logic [AgeWidth-1:0] wait_scopes_q;
  logic [AgeWidth-1:0] wait_acks_q;

  always_comb begin
    track_pending = 1'b0;
    for (int w = 0; w < Cfg.WaiterSlots; w++) begin
      if (u_dut.u_miss.u_answer.pending_i[w] && u_dut.u_miss.u_answer.live_i[w] &&
          u_dut.u_miss.u_answer.rob_i[w] == track_q) begin
        track_pending = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_lost_q   <= '0;
      wait_scopes_q <= '0;
      wait_acks_q   <= '0;
    end else if (!track_pending || track_answer) begin
      wait_lost_q   <= '0;
      wait_scopes_q <= '0;
      wait_acks_q   <= '0;
    end else begin
      if (wait_lost_q != '1) wait_lost_q <= wait_lost_q + 1'b1;
      if (u_dut.inv_apply && wait_scopes_q != '1) wait_scopes_q <= wait_scopes_q + 1'b1;
      if (refill_valid && refill.fence_ack && wait_acks_q != '1) begin
        wait_acks_q <= wait_acks_q + 1'b1;
      end
    end
  end

  f_pending_bound : assert property (@(posedge clk_i)
    !rst_ni || !track_pending ||
    wait_lost_q <= AgeWidth'(Cfg.WaiterSlots - 1 + FenceQueue) + wait_scopes_q);
  f_pending_acks : assert property (@(posedge clk_i)
    !rst_ni || wait_acks_q <= AgeWidth'(FenceQueue));

  // Prompt environment: every lookup is answered within its bound
  if (Prompt && !FreeScopes) begin : g_bound
    f_answer_bound : assert property (@(posedge clk_i)
      !rst_ni || !track_live_q || track_fence_q || track_age_q < AgeWidth'(AnswerBound));
  end

  // Scopes that cover no key of the miss handler send nothing back to its
  // lookup. Each one still takes the refill lane for its cycle, so the
  // bound grows by one per scope applied while the request waits. A scope
  // covers a key when it removes a non-global entry of the key's context in
  // the key's 512 GiB region, and every page here lies in one region.
  if (Prompt && FreeScopes) begin : g_free_scopes
    logic [AgeWidth-1:0] track_scopes_q;
    logic                scope_covers_key;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        track_scopes_q <= '0;
      end else if (track_accept) begin
        track_scopes_q <= '0;
      end else if (inv_valid_i && track_scopes_q != '1) begin
        track_scopes_q <= track_scopes_q + 1'b1;
      end
    end

    always_comb begin
      scope_covers_key = 1'b0;
      for (int e = 0; e < Cfg.MissEntries; e++) begin
        tlb_entry_t probe;
        probe      = '0;
        probe.vpn  = inv_flit.scope.vpn;
        probe.virt = u_dut.u_miss.ent_ctx[e].virt;
        probe.asid = u_dut.u_miss.ent_ctx[e].asid;
        probe.vmid = u_dut.u_miss.ent_ctx[e].vmid;
        if (!u_dut.u_miss.ent_free[e] && scope_match(inv_flit.scope, probe)) begin
          scope_covers_key = 1'b1;
        end
      end
    end

    f_scopes_miss_keys : assume property (@(posedge clk_i)
      !rst_ni || !inv_valid_i || !scope_covers_key);
    f_answer_bound_scopes : assert property (@(posedge clk_i)
      !rst_ni || !track_live_q || track_fence_q ||
      track_age_q < AgeWidth'(AnswerBound) + track_scopes_q);
    c_answer_after_scopes : cover property (@(posedge clk_i)
      rst_ni && track_refill_answer && !track_fence_q && track_scopes_q >= AgeWidth'(2));
  end

`ifndef FORMAL
  a_answer_live : assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_answer |-> track_live_q && !squash_covers_track);
  a_hit_at_two : assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_hit_answer |-> $past(track_accept, 2));
  a_no_second_answer : assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_answer |=> !track_answer);
  a_squash_silences : assert property (@(posedge clk_i) disable iff (!rst_ni)
    squash_covers_track |-> !track_answer);
  if (Prompt) begin : g_bound_sva
    a_answer_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
      track_accept && !is_fence(req.access) |-> ##[2:AnswerBound + 1] !track_live_q);
  end
`endif

  // ---------------------------------------------------------------------------
  // Squash: nothing of a squashed instruction is promoted
  // ---------------------------------------------------------------------------
  // squashed_track_q is set once a squash covering the symbolic index has
  // been presented, and cleared when a new request with that index comes in.
  // While it is set, no shadow entry owned by the index may be written into
  // an L1 or sent to a slice.
  logic                     squashed_track_q;
  logic [ShadowEntries-1:0] itlb_insert_track;
  logic [ShadowEntries-1:0] dtlb_insert_track;
  logic [ShadowEntries-1:0] slice_record_track;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      squashed_track_q <= 1'b0;
    end else if (accept && req.rob == track_q && !squash_covers_track) begin
      squashed_track_q <= 1'b0;
    end else if (squash_covers_track) begin
      squashed_track_q <= 1'b1;
    end
  end

  // The miss handler never names the index as an owner once its squash has
  // been presented, unless it came back as a new request. An insert in the
  // squash cycle itself is dropped by the shadow buffer.
  logic insert_names_track;

  assign insert_names_track =
    u_dut.shadow_ins_valid &&
    ((u_dut.shadow_ins.itlb_owner_valid && u_dut.shadow_ins.itlb_owner == track_q) ||
     (u_dut.shadow_ins.dtlb_owner_valid && u_dut.shadow_ins.dtlb_owner == track_q));

  f_no_squashed_owner : assert property (@(posedge clk_i)
    !rst_ni || !squashed_track_q || !insert_names_track);

  // The promotion of each shadow entry and the owners it is made for. An L1
  // insert is made for the owner of that L1, and a slice record for the
  // owners that have retired (state Retired or Done, upper state bit set).
  logic [ShadowEntries-1:0] itlb_owner_track;
  logic [ShadowEntries-1:0] dtlb_owner_track;
  logic [ShadowEntries-1:0] itlb_owner_retired;
  logic [ShadowEntries-1:0] dtlb_owner_retired;

  always_comb begin
    for (int i = 0; i < ShadowEntries; i++) begin
      itlb_owner_track[i]   = u_dut.u_shadow.itlb_owner_q[i].rob == track_q;
      dtlb_owner_track[i]   = u_dut.u_shadow.dtlb_owner_q[i].rob == track_q;
      itlb_owner_retired[i] = u_dut.u_shadow.itlb_owner_q[i].state[1];
      dtlb_owner_retired[i] = u_dut.u_shadow.dtlb_owner_q[i].state[1];
      itlb_insert_track[i]  = u_dut.u_shadow.itlb_head[i] && itlb_owner_track[i];
      dtlb_insert_track[i]  = u_dut.u_shadow.dtlb_head[i] && dtlb_owner_track[i];
      slice_record_track[i] = u_dut.u_shadow.slice_head[i] && u_dut.u_shadow.prm_load &&
                              ((itlb_owner_retired[i] && itlb_owner_track[i]) ||
                               (dtlb_owner_retired[i] && dtlb_owner_track[i]));
    end
  end

  f_no_squashed_itlb : assert property (@(posedge clk_i)
    !rst_ni || !squashed_track_q || itlb_insert_track == '0);
  f_no_squashed_dtlb : assert property (@(posedge clk_i)
    !rst_ni || !squashed_track_q || dtlb_insert_track == '0);
  f_no_squashed_slice : assert property (@(posedge clk_i)
    !rst_ni || !squashed_track_q || slice_record_track == '0);

  // The L1 insert of a head leaves from the stage register in the next
  // cycle, and no squash of its owner may reach it there
  logic itlb_stage_track_q;
  logic dtlb_stage_track_q;
  logic stage_track;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itlb_stage_track_q <= 1'b0;
      dtlb_stage_track_q <= 1'b0;
    end else begin
      itlb_stage_track_q <= itlb_insert_track != '0;
      dtlb_stage_track_q <= dtlb_insert_track != '0;
    end
  end

  assign stage_track = (u_dut.itlb_ins_valid && itlb_stage_track_q) ||
                       (u_dut.dtlb_ins_valid && dtlb_stage_track_q);

  f_no_squashed_stage : assert property (@(posedge clk_i)
    !rst_ni || !squashed_track_q || !stage_track);

  // Every L1 insert and slice record is triggered by an owner that has retired
  logic [ShadowEntries-1:0] promote_unretired;

  always_comb begin
    for (int i = 0; i < ShadowEntries; i++) begin
      promote_unretired[i] =
        (u_dut.u_shadow.itlb_head[i] &&
         !rob_retired(u_dut.u_shadow.itlb_owner_q[i].rob, retire_ptr_i)) ||
        (u_dut.u_shadow.dtlb_head[i] &&
         !rob_retired(u_dut.u_shadow.dtlb_owner_q[i].rob, retire_ptr_i)) ||
        (u_dut.u_shadow.slice_head[i] && u_dut.u_shadow.prm_load &&
         !(itlb_owner_retired[i] && rob_retired(u_dut.u_shadow.itlb_owner_q[i].rob, retire_ptr_i)) &&
         !(dtlb_owner_retired[i] && rob_retired(u_dut.u_shadow.dtlb_owner_q[i].rob, retire_ptr_i)));
    end
  end

  f_promote_retired : assert property (@(posedge clk_i)
    !rst_ni || promote_unretired == '0);

  // Entries made for the followed index
  // An older access may take over a shadow entry that a younger one made,
  // and its retirement then promotes the entry. Without the younger access
  // it would have made the same entry, but only if its own L1 missed in
  // T+1 and its page selects the slice the entry came from (its source
  // slice). An owner that took an entry over in any other way rides on it.
  // Once the maker's squash has been presented, no L1 insert or slice
  // record of its entry may then be triggered by riding owners alone.
  logic                     s1_l1_match;
  slice_id_t                s1_slice;
  logic [ShadowEntries-1:0] own_slice;
  logic [ShadowEntries-1:0] own_path;
  logic [ShadowEntries-1:0] page_match;
  logic [ShadowEntries-1:0] claimable;
  logic [ShadowEntries-1:0] itlb_claim;
  logic [ShadowEntries-1:0] dtlb_claim;
  logic [ShadowEntries-1:0] made_by_track_q;
  logic [ShadowEntries-1:0] itlb_rides_q;
  logic [ShadowEntries-1:0] dtlb_rides_q;
  slice_id_t                source_slice_q [ShadowEntries];

  assign s1_l1_match = u_dut.s1_fetch ? (|u_dut.u_itlb.usable) : (|u_dut.u_dtlb.usable);
  assign s1_slice    = slice_hash(u_dut.s1_vpn, Cfg.NumSlices);

  // A claim names the T+1 lookup as a new owner of an entry that stays
  always_comb begin
    for (int i = 0; i < ShadowEntries; i++) begin
      own_slice[i]  = s1_slice == source_slice_q[i];
      own_path[i]   = !s1_l1_match && own_slice[i];
      page_match[i] = u_dut.u_shadow.valid_q[i] &&
                      entry_match(u_dut.u_shadow.entry_q[i], u_dut.s1_vpn, u_dut.s1_decode_q.ctx,
                                  ctrl_i.shared_ids);
      claimable[i]  = u_dut.s1_fetch ?
        (u_dut.u_shadow.itlb_owner_q[i].state == 2'd0 ||
         (u_dut.u_shadow.itlb_owner_q[i].state == 2'd1 &&
          rob_older(u_dut.s1_req_q.rob, u_dut.u_shadow.itlb_owner_q[i].rob, u_dut.retire_q))) :
        (u_dut.u_shadow.dtlb_owner_q[i].state == 2'd0 ||
         (u_dut.u_shadow.dtlb_owner_q[i].state == 2'd1 &&
          rob_older(u_dut.s1_req_q.rob, u_dut.u_shadow.dtlb_owner_q[i].rob, u_dut.retire_q)));
      itlb_claim[i] = u_dut.s1_lookup && u_dut.u_shadow.valid_q[i] &&
                      !u_dut.u_shadow.ins_here[i] &&
                      u_dut.u_shadow.itlb_owner_d[i].state == 2'd1 &&
                      u_dut.u_shadow.itlb_owner_d[i].rob == u_dut.s1_req_q.rob &&
                      !(u_dut.u_shadow.itlb_owner_q[i].state == 2'd1 &&
                        u_dut.u_shadow.itlb_owner_q[i].rob == u_dut.s1_req_q.rob);
      dtlb_claim[i] = u_dut.s1_lookup && u_dut.u_shadow.valid_q[i] &&
                      !u_dut.u_shadow.ins_here[i] &&
                      u_dut.u_shadow.dtlb_owner_d[i].state == 2'd1 &&
                      u_dut.u_shadow.dtlb_owner_d[i].rob == u_dut.s1_req_q.rob &&
                      !(u_dut.u_shadow.dtlb_owner_q[i].state == 2'd1 &&
                        u_dut.u_shadow.dtlb_owner_q[i].rob == u_dut.s1_req_q.rob);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      made_by_track_q <= '0;
      itlb_rides_q    <= '0;
      dtlb_rides_q    <= '0;
    end else begin
      for (int i = 0; i < ShadowEntries; i++) begin
        if (u_dut.u_shadow.ins_here[i]) begin
          made_by_track_q[i] <= insert_names_track;
          itlb_rides_q[i]    <= 1'b0;
          dtlb_rides_q[i]    <= 1'b0;
        end else begin
          if (itlb_claim[i]) itlb_rides_q[i] <= !own_path[i];
          if (dtlb_claim[i]) dtlb_rides_q[i] <= !own_path[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < ShadowEntries; i++) begin
      if (u_dut.u_shadow.ins_here[i]) source_slice_q[i] <= u_dut.shadow_ins.slice;
    end
  end

  logic [ShadowEntries-1:0] itlb_insert_ride;
  logic [ShadowEntries-1:0] dtlb_insert_ride;
  logic [ShadowEntries-1:0] slice_record_ride;

  always_comb begin
    for (int i = 0; i < ShadowEntries; i++) begin
      itlb_insert_ride[i]  = made_by_track_q[i] && u_dut.u_shadow.itlb_head[i] && itlb_rides_q[i];
      dtlb_insert_ride[i]  = made_by_track_q[i] && u_dut.u_shadow.dtlb_head[i] && dtlb_rides_q[i];
      slice_record_ride[i] = made_by_track_q[i] && u_dut.u_shadow.slice_head[i] &&
                             u_dut.u_shadow.prm_load &&
                             !(itlb_owner_retired[i] && !itlb_rides_q[i]) &&
                             !(dtlb_owner_retired[i] && !dtlb_rides_q[i]);
    end
  end

  f_no_squashed_made_itlb : assert property (@(posedge clk_i)
    !rst_ni || !squashed_track_q || itlb_insert_ride == '0);
  f_no_squashed_made_dtlb : assert property (@(posedge clk_i)
    !rst_ni || !squashed_track_q || dtlb_insert_ride == '0);
  f_no_squashed_made_slice : assert property (@(posedge clk_i)
    !rst_ni || !squashed_track_q || slice_record_ride == '0);

`ifndef FORMAL
  a_no_squashed_itlb : assert property (@(posedge clk_i) disable iff (!rst_ni)
    squashed_track_q |-> itlb_insert_track == '0);
  a_no_squashed_dtlb : assert property (@(posedge clk_i) disable iff (!rst_ni)
    squashed_track_q |-> dtlb_insert_track == '0);
  a_no_squashed_slice : assert property (@(posedge clk_i) disable iff (!rst_ni)
    squashed_track_q |-> slice_record_track == '0);
  a_promote_retired : assert property (@(posedge clk_i) disable iff (!rst_ni)
    u_dut.u_shadow.prm_load || u_dut.itlb_ins_valid || u_dut.dtlb_ins_valid |->
      promote_unretired == '0);
  a_no_squashed_made : assert property (@(posedge clk_i) disable iff (!rst_ni)
    squashed_track_q |-> (itlb_insert_ride | dtlb_insert_ride | slice_record_ride) == '0);
`endif

  // An access meets an entry of its page that it could take over, while its
  // own L1 matches, or from a page of another slice where there is one
  c_l1_hit_meets_entry : cover property (@(posedge clk_i)
    rst_ni && u_dut.s1_lookup && s1_l1_match && (page_match & own_slice & claimable) != '0);
  if (Cfg.NumSlices > 1) begin : g_other_slice
    c_other_slice_meets_entry : cover property (@(posedge clk_i)
      rst_ni && u_dut.s1_lookup && !s1_l1_match && (page_match & ~own_slice & claimable) != '0);
  end

  // ---------------------------------------------------------------------------
  // Epoch of walk inserts
  // ---------------------------------------------------------------------------
  // The miss handler drops a walk result older than the core's epoch, and the
  // shadow buffer checks the insert again in the cycle it arrives. A walk
  // insert that waits in the miss handler's spare register behind an L2-hit
  // insert arrives a cycle late, after a scope of a new group may have moved
  // the epoch, so only the shadow buffer's check can drop it.
  logic walk_insert;
  logic walk_insert_stale;

  assign walk_insert       = u_dut.shadow_ins_valid && u_dut.shadow_ins.from_walk;
  assign walk_insert_stale = walk_insert && epoch_stale(u_dut.shadow_ins.epoch, u_dut.epoch_q);

  f_stale_walk_refused : assert property (@(posedge clk_i)
    !rst_ni || !walk_insert_stale || !u_dut.u_shadow.ins_ok);

`ifndef FORMAL
  a_stale_walk_refused : assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_insert_stale |-> !u_dut.u_shadow.ins_ok);
`endif

  // Reachability
  c_walk_insert : cover property (@(posedge clk_i) rst_ni && walk_insert);
  c_walk_insert_stale : cover property (@(posedge clk_i) rst_ni && walk_insert_stale);
  c_hit_answer : cover property (@(posedge clk_i) rst_ni && track_hit_answer);
  c_refill_answer : cover property (@(posedge clk_i)
    rst_ni && track_refill_answer && !refill.fence_ack);
  c_fence_answer : cover property (@(posedge clk_i)
    rst_ni && track_refill_answer && refill.fence_ack);
  c_squash_live : cover property (@(posedge clk_i) rst_ni && track_live_q && squash_covers_track);
  c_itlb_insert : cover property (@(posedge clk_i) rst_ni && u_dut.itlb_ins_valid);
  c_dtlb_insert : cover property (@(posedge clk_i) rst_ni && u_dut.dtlb_ins_valid);
  c_slice_record : cover property (@(posedge clk_i) rst_ni && u_dut.u_shadow.prm_load);
  c_promotion_after_squash : cover property (@(posedge clk_i)
    rst_ni && squashed_track_q &&
    (u_dut.u_shadow.prm_load || u_dut.itlb_ins_valid || u_dut.dtlb_ins_valid));

endmodule

`ifndef FORMAL
// Random driver for the core TLB harness in the simulator. It keeps to the
// same interface rules that the proof assumes, reading the harness's own
// bookkeeping to do so.
module tb_core_tlb_fv
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter bit Prompt      = 1'b0,
  parameter bit StaleInsert = 1'b0  // replays the stale walk insert, round after round
);

  localparam int unsigned SimCycles   = 20000;
  localparam int unsigned TopupCycles = 4000;   // directed top-up after the random phase, at most
  localparam int unsigned Pages       = 6;

  logic       clk;
  ctrl_t      ctrl;
  logic       req_valid;
  core_req_t  req;
  rob_idx_t   retire_ptr;
  logic       squash_valid;
  rob_idx_t   squash_idx;
  csr_t       csr;
  logic       slc_req_ready;
  slice_rsp_t slc_rsp;
  logic       prm_ready;
  logic       walk_req_ready;
  logic       walk_rsp_valid;
  walk_rsp_t  walk_rsp;
  logic       fence_ready;
  logic       fence_done;
  logic       inv_valid;
  inv_flit_t  inv_flit;
  logic       ack_ready;
  rob_idx_t   track_rob;

  gdt_core_tlb_fv #(
    .Prompt(Prompt)
  ) u_harness (
    .clk_i           (clk),
    .ctrl_i          (ctrl),
    .req_valid_i     (req_valid),
    .req_i           (req),
    .retire_ptr_i    (retire_ptr),
    .squash_valid_i  (squash_valid),
    .squash_idx_i    (squash_idx),
    .csr_i           (csr),
    .slc_req_ready_i (slc_req_ready),
    .slc_rsp_i       (slc_rsp),
    .prm_ready_i     (prm_ready),
    .walk_req_ready_i(walk_req_ready),
    .walk_rsp_valid_i(walk_rsp_valid),
    .walk_rsp_i      (walk_rsp),
    .fence_ready_i   (fence_ready),
    .fence_done_i    (fence_done),
    .inv_valid_i     (inv_valid),
    .inv_flit_i      (inv_flit),
    .ack_ready_i     (ack_ready),
    .track_rob_i     (track_rob)
  );

  `include "gdt_fv_driver.svh"

  // A few pages, so that lookups hit, merge and collide
  function automatic logic [XLEN-1:0] random_va();
    logic [XLEN-1:0] va;
    va        = '0;
    va[11:0]  = 12'($urandom);
    va[14:12] = 3'($urandom_range(Pages - 1));
    va[30]    = chance(20);
    return va;
  endfunction

  function automatic access_e random_access();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 30) return AccFetch;
    if (pick < 65) return AccLoad;
    if (pick < 93) return AccStore;
    if (pick < 95) return AccSinvalVma;
    if (pick < 97) return AccHinvalGvma;
    return AccSfenceVma;
  endfunction

  function automatic tlb_entry_t random_entry();
    tlb_entry_t entry;
    entry        = '0;
    entry.vpn    = vpn_t'($urandom_range(Pages - 1));
    entry.level  = Level4K;
    entry.asid   = asid_t'(1);
    entry.ppn    = ppn_t'($urandom);
    entry.perm   = '{r: 1'b1, w: chance(70), x: chance(50), u: 1'b0, a: 1'b1, d: chance(70)};
    return entry;
  endfunction

  int unsigned cycle;
  int unsigned answers;
  int unsigned squashes_live;
  int unsigned squash_promotions;
  int unsigned promotions;
  int unsigned longest;
  int unsigned stale_inserts;
  int unsigned l1_hit_meets;
  int unsigned other_slice_meets;

  // Directed top-up
  // The random phase may never squash the tracked index while it is live,
  // depending on the simulator's random stream. The top-up then lets every
  // outstanding request finish, so that no fence holds the port, and brings
  // the retire pointer up to the tracked index. It squashes a load at that
  // index in the cycle after its acceptance and runs random traffic on the
  // other indices until a promotion follows the squash.
  typedef enum int unsigned {
    TopupDrain,
    TopupLookup,
    TopupSquash,
    TopupPromote
  } topup_stage_e;

  logic         topup;
  topup_stage_e topup_stage;
  int unsigned  topup_cycles;

  // Stimulus for the next cycle, drawn on the falling edge
  always @(negedge clk) begin
    rob_idx_t candidate;
    rob_idx_t age;
    int unsigned step;
    int unsigned free_step;

    // Retire pointer, never past a request still waiting, and at zero in reset
    free_step = 0;
    while (free_step < 3 && !u_harness.outstanding_q[free_step]) free_step++;
    step = chance(25) ? $urandom_range(free_step) : 0;
    if (!u_harness.rst_ni) step = 0;
    retire_ptr = rob_idx_t'(retire_ptr + step);

    // Squash
    squash_valid = !Prompt && chance(4);
    if (chance(20)) squash_idx = rob_idx_t'(retire_ptr - 1);
    else            squash_idx = rob_idx_t'(retire_ptr + $urandom_range(12));
    if (!Prompt && u_harness.track_live_q && chance(10)) begin
      squash_valid = 1'b1;
      squash_idx   = rob_idx_t'(track_rob - 1 - $urandom_range(1));
      if (!rob_older(squash_idx, track_rob, retire_ptr)) squash_idx = rob_idx_t'(retire_ptr - 1);
    end

    // Request, inside the window and with nothing outstanding on its index
    candidate = chance(50) ? track_rob : rob_idx_t'(retire_ptr + $urandom_range(15));
    age       = rob_age(candidate, retire_ptr);
    req           = '0;
    req.va        = random_va();
    req.access    = random_access();
    req.priv      = PrivS;
    req.rob       = candidate;
    req.spec      = chance(50);
    req.rs1_zero  = chance(50);
    req.rs2_zero  = chance(50);
    if (Prompt && req.access == AccSfenceVma) req.access = AccLoad;
    if (is_fence(req.access) && u_harness.fence_bound_live_q &&
        !rob_retired(u_harness.fence_bound_q, retire_ptr) &&
        !rob_older(u_harness.fence_bound_q, candidate, retire_ptr)) begin
      req.access = AccLoad;  // fences in program order (interface specification, Fences)
    end
    req_valid = chance(60) && age < 16 && !u_harness.outstanding_q[age + step];

    // Slice answers exactly five cycles after each admit
    slc_req_ready = Prompt || chance(70);
    slc_rsp       = '0;
    slc_rsp.core  = core_id_t'(0);
    slc_rsp.miss  = u_harness.admit_miss_q[4];
    slc_rsp.hit   = chance(50);
    slc_rsp.entry = random_entry();
    slc_rsp.set   = set_idx_t'($urandom);
    slc_rsp.way   = way_t'($urandom);
    slc_rsp.epoch = u_harness.epoch_q;

    // Walk results for entries that asked, and within the latency when prompt
    walk_req_ready = Prompt || chance(70);
    walk_rsp       = '0;
    walk_rsp_valid = 1'b0;
    for (int e = 0; e < 2; e++) begin
      if (u_harness.walk_asked_q[e] && !walk_rsp_valid &&
          (Prompt ? u_harness.walk_age_q[e] == 4 : chance(25))) begin
        walk_rsp_valid             = 1'b1;
        walk_rsp.targets[0][e]     = 1'b1;
        walk_rsp.dropped           = !Prompt && chance(10);
        walk_rsp.fault             = chance(10);
        walk_rsp.cause             = CauseLoadPage;
        walk_rsp.entry             = random_entry();
        walk_rsp.epoch             = u_harness.epoch_q;
      end
    end

    // Fences and the tree
    fence_ready = Prompt || chance(60);
    fence_done  = (u_harness.fences_open_q != '0) &&
                  (chance(30) || (Prompt && u_harness.fence_age_q >= 3));
    prm_ready   = Prompt || chance(70);
    ack_ready   = Prompt || chance(70);
    inv_valid   = !Prompt && chance(3);
    inv_flit    = '0;
    inv_flit.kind        = FlitScope;
    inv_flit.epoch       = epoch_t'(u_harness.epoch_q + 1);
    inv_flit.last        = !u_harness.scope_last_q && (!u_harness.ack_valid || ack_ready);
    inv_flit.scope.kind  = chance(50) ? ScopeAll : ScopeAddr;
    inv_flit.scope.vpn   = vpn_t'($urandom_range(Pages - 1));

    if (StaleInsert) stale_round_stimulus();
    if (topup) topup_stimulus(step, free_step);
  end

  // Top-up stimulus
  task automatic topup_stimulus(input int unsigned step, input int unsigned free_step);
    rob_idx_t previous;
    previous = rob_idx_t'(retire_ptr - step);
    case (topup_stage)
      TopupDrain: begin
        req_valid    = 1'b0;
        squash_valid = 1'b0;
        retire_ptr   = previous;
        if (u_harness.outstanding_q != '0 || rob_age(track_rob, previous) >= 16) begin
          retire_ptr = rob_idx_t'(previous + free_step);
        end
      end
      TopupLookup: begin
        squash_valid = 1'b0;
        retire_ptr   = previous;
        req          = '0;
        req.va       = random_va();
        req.access   = AccLoad;
        req.priv     = PrivS;
        req.rob      = track_rob;
        req_valid    = 1'b1;
      end
      TopupSquash: begin
        req_valid    = 1'b0;
        retire_ptr   = previous;
        squash_valid = 1'b1;
        squash_idx   = rob_idx_t'(track_rob - 1);
      end
      default: if (req.rob == track_rob) req_valid = 1'b0;
    endcase
  endtask

  always @(posedge clk) begin
    if (!u_harness.rst_ni || !topup) begin
      topup_stage <= TopupDrain;
    end else begin
      topup_cycles <= topup_cycles + 1;
      case (topup_stage)
        TopupDrain: begin
          if (u_harness.outstanding_q == '0 && rob_age(track_rob, retire_ptr) < 16) begin
            topup_stage <= TopupLookup;
          end
        end
        TopupLookup: if (u_harness.track_accept) topup_stage <= TopupSquash;
        TopupSquash: topup_stage <= TopupPromote;
        default: ;
      endcase
    end
  end

  // Stale walk insert, as in the proof's counterexample
  // Load A misses the slice and waits for its walk, load B hits the slice,
  // B is the older one because the last miss entry is kept for the oldest,
  // and A's walk result comes in the cycle of B's slice answer, so the miss
  // handler parks A's insert in its spare register. A scope of a new group
  // that does not cover A is applied in the next cycle, and A's insert then
  // reaches the shadow buffer with the old epoch. Both loads then retire,
  // B's entry is promoted, and a global scope ends the round, so that the
  // next round misses again.
  typedef enum int unsigned {
    StaleLoadA,
    StaleGap,
    StaleLoadB,
    StaleWait,
    StaleAnswered,
    StaleClean
  } stale_stage_e;

  stale_stage_e stale_stage;
  int unsigned  stale_rounds;
  int unsigned  stale_gap;
  int unsigned  stale_slice_answers;
  logic [2:0]   stale_page_a;
  logic [2:0]   stale_page_b;
  rob_idx_t     stale_retire_base;

  function automatic tlb_entry_t stale_entry(logic [2:0] page);
    tlb_entry_t entry;
    entry      = random_entry();
    entry.vpn  = vpn_t'(page);
    entry.perm = '{r: 1'b1, w: 1'b1, x: 1'b0, u: 1'b0, a: 1'b1, d: 1'b1};
    return entry;
  endfunction

  task automatic stale_round_stimulus();
    squash_valid   = 1'b0;
    slc_req_ready  = 1'b1;
    walk_req_ready = 1'b1;
    prm_ready      = 1'b1;
    ack_ready      = 1'b1;
    fence_done     = 1'b0;
    inv_valid      = 1'b0;
    inv_flit.last  = 1'b1;
    req_valid      = 1'b0;
    req            = '0;
    req.priv       = PrivS;
    req.access     = AccLoad;
    walk_rsp_valid = 1'b0;
    walk_rsp       = '0;
    walk_rsp.epoch = u_harness.epoch_q;
    walk_rsp.entry = stale_entry(stale_page_a);
    slc_rsp.hit    = (stale_slice_answers == 1);
    slc_rsp.entry  = stale_entry(stale_page_b);

    // Nothing retires until both loads are answered
    retire_ptr = stale_retire_base;
    case (stale_stage)
      StaleLoadA: begin
        req_valid = 1'b1;
        req.rob   = rob_idx_t'(retire_ptr + 1);
        req.va    = XLEN'({stale_page_a, 12'h040});
      end
      StaleLoadB: begin
        req_valid = 1'b1;
        req.rob   = retire_ptr;
        req.va    = XLEN'({stale_page_b, 12'h080});
      end
      StaleAnswered: retire_ptr = rob_idx_t'(stale_retire_base + 2);
      StaleClean: begin
        inv_valid            = 1'b1;
        inv_flit.scope.kind  = ScopeAll;
        retire_ptr           = rob_idx_t'(stale_retire_base + 2);
      end
      default: ;
    endcase

    // A's walk beside B's slice hit, and the scope behind it
    for (int e = 0; e < 2; e++) begin
      if (u_harness.walk_asked_q[e] && !walk_rsp_valid &&
          ((u_harness.slc_rsp_valid && slc_rsp.hit) || stale_slice_answers >= 2)) begin
        walk_rsp_valid         = 1'b1;
        walk_rsp.targets[0][e] = 1'b1;
      end
    end
    // The leaf applies a scope one cycle after it arrives, so the scope comes
    // with the walk result and is applied while the insert waits.
    if (walk_rsp_valid && u_harness.slc_rsp_valid && slc_rsp.hit) begin
      inv_valid           = 1'b1;
      inv_flit.scope.kind = ScopeAddr;
      inv_flit.scope.vpn  = vpn_t'(3'(stale_page_a + 3));
    end
  endtask

  always @(posedge clk) begin
    if (!u_harness.rst_ni) begin
      stale_stage         <= StaleLoadA;
      stale_rounds        <= 0;
      stale_gap           <= 0;
      stale_slice_answers <= 0;
      stale_retire_base   <= '0;
      stale_page_a        <= 3'd1;
      stale_page_b        <= 3'd2;
    end else begin
      if (u_harness.slc_rsp_valid) stale_slice_answers <= stale_slice_answers + 1;
      case (stale_stage)
        StaleLoadA: if (u_harness.accept) stale_stage <= StaleGap;
        StaleGap: begin
          stale_gap <= stale_gap + 1;
          if (stale_gap == 2) begin
            stale_stage <= StaleLoadB;
            stale_gap   <= 0;
          end
        end
        StaleLoadB: if (u_harness.accept) stale_stage <= StaleWait;
        StaleWait: if (u_harness.outstanding_q == '0) stale_stage <= StaleAnswered;
        StaleAnswered: begin
          stale_gap <= stale_gap + 1;
          if (stale_gap == 5) stale_stage <= StaleClean;
        end
        StaleClean: begin
          stale_stage         <= StaleLoadA;
          stale_rounds        <= stale_rounds + 1;
          stale_gap           <= 0;
          stale_slice_answers <= 0;
          stale_retire_base   <= rob_idx_t'(stale_retire_base + 2);
          stale_page_a        <= 3'(stale_page_a + 1);
          stale_page_b        <= 3'(stale_page_a + 2);
        end
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (u_harness.rst_ni) begin
      if (u_harness.track_answer) begin
        answers <= answers + 1;
        if (int'(u_harness.track_age_q) + 1 > longest) longest <= int'(u_harness.track_age_q) + 1;
      end
      if (u_harness.track_live_q && u_harness.squash_covers_track) squashes_live <= squashes_live + 1;
      if (u_harness.u_dut.u_shadow.prm_load) promotions <= promotions + 1;
      if (u_harness.squashed_track_q &&
          (u_harness.u_dut.u_shadow.prm_load || u_harness.u_dut.itlb_ins_valid ||
           u_harness.u_dut.dtlb_ins_valid)) begin
        squash_promotions <= squash_promotions + 1;
      end
      if (u_harness.walk_insert_stale) stale_inserts <= stale_inserts + 1;
      if (u_harness.u_dut.s1_lookup && u_harness.s1_l1_match &&
          (u_harness.page_match & u_harness.own_slice & u_harness.claimable) != '0) begin
        l1_hit_meets <= l1_hit_meets + 1;
      end
      if (u_harness.u_dut.s1_lookup && !u_harness.s1_l1_match &&
          (u_harness.page_match & ~u_harness.own_slice & u_harness.claimable) != '0) begin
        other_slice_meets <= other_slice_meets + 1;
      end
    end
  end

  initial begin
    cycle         = 0;
    answers       = 0;
    squashes_live = 0;
    topup         = 1'b0;
    topup_cycles  = 0;
    squash_promotions = 0;
    promotions    = 0;
    longest       = 0;
    stale_inserts = 0;
    l1_hit_meets  = 0;
    other_slice_meets = 0;
    track_rob     = rob_idx_t'($urandom_range(15));
    retire_ptr    = '0;
    ctrl          = '0;
    csr           = '0;
    csr.satp_mode = SatpSv48;
    csr.satp_asid = asid_t'(1);
    req_valid     = 1'b0;
    req           = '0;
    squash_valid  = 1'b0;
    squash_idx    = '0;
    slc_req_ready = 1'b0;
    slc_rsp       = '0;
    prm_ready     = 1'b0;
    walk_req_ready = 1'b0;
    walk_rsp_valid = 1'b0;
    walk_rsp      = '0;
    fence_ready   = 1'b0;
    fence_done    = 1'b0;
    inv_valid     = 1'b0;
    inv_flit      = '0;
    ack_ready     = 1'b0;
    wait (cycle == SimCycles);
    if (!Prompt && !StaleInsert && (squashes_live == 0 || squash_promotions == 0)) begin
      topup = 1'b1;
      wait ((squashes_live != 0 && squash_promotions != 0) || topup_cycles == TopupCycles);
      topup = 1'b0;
      $display("directed top-up: %0d cycles", topup_cycles);
    end
    $display("tracked index %0d: %0d answers, the slowest after %0d cycles, %0d squashes of a live request, %0d promotions after its squash, %0d slice records, %0d stale walk inserts",
             track_rob, answers, longest, squashes_live, squash_promotions, promotions, stale_inserts);
    $display("%0d lookups with an L1 match and %0d of another slice met a shadow entry they could take over",
             l1_hit_meets, other_slice_meets);
    if (StaleInsert) begin
      $display("%0d rounds of a walk result beside a slice hit", stale_rounds);
      if (stale_inserts < stale_rounds / 2) $error("too few walk inserts reached the shadow buffer stale");
    end else begin
      if (answers == 0) $error("the tracked index was never answered");
      if (!Prompt && squashes_live == 0) $error("the tracked index was never squashed while live");
      if (!Prompt && squash_promotions == 0) $error("nothing was promoted after a squash of the tracked index");
      if (l1_hit_meets == 0) $error("no lookup with an L1 match met a shadow entry it could take over");
      if (FormalCfg.NumSlices > 1 && other_slice_meets == 0) begin
        $error("no lookup of another slice met a shadow entry of its page");
      end
    end
    if (promotions == 0) $error("nothing was promoted");
    $display("TEST PASSED");
    $finish;
  end

endmodule
`endif
