// The miss handler keeps a core's outstanding misses and answers them on the refill lane.
// Each miss entry holds one key (4 KiB VPN, context, needs-D) and goes through an L2
// lookup, a walk if the slice misses, and an answer phase, while waiter slots hold the
// requests that wait on it. New misses merge only into entries that have gone to walk, and
// a lookup is presented only on its own parity, so an L2 hit always answers at 8 + 2k.
module gdt_miss_handler
  import gdt_pkg::*;
#(
  parameter gdt_cfg_t    Cfg    = ReleaseCfg,
  parameter int unsigned CoreId = 0,
  parameter type         rsp_t  = core_rsp_t
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  ctrl_t        ctrl_i,
  input  csr_t         csr_i,

  // T+2 miss from the lookup pipeline: the request missed the L1 and the
  // shadow buffer (or a store found D clear) and needs a translation. The
  // miss handler must take it in this cycle; gdt_core_tlb only accepts a
  // request at T when room_o allowed it.
  input  logic         miss_valid_i,
  input  core_req_t    miss_req_i,
  input  tlb_ctx_t     miss_ctx_i,
  input  logic         miss_sum_i,
  input  logic         miss_mxr_i,

  // Room for new requests, judged by gdt_core_tlb together with the number
  // of requests in T+1 and T+2 (inflight_i, 0 to 2). room_o: a request of
  // any age may be accepted. room_head_o: only the request whose ROB index
  // equals the retire pointer (uses the reserved entry and waiter slot).
  // hold_o: the refill lane has answers waiting and wants a free cycle, so
  // gdt_core_tlb withholds ready this cycle.
  input  logic [1:0]   inflight_i,
  output logic         room_o,
  output logic         room_head_o,
  output logic         hold_o,

  input  rob_idx_t     retire_ptr_i,
  input  logic         squash_valid_i,
  input  rob_idx_t     squash_idx_i,

  // refill lane, owned here. L2-hit answers take their fixed cycle; fence
  // acknowledgments go first in free cycles, then walk answers.
  output logic         refill_valid_o,
  output rsp_t         refill_o,
  input  logic         fence_ack_valid_i,
  input  rob_idx_t     fence_ack_rob_i,
  output logic         fence_ack_taken_o,

  // every translation that reaches the miss handler, owned by its oldest
  // live waiter per L1 (an owner is valid only when such a waiter exists)
  output logic         shadow_ins_valid_o,
  output shadow_ins_t  shadow_ins_o,

  // slices, walks (same rules as the gdt_core_tlb ports)
  output logic         slc_req_valid_o,
  input  logic         slc_req_ready_i,
  output slice_req_t   slc_req_o,
  input  logic         slc_rsp_valid_i,
  input  slice_rsp_t   slc_rsp_i,
  output logic         walk_req_valid_o,
  input  logic         walk_req_ready_i,
  output walk_req_t    walk_req_o,
  input  logic         walk_rsp_valid_i,
  input  walk_rsp_t    walk_rsp_i,
  output logic [MaxMissEntries-1:0] miss_live_o,
  output logic [MaxMissEntries-1:0] miss_nonspec_o,

  // leaf: the core's current epoch (kept by gdt_core_tlb) and the scope being
  // applied this cycle
  input  epoch_t       epoch_i,
  input  logic         inv_apply_i,
  input  scope_t       inv_scope_i,

  output logic         l2_hit_event_o,
  output logic         conflict_event_o,
  output logic         walk_event_o
);

  localparam int unsigned Entries       = Cfg.MissEntries;
  localparam int unsigned Waiters       = Cfg.WaiterSlots;
  localparam int unsigned WaiterIdWidth = (Waiters > 1) ? $clog2(Waiters) : 1;
  localparam int unsigned EntryCountWidth  = $clog2(Entries + 1);
  localparam int unsigned WaiterCountWidth = $clog2(Waiters + 1);

  localparam int unsigned EntryIdWidth  = (Entries > 1) ? $clog2(Entries) : 1;

  typedef logic [WaiterIdWidth-1:0] waiter_id_t;
  typedef logic [EntryIdWidth-1:0]  entry_id_t;
  typedef logic [PageOffWidth-1:0]  page_off_t;

  typedef enum logic [2:0] {
    EntFree    = 3'd0,
    EntLookup  = 3'd1,   // waits to present its L2 lookup
    EntSlice   = 3'd2,   // lookup admitted, slice answer outstanding
    EntWalkReq = 3'd3,   // L2 missed, walk request not yet issued
    EntWalk    = 3'd4,   // walk request issued, result outstanding
    EntAnswer  = 3'd5    // holds a result, waiters being answered
  } entry_state_e;

  typedef struct packed {
    logic       found;
    waiter_id_t index;
  } waiter_pick_t;

  typedef struct packed {
    logic     found;
    entry_id_t index;
  } entry_pick_t;

  function automatic waiter_pick_t first_waiter(logic [Waiters-1:0] mask);
    waiter_pick_t pick;
    pick = '0;
    for (int w = Waiters - 1; w >= 0; w--) begin
      if (mask[w]) begin
        pick.found = 1'b1;
        pick.index = waiter_id_t'(w);
      end
    end
    return pick;
  endfunction

  function automatic entry_pick_t first_entry(logic [Entries-1:0] mask);
    entry_pick_t pick;
    pick = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (mask[e]) begin
        pick.found = 1'b1;
        pick.index = entry_id_t'(e);
      end
    end
    return pick;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic parity_q;

  entry_state_e ent_state_q  [Entries];
  entry_state_e ent_state_d  [Entries];
  logic [Entries-1:0] ent_parity_q;
  logic [Entries-1:0] ent_parity_d;
  logic [Entries-1:0] ent_poison_q;
  logic [Entries-1:0] ent_poison_d;
  logic [Entries-1:0] ent_older_q [Entries];   // [i][j]: i was allocated before j
  logic [Entries-1:0] ent_older_d [Entries];

  vpn_t       ent_vpn_q    [Entries];
  tlb_ctx_t   ent_ctx_q    [Entries];
  logic [Entries-1:0] ent_needs_d_q;
  tlb_entry_t ent_trans_q  [Entries];
  logic [Entries-1:0] ent_fault_q;
  cause_e     ent_cause_q  [Entries];
  logic [GpaWidth-1:0] ent_gpa_q [Entries];

  logic [Waiters-1:0] wt_valid_q;
  logic [Waiters-1:0] wt_valid_d;
  logic [Waiters-1:0] wt_pending_q;
  logic [Waiters-1:0] wt_pending_d;
  entry_id_t   wt_entry_q  [Waiters];
  rob_idx_t [Waiters-1:0] wt_rob_q;
  access_e    wt_access_q [Waiters];
  priv_e      wt_priv_q   [Waiters];
  logic [Waiters-1:0] wt_sum_q;
  logic [Waiters-1:0] wt_mxr_q;
  logic [Waiters-1:0] wt_spec_q;
  page_off_t  wt_offset_q [Waiters];
  logic [Waiters-1:0][Waiters-1:0] wt_older_q;   // [i][j]: waiter i is older than waiter j

  // ---------------------------------------------------------------------------
  // Waiter liveness
  // ---------------------------------------------------------------------------
  // A waiter is never retired, so a squash covers it when the squash index
  // names everything or lies behind it. That needs one subtract per waiter
  // instead of the two of rob_squashed.
  logic squash_all;

  function automatic logic squash_covers(rob_idx_t idx, rob_idx_t squash_idx, logic all);
    rob_idx_t distance;
    distance = rob_idx_t'(idx - squash_idx);
    return all || ((distance != '0) && !distance[RobIdxWidth-1]);
  endfunction

  assign squash_all = rob_idx_t'(squash_idx_i + 1'b1) == retire_ptr_i;

  logic [Waiters-1:0] wt_squash;
  logic [Waiters-1:0] wt_live;
  logic [Waiters-1:0] wt_member [Entries];
  logic [Waiters-1:0] wt_live_of [Entries];

  always_comb begin
    for (int unsigned w = 0; w < Waiters; w++) begin
      wt_squash[w] = squash_valid_i && squash_covers(wt_rob_q[w], squash_idx_i, squash_all);
      wt_live[w]   = wt_valid_q[w] && !wt_squash[w];
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned w = 0; w < Waiters; w++) begin
        wt_member[e][w] = wt_valid_q[w] && (wt_entry_q[w] == entry_id_t'(e));
      end
      wt_live_of[e] = wt_member[e] & wt_live;
    end
  end

  // ---------------------------------------------------------------------------
  // Room and reserve
  // ---------------------------------------------------------------------------
  logic [EntryCountWidth-1:0]  free_entries;
  logic [WaiterCountWidth-1:0] free_waiters;
  logic [WaiterCountWidth-1:0] room_need;

  always_comb begin
    free_entries = '0;
    free_waiters = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      free_entries = free_entries + EntryCountWidth'(ent_state_q[e] == EntFree);
    end
    for (int unsigned w = 0; w < Waiters; w++) begin
      free_waiters = free_waiters + WaiterCountWidth'(!wt_valid_q[w]);
    end
  end

  assign room_need   = WaiterCountWidth'(inflight_i) + 1'b1;
  assign room_head_o = (WaiterCountWidth'(free_entries) >= room_need) &&
                       (free_waiters >= room_need);
  assign room_o      = (WaiterCountWidth'(free_entries) > room_need) &&
                       (free_waiters > room_need);

  // ---------------------------------------------------------------------------
  // New miss: merge or allocate
  // ---------------------------------------------------------------------------
  vpn_t               new_vpn;
  logic               new_needs_d;
  logic               new_squashed;
  logic [Entries-1:0] walk_target;
  logic [Entries-1:0] merge_match;
  entry_pick_t        merge_pick;
  entry_pick_t        free_entry_pick;
  waiter_pick_t       free_waiter_pick;
  logic               new_merge;
  logic               new_alloc;
  logic               new_waiter;
  entry_id_t           new_entry;

  assign new_vpn      = miss_req_i.va[PageOffWidth+:VpnWidth];
  assign new_needs_d  = is_write(miss_req_i.access);
  assign new_squashed = squash_valid_i && squash_covers(miss_req_i.rob, squash_idx_i, squash_all);

  always_comb begin
    logic [Entries-1:0] free_mask;
    for (int unsigned e = 0; e < Entries; e++) begin
      walk_target[e]    = walk_rsp_valid_i && walk_rsp_i.targets[CoreId][e];
      free_mask[e]      = ent_state_q[e] == EntFree;
      merge_match[e]    = (ent_state_q[e] inside {EntWalkReq, EntWalk}) &&
                          !walk_target[e] &&
                          (ent_vpn_q[e] == new_vpn) &&
                          (ent_ctx_q[e] == miss_ctx_i) &&
                          (ent_needs_d_q[e] == new_needs_d);
    end
    merge_pick       = first_entry(merge_match);
    free_entry_pick  = first_entry(free_mask);
    free_waiter_pick = first_waiter(~wt_valid_q);
  end

  assign new_merge  = miss_valid_i && merge_pick.found;
  assign new_alloc  = miss_valid_i && !merge_pick.found;
  assign new_waiter = miss_valid_i && !new_squashed;
  assign new_entry  = new_merge ? merge_pick.index : free_entry_pick.index;

  // ---------------------------------------------------------------------------
  // Lookup presentation
  // ---------------------------------------------------------------------------
  // Retries of this cycle's parity go oldest first, and a new miss is younger
  // than every retry.
  logic [Entries-1:0] retry_cand;
  entry_pick_t        retry_pick;
  logic               present_new;
  logic               lookup_admit;
  entry_id_t           lookup_entry;
  vpn_t               lookup_vpn;
  tlb_ctx_t           lookup_ctx;

  // ent_older_than[e]: entries allocated before entry e
  logic [Entries-1:0] ent_older_than [Entries];

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned i = 0; i < Entries; i++) begin
        ent_older_than[e][i] = ent_older_q[i][e];
      end
    end
  end

  always_comb begin
    retry_pick = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      retry_cand[e] = (ent_state_q[e] == EntLookup) &&
                      (ent_parity_q[e] == parity_q) &&
                      (|wt_member[e]);
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      if (retry_cand[e] && !(|(retry_cand & ent_older_than[e]))) begin
        retry_pick.found = 1'b1;
        retry_pick.index = entry_id_t'(e);
      end
    end
  end

  assign present_new  = new_alloc && !retry_pick.found;
  assign lookup_entry = retry_pick.found ? retry_pick.index : free_entry_pick.index;
  assign lookup_vpn   = retry_pick.found ? ent_vpn_q[retry_pick.index] : new_vpn;
  assign lookup_ctx   = retry_pick.found ? ent_ctx_q[retry_pick.index] : miss_ctx_i;

  assign slc_req_valid_o        = retry_pick.found || present_new;
  assign slc_req_o.slice        = slice_hash(lookup_vpn);
  assign slc_req_o.core         = core_id_t'(CoreId);
  assign slc_req_o.miss         = miss_id_t'(lookup_entry);
  assign slc_req_o.vpn          = lookup_vpn;
  assign slc_req_o.ctx          = lookup_ctx;
  assign slc_req_o.shared_ids   = ctrl_i.shared_ids;
  assign lookup_admit           = slc_req_valid_o && slc_req_ready_i;

  // every candidate beyond the admitted one lost its presentation cycle
  always_comb begin
    logic [EntryCountWidth:0] candidates;
    candidates = (EntryCountWidth + 1)'(new_alloc);
    for (int unsigned e = 0; e < Entries; e++) begin
      candidates = candidates + (EntryCountWidth + 1)'(retry_cand[e]);
    end
    conflict_event_o = (candidates > (EntryCountWidth + 1)'(lookup_admit)) ||
                       (slc_rsp_valid_i && epoch_stale(slc_rsp_i.epoch, epoch_i));
  end

  // ---------------------------------------------------------------------------
  // Slice answer
  // ---------------------------------------------------------------------------
  entry_id_t     slice_entry;
  logic         slice_drop;
  logic         slice_usable;
  logic         slice_answer;
  waiter_pick_t slice_primary;

  assign slice_entry   = entry_id_t'(slc_rsp_i.miss);
  assign slice_drop    = epoch_stale(slc_rsp_i.epoch, epoch_i) ||
                         ent_poison_q[slice_entry] || inv_apply_i;
  assign slice_usable  = slc_rsp_i.hit && slc_rsp_i.entry.perm.a &&
                         (!ent_needs_d_q[slice_entry] || slc_rsp_i.entry.perm.d);
  assign slice_primary = first_waiter(wt_live_of[slice_entry]);
  assign slice_answer  = slc_rsp_valid_i && !slice_drop && slice_usable &&
                         slice_primary.found;

  assign l2_hit_event_o = slice_answer;

  // ---------------------------------------------------------------------------
  // Walk result
  // ---------------------------------------------------------------------------
  logic [Entries-1:0] walk_drop;
  logic               walk_success;

  // Walk results are judged by epoch alone, unlike slice answers. The
  // scheduler restarts every walk a scope covers, so a result whose walk saw
  // a fence is still good, and dropping it would starve any walk that takes
  // longer than the time between fences.
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      walk_drop[e] = walk_rsp_i.dropped || inv_apply_i ||
                     epoch_stale(walk_rsp_i.epoch, epoch_i);
    end
  end

  assign walk_success = walk_rsp_valid_i && !walk_rsp_i.fault &&
                        (|(walk_target & ~walk_drop));

  // ---------------------------------------------------------------------------
  // Refill lane
  // ---------------------------------------------------------------------------
  waiter_pick_t pending_pick;
  logic         pending_any;
  logic         pending_take;
  logic         refill_load;
  logic         hold_q;
  logic [XLEN-1:0] answer_va;
  waiter_id_t   answer_waiter;
  tlb_entry_t   answer_trans;
  logic         answer_fault;
  cause_e       answer_cause;
  logic [GpaWidth-1:0] answer_gpa;
  entry_id_t     answer_entry;

  assign pending_pick = first_waiter(wt_pending_q & wt_live);
  assign pending_any  = pending_pick.found;
  // A scope applied this cycle may cover the held results, so none is read.
  assign pending_take = pending_any && !slice_answer && !fence_ack_valid_i && !inv_apply_i;
  assign fence_ack_taken_o = fence_ack_valid_i && !slice_answer;
  assign refill_load  = slice_answer || fence_ack_valid_i || pending_take;

  assign answer_waiter = slice_answer ? slice_primary.index : pending_pick.index;
  assign answer_entry  = wt_entry_q[answer_waiter];
  assign answer_trans  = slice_answer ? slc_rsp_i.entry : ent_trans_q[answer_entry];
  assign answer_fault  = !slice_answer && ent_fault_q[answer_entry];
  assign answer_cause  = ent_cause_q[answer_entry];
  assign answer_gpa    = ent_gpa_q[answer_entry];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= (pending_any && !pending_take) || (fence_ack_valid_i && slice_answer);
    end
  end

  assign hold_o = hold_q;

  always_comb begin
    answer_va                            = '0;
    answer_va[PageOffWidth-1:0]          = wt_offset_q[answer_waiter];
    answer_va[PageOffWidth+:VpnWidth]    = ent_vpn_q[answer_entry];
  end

  gdt_miss_refill #(
    .rsp_t (rsp_t)
  ) u_refill (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .retire_ptr_i    (retire_ptr_i),
    .squash_valid_i  (squash_valid_i),
    .squash_idx_i    (squash_idx_i),
    .load_i          (refill_load),
    .fence_ack_i     (fence_ack_taken_o),
    .fence_ack_rob_i (fence_ack_rob_i),
    .rob_i           (wt_rob_q[answer_waiter]),
    .access_i        (wt_access_q[answer_waiter]),
    .priv_i          (wt_priv_q[answer_waiter]),
    .sum_i           (wt_sum_q[answer_waiter]),
    .mxr_i           (wt_mxr_q[answer_waiter]),
    .va_i            (answer_va),
    .trans_i         (answer_trans),
    .fault_i         (answer_fault),
    .fault_kind_i    (answer_cause),
    .gpa_i           (answer_gpa),
    .refill_valid_o  (refill_valid_o),
    .refill_o        (refill_o)
  );

  // ---------------------------------------------------------------------------
  // Shadow insert
  // ---------------------------------------------------------------------------
  logic [Waiters-1:0] wt_fetch;
  logic [Waiters-1:0] walk_waiters;
  slice_id_t          walk_slice;

  always_comb begin
    walk_waiters = '0;
    walk_slice   = '0;
    for (int unsigned w = 0; w < Waiters; w++) begin
      wt_fetch[w] = is_fetch(wt_access_q[w]);
    end
    // Owners are taken from every target, which keeps the epoch compare off
    // the owner search. A result is dropped for all of its targets or none.
    for (int unsigned e = 0; e < Entries; e++) begin
      if (walk_target[e]) walk_waiters = walk_waiters | wt_member[e];
    end
    // every target shares the walk's 4 KiB VPN, so any of them names the slice
    for (int unsigned e = 0; e < Entries; e++) begin
      if (walk_target[e]) walk_slice = slice_hash(ent_vpn_q[e]);
    end
  end

  gdt_miss_insert #(
    .Waiters (Waiters)
  ) u_insert (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .retire_ptr_i       (retire_ptr_i),
    .squash_valid_i     (squash_valid_i),
    .squash_idx_i       (squash_idx_i),
    .inv_apply_i        (inv_apply_i),
    .inv_scope_i        (inv_scope_i),
    .waiter_fetch_i     (wt_fetch),
    .waiter_squash_i    (wt_squash),
    .waiter_rob_i       (wt_rob_q),
    .waiter_older_i     (wt_older_q),
    .slice_valid_i      (slice_answer),
    .slice_waiters_i    (wt_member[slice_entry]),
    .slice_entry_i      (slc_rsp_i.entry),
    .slice_id_i         (slice_hash(ent_vpn_q[slice_entry])),
    .slice_set_i        (slc_rsp_i.set),
    .slice_way_i        (slc_rsp_i.way),
    .slice_epoch_i      (slc_rsp_i.epoch),
    .walk_valid_i       (walk_success),
    .walk_waiters_i     (walk_waiters),
    .walk_entry_i       (walk_rsp_i.entry),
    .walk_slice_i       (walk_slice),
    .walk_epoch_i       (walk_rsp_i.epoch),
    .shadow_ins_valid_o (shadow_ins_valid_o),
    .shadow_ins_o       (shadow_ins_o)
  );

  // ---------------------------------------------------------------------------
  // Walk requests
  // ---------------------------------------------------------------------------
  logic               walk_req_valid_q;
  walk_req_t          walk_req_q;
  entry_pick_t        walk_pick;
  logic               walk_load;
  waiter_pick_t       walk_oldest;
  logic               walk_nonspec;

  // The entry of the oldest live waiter goes first, so the head's walk is
  // never queued behind younger ones.
  logic [Waiters-1:0] walk_waiters_ready;

  always_comb begin
    walk_waiters_ready = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (ent_state_q[e] == EntWalkReq) walk_waiters_ready = walk_waiters_ready | wt_member[e];
    end
  end

  gdt_miss_oldest #(
    .Width      (Waiters),
    .IndexWidth (WaiterIdWidth)
  ) u_walk_oldest (
    .rst_ni       (rst_ni),
    .mask_i       (walk_waiters_ready),
    .older_i      (wt_older_q),
    .found_o      (walk_oldest.found),
    .index_o      (walk_oldest.index)
  );

  // A squash that covers the oldest waiter covers every younger one too.
  assign walk_pick.found = walk_oldest.found && !wt_squash[walk_oldest.index];
  assign walk_pick.index = wt_entry_q[walk_oldest.index];
  assign walk_load       = walk_pick.found && (!walk_req_valid_q || walk_req_ready_i);

  logic [Entries-1:0] ent_nonspec;

  assign walk_nonspec = ent_nonspec[walk_pick.index];

  // every waiter's age is ready before the search ends
  rob_idx_t [Waiters-1:0] wt_age;

  always_comb begin
    for (int unsigned w = 0; w < Waiters; w++) begin
      wt_age[w] = rob_age(wt_rob_q[w], retire_ptr_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_req_valid_q <= 1'b0;
    end else if (walk_load) begin
      walk_req_valid_q <= 1'b1;
    end else if (walk_req_ready_i) begin
      walk_req_valid_q <= 1'b0;
    end
  end

  // A held request can wait for a context for a long time, and the scheduler
  // grants contexts by age. Its age follows the retire pointer and takes on
  // the age of any older waiter queued behind it, because otherwise a stale
  // age would let other cores' requests pass the head's walk indefinitely.
  rob_idx_t walk_req_rob_q;
  rob_idx_t walk_held_age;
  rob_idx_t walk_queued_age;

  assign walk_held_age   = rob_age(walk_req_rob_q, retire_ptr_i);
  assign walk_queued_age = walk_pick.found ? wt_age[walk_oldest.index] : '1;

  always_ff @(posedge clk_i) begin
    if (walk_load) begin
      walk_req_rob_q <= wt_rob_q[walk_oldest.index];
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_load) begin
      walk_req_q.age <= wt_age[walk_oldest.index];
    end else if (walk_req_valid_q) begin
      walk_req_q.age <= (walk_queued_age < walk_held_age) ? walk_queued_age : walk_held_age;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_load) begin
      walk_req_q.core       <= core_id_t'(CoreId);
      walk_req_q.miss       <= miss_id_t'(walk_pick.index);
      walk_req_q.vpn        <= ent_vpn_q[walk_pick.index];
      walk_req_q.ctx        <= ent_ctx_q[walk_pick.index];
      walk_req_q.shared_ids <= ctrl_i.shared_ids;
      walk_req_q.needs_d    <= ent_needs_d_q[walk_pick.index];
      walk_req_q.mode       <= ent_ctx_q[walk_pick.index].virt ? csr_i.vsatp_mode :
                                                                 csr_i.satp_mode;
      walk_req_q.root_ppn   <= ent_ctx_q[walk_pick.index].virt ? csr_i.vsatp_ppn :
                                                                 csr_i.satp_ppn;
      walk_req_q.g_mode     <= csr_i.hgatp_mode;
      walk_req_q.g_root_ppn <= csr_i.hgatp_ppn;
      walk_req_q.nonspec    <= walk_nonspec;
    end
  end

  // Only some fields of the sideband, control and request structs matter here.
  // The answer's core and the presence of a free entry and waiter, which room_o
  // guarantees, are checked by assertions alone.
  logic unused_bits;
  assign unused_bits = ^{ctrl_i, csr_i, miss_req_i, slc_rsp_i.core, free_entry_pick.found,
                        free_waiter_pick.found};

  assign walk_req_valid_o = walk_req_valid_q;
  assign walk_req_o       = walk_req_q;
  assign walk_event_o     = walk_req_valid_q && walk_req_ready_i;

  always_comb begin
    miss_live_o    = '0;
    miss_nonspec_o = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      ent_nonspec[e] = 1'b0;
      for (int unsigned w = 0; w < Waiters; w++) begin
        if (wt_member[e][w] && (!wt_spec_q[w] || wt_rob_q[w] == retire_ptr_i)) begin
          ent_nonspec[e] = 1'b1;
        end
      end
      miss_live_o[e]    = (ent_state_q[e] inside {EntWalkReq, EntWalk}) && (|wt_member[e]);
      miss_nonspec_o[e] = ent_nonspec[e];
    end
  end

  // ---------------------------------------------------------------------------
  // Entry and waiter next state
  // ---------------------------------------------------------------------------
  // A fault carries no page size, so it is judged as if it covered a whole
  // 1 GiB region of its key, which is the widest match.
  logic [Entries-1:0] ent_in_scope;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      tlb_entry_t probe;
      probe       = '0;
      probe.vpn   = ent_vpn_q[e];
      probe.level = Level1G;
      probe.virt  = ent_ctx_q[e].virt;
      probe.asid  = ent_ctx_q[e].asid;
      probe.vmid  = ent_ctx_q[e].vmid;
      probe.core  = ent_ctx_q[e].core;
      ent_in_scope[e] = scope_match(inv_scope_i, probe) ||
                        (!ent_fault_q[e] && scope_match(inv_scope_i, ent_trans_q[e]));
    end
  end

  always_comb begin
    logic [Waiters-1:0] live_next;
    logic               started;

    ent_state_d  = ent_state_q;
    ent_parity_d = ent_parity_q;
    ent_older_d  = ent_older_q;
    wt_valid_d   = wt_valid_q & ~wt_squash;
    wt_pending_d = wt_pending_q & ~wt_squash;

    // answered waiters
    if (slice_answer) wt_valid_d[slice_primary.index] = 1'b0;
    if (pending_take) begin
      wt_valid_d[pending_pick.index]   = 1'b0;
      wt_pending_d[pending_pick.index] = 1'b0;
    end

    // new waiter
    if (new_waiter) begin
      wt_valid_d[free_waiter_pick.index]   = 1'b1;
      wt_pending_d[free_waiter_pick.index] = 1'b0;
    end

    for (int unsigned e = 0; e < Entries; e++) begin
      live_next = wt_live_of[e];
      if (slice_answer && slice_entry == entry_id_t'(e)) begin
        live_next[slice_primary.index] = 1'b0;
      end
      if (pending_take) live_next[pending_pick.index] = 1'b0;
      if (new_waiter && new_entry == entry_id_t'(e)) begin
        live_next[free_waiter_pick.index] = 1'b1;
      end
      started = lookup_admit && lookup_entry == entry_id_t'(e);

      case (ent_state_q[e])
        EntLookup: begin
          if (started) ent_state_d[e] = EntSlice;
          else if (!(|live_next)) ent_state_d[e] = EntFree;
        end

        EntSlice: begin
          if (slc_rsp_valid_i && slice_entry == entry_id_t'(e)) begin
            if (!(|live_next)) begin
              ent_state_d[e] = EntFree;
            end else if (slice_drop) begin
              ent_state_d[e] = EntLookup;
            end else if (!slice_usable) begin
              ent_state_d[e] = EntWalkReq;
            end else begin
              ent_state_d[e] = EntAnswer;
              wt_pending_d   = wt_pending_d | live_next;
            end
          end
        end

        EntWalkReq: begin
          if (walk_load && walk_pick.index == entry_id_t'(e)) begin
            ent_state_d[e] = EntWalk;
          end else if (!(|live_next)) begin
            ent_state_d[e] = EntFree;
          end
        end

        EntWalk: begin
          if (walk_target[e]) begin
            if (!(|live_next)) begin
              ent_state_d[e] = EntFree;
            end else if (walk_drop[e]) begin
              ent_state_d[e] = EntLookup;
            end else begin
              ent_state_d[e] = EntAnswer;
              wt_pending_d   = wt_pending_d | live_next;
            end
          end
        end

        EntAnswer: begin
          if (!(|live_next)) begin
            ent_state_d[e] = EntFree;
          end else if (inv_apply_i && ent_in_scope[e]) begin
            ent_state_d[e] = EntLookup;
            wt_pending_d   = wt_pending_d & ~wt_member[e];
          end
        end

        EntFree: begin
          if (new_alloc && free_entry_pick.index == entry_id_t'(e)) begin
            ent_state_d[e]  = (present_new && lookup_admit) ? EntSlice : EntLookup;
            ent_parity_d[e] = parity_q;
            for (int unsigned i = 0; i < Entries; i++) begin
              ent_older_d[e][i] = 1'b0;
              ent_older_d[i][e] = (i != e);
            end
          end
        end

        default: ent_state_d[e] = EntFree;
      endcase

      ent_poison_d[e] = inv_apply_i ||
                        (ent_poison_q[e] && !started &&
                         !(walk_load && walk_pick.index == entry_id_t'(e)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q     <= 1'b0;
      ent_parity_q <= '0;
      ent_poison_q <= '0;
      wt_valid_q   <= '0;
      wt_pending_q <= '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        ent_state_q[e] <= EntFree;
        ent_older_q[e] <= '0;
      end
    end else begin
      parity_q     <= !parity_q;
      ent_state_q  <= ent_state_d;
      ent_parity_q <= ent_parity_d;
      ent_poison_q <= ent_poison_d;
      ent_older_q  <= ent_older_d;
      wt_valid_q   <= wt_valid_d;
      wt_pending_q <= wt_pending_d;
    end
  end

  // entry and waiter data
  always_ff @(posedge clk_i) begin
    if (new_alloc) begin
      ent_vpn_q[free_entry_pick.index]     <= new_vpn;
      ent_ctx_q[free_entry_pick.index]     <= miss_ctx_i;
      ent_needs_d_q[free_entry_pick.index] <= new_needs_d;
    end
    if (slice_answer) begin
      ent_trans_q[slice_entry] <= slc_rsp_i.entry;
      ent_fault_q[slice_entry] <= 1'b0;
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      if (walk_target[e] && !walk_drop[e]) begin
        ent_trans_q[e] <= walk_rsp_i.entry;
        ent_fault_q[e] <= walk_rsp_i.fault;
        ent_cause_q[e] <= walk_rsp_i.cause;
        ent_gpa_q[e]   <= walk_rsp_i.gpa;
      end
    end

    // Live waiters lie within half the index range of each other, so the
    // sign of a difference orders the new waiter against each of them.
    if (new_waiter) begin
      for (int unsigned w = 0; w < Waiters; w++) begin
        rob_idx_t diff;
        diff = rob_idx_t'(wt_rob_q[w] - miss_req_i.rob);
        wt_older_q[w][free_waiter_pick.index] <= diff[RobIdxWidth-1];
        wt_older_q[free_waiter_pick.index][w] <= !diff[RobIdxWidth-1];
      end
      wt_entry_q[free_waiter_pick.index]  <= new_entry;
      wt_rob_q[free_waiter_pick.index]    <= miss_req_i.rob;
      wt_access_q[free_waiter_pick.index] <= miss_req_i.access;
      wt_priv_q[free_waiter_pick.index]   <= miss_req_i.priv;
      wt_sum_q[free_waiter_pick.index]    <= miss_sum_i;
      wt_mxr_q[free_waiter_pick.index]    <= miss_mxr_i;
      wt_spec_q[free_waiter_pick.index]   <= miss_req_i.spec;
      wt_offset_q[free_waiter_pick.index] <= miss_req_i.va[PageOffWidth-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // admitted lookups, to check the slice answer's cycle
  localparam int unsigned LookupLatency = 5;

  logic [LookupLatency-1:0] lookup_pipe_valid_q;
  entry_id_t                 lookup_pipe_entry_q [LookupLatency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_pipe_valid_q <= '0;
    end else begin
      lookup_pipe_valid_q <= {lookup_pipe_valid_q[LookupLatency-2:0], lookup_admit};
    end
  end

  always_ff @(posedge clk_i) begin
    lookup_pipe_entry_q[0] <= lookup_entry;
    for (int unsigned i = 1; i < LookupLatency; i++) begin
      lookup_pipe_entry_q[i] <= lookup_pipe_entry_q[i-1];
    end
  end

  logic [Waiters-1:0] wt_squash_ref;

  always_comb begin
    for (int unsigned w = 0; w < Waiters; w++) begin
      wt_squash_ref[w] = wt_valid_q[w] && squash_valid_i &&
                         rob_squashed(wt_rob_q[w], squash_idx_i, retire_ptr_i);
    end
  end

  logic new_is_head;
  assign new_is_head = miss_req_i.rob == retire_ptr_i;

  a_miss_has_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
    new_alloc |-> free_entry_pick.found);
  a_miss_has_waiter : assert property (@(posedge clk_i) disable iff (!rst_ni)
    new_waiter |-> free_waiter_pick.found);
  a_reserve_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
    new_alloc && !new_is_head |-> free_entries >= EntryCountWidth'(2));
  a_reserve_waiter : assert property (@(posedge clk_i) disable iff (!rst_ni)
    new_waiter && !new_is_head |-> free_waiters >= WaiterCountWidth'(2));
  a_miss_not_fence : assert property (@(posedge clk_i) disable iff (!rst_ni)
    miss_valid_i |-> !is_fence(miss_req_i.access));
  a_slice_answer_timing : assert property (@(posedge clk_i) disable iff (!rst_ni)
    slc_rsp_valid_i == lookup_pipe_valid_q[LookupLatency-1]);
  a_slice_answer_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
    slc_rsp_valid_i |-> slc_rsp_i.miss == miss_id_t'(lookup_pipe_entry_q[LookupLatency-1]) &&
                        slc_rsp_i.core == core_id_t'(CoreId) &&
                        ent_state_q[slice_entry] == EntSlice);
  a_walk_result_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_rsp_valid_i |-> (MaxMissEntries'(walk_rsp_i.targets[CoreId]) &
                          ~MaxMissEntries'((1 << Entries) - 1)) == '0);
  a_lookup_parity : assert property (@(posedge clk_i) disable iff (!rst_ni)
    slc_req_valid_o && retry_pick.found |-> ent_parity_q[retry_pick.index] == parity_q);

  // a held request may change only its age
  walk_req_t walk_req_fixed;

  always_comb begin
    walk_req_fixed     = walk_req_o;
    walk_req_fixed.age = '0;
  end

  a_walk_req_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_req_valid_o && !walk_req_ready_i |=> walk_req_valid_o && $stable(walk_req_fixed));
  a_walk_req_age : assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_req_valid_o && !walk_req_ready_i && walk_pick.found |=>
    walk_req_o.age <= $past(walk_queued_age));
  a_answer_live : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (slice_answer || pending_take) |-> wt_valid_q[answer_waiter] && !wt_squash[answer_waiter]);
  a_squash_rule : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (wt_squash & wt_valid_q) == wt_squash_ref);
  a_answered_freed : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (slice_answer || pending_take) |=> !wt_valid_q[$past(answer_waiter)]);
  a_pending_in_answer : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_take |-> ent_state_q[answer_entry] == EntAnswer);
  a_one_lookup : assert property (@(posedge clk_i) disable iff (!rst_ni)
    slc_req_valid_o |-> !(present_new && retry_pick.found));

  // every entry index appears at most once among the walk targets' states
  for (genvar e = 0; e < Entries; e++) begin : g_entry_assert
    a_walk_target_state : assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_target[e] |-> ent_state_q[e] == EntWalk);
    a_walk_pick_candidate : assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_pick.found |-> ent_state_q[walk_pick.index] == EntWalkReq &&
                        (|wt_live_of[walk_pick.index]));
  a_walk_not_outstanding : assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_req_valid_q && walk_req_q.miss == miss_id_t'(e) |-> ent_state_q[e] == EntWalk);
  end

  for (genvar w = 0; w < Waiters; w++) begin : g_waiter_assert
    a_waiter_entry_busy : assert property (@(posedge clk_i) disable iff (!rst_ni)
      wt_valid_q[w] |-> ent_state_q[wt_entry_q[w]] != EntFree);
    a_pending_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
      wt_pending_q[w] |-> wt_valid_q[w]);
    a_waiter_not_retired : assert property (@(posedge clk_i) disable iff (!rst_ni)
      wt_valid_q[w] |-> !rob_retired(wt_rob_q[w], retire_ptr_i));
  end
`endif

endmodule
