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
  // request at T when room_o allowed it. A miss that this cycle's squash
  // covers still comes, and gets an entry and a lookup but no waiter.
  input  logic         miss_valid_i,
  input  core_req_t    miss_req_i,
  input  tlb_ctx_t     miss_ctx_i,
  input  logic         miss_sum_i,
  input  logic         miss_mxr_i,
  input  logic         miss_gmxr_i,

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
  output logic [ConflictCountWidth-1:0] conflict_count_o,
  output logic         walk_event_o
);


  localparam int unsigned Entries          = Cfg.MissEntries;
  localparam int unsigned Waiters          = Cfg.WaiterSlots;
  localparam int unsigned WaiterIdWidth    = (Waiters > 1) ? $clog2(Waiters) : 1;
  localparam int unsigned EntryIdWidth     = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned EntryCountWidth  = $clog2(Entries + 1);
  localparam int unsigned WaiterCountWidth = $clog2(Waiters + 1);

  typedef logic [WaiterIdWidth-1:0] waiter_id_t;
  typedef logic [EntryIdWidth-1:0]  entry_id_t;

  typedef struct packed {
    logic       found;
    waiter_id_t index;
  } waiter_pick_t;

  typedef struct packed {
    logic      found;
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
  // Waiter table
  // ---------------------------------------------------------------------------
  logic [Waiters-1:0]              wt_pending;
  entry_id_t                       wt_entry  [Waiters];
  rob_idx_t [Waiters-1:0]          wt_rob;
  access_e                         wt_access [Waiters];
  priv_e                           wt_priv   [Waiters];
  logic [Waiters-1:0]              wt_sum;
  logic [Waiters-1:0]              wt_mxr;
  logic [Waiters-1:0]              wt_gmxr;
  logic [Waiters-1:0]              wt_spec;
  logic [PageOffWidth-1:0]         wt_offset [Waiters];
  logic [Waiters-1:0][Waiters-1:0] wt_older;
  logic [Waiters-1:0]              wt_squash;
  logic [Waiters-1:0]              wt_live;
  logic [Waiters-1:0]              wt_member    [Entries];
  logic [Waiters-1:0]              wt_live_of   [Entries];
  logic [Waiters-1:0]              wt_live_next [Entries];
  logic [WaiterCountWidth-1:0]     free_waiters;
  logic                            free_waiter_found;
  logic [Waiters-1:0]              pending_set;
  logic [Waiters-1:0]              pending_clear;

  logic         new_waiter;
  entry_id_t    new_entry;
  logic         answer_taken;
  waiter_id_t   answer_waiter;

  gdt_miss_waiters #(
    .Entries(Entries),
    .Waiters(Waiters)
  ) u_waiters (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .retire_ptr_i   (retire_ptr_i),
    .squash_valid_i (squash_valid_i),
    .squash_idx_i   (squash_idx_i),
    .new_valid_i    (new_waiter),
    .new_entry_i    (new_entry),
    .new_req_i      (miss_req_i),
    .new_sum_i      (miss_sum_i),
    .new_mxr_i      (miss_mxr_i),
    .new_gmxr_i     (miss_gmxr_i),
    .answer_valid_i (answer_taken),
    .answer_index_i (answer_waiter),
    .pending_set_i  (pending_set),
    .pending_clear_i(pending_clear),
    .pending_o      (wt_pending),
    .entry_o        (wt_entry),
    .rob_o          (wt_rob),
    .access_o       (wt_access),
    .priv_o         (wt_priv),
    .sum_o          (wt_sum),
    .mxr_o          (wt_mxr),
    .gmxr_o         (wt_gmxr),
    .spec_o         (wt_spec),
    .offset_o       (wt_offset),
    .older_o        (wt_older),
    .squash_o       (wt_squash),
    .live_o         (wt_live),
    .member_o       (wt_member),
    .live_of_o      (wt_live_of),
    .live_next_of_o (wt_live_next),
    .free_count_o   (free_waiters),
    .free_found_o   (free_waiter_found)
  );

  // ---------------------------------------------------------------------------
  // Entry table
  // ---------------------------------------------------------------------------
  logic [Entries-1:0] ent_free;
  logic [Entries-1:0] ent_lookup;
  logic [Entries-1:0] ent_slice;
  logic [Entries-1:0] ent_walk_req;
  logic [Entries-1:0] ent_walk;
  logic [Entries-1:0] ent_answer;
  logic               parity;
  logic [Entries-1:0] ent_parity;
  logic [Entries-1:0] ent_poison;
  logic [Entries-1:0] ent_older_than [Entries];   // [e][i]: i was allocated before e
  vpn_t               ent_vpn      [Entries];
  tlb_ctx_t           ent_ctx      [Entries];
  logic [Entries-1:0] ent_needs_d;
  tlb_entry_t         ent_trans    [Entries];
  logic [Entries-1:0] ent_fault;
  cause_e             ent_cause    [Entries];
  pa_t                ent_gpa      [Entries];
  logic [Entries-1:0] ent_implicit;

  logic               new_alloc;
  entry_pick_t        free_entry_pick;
  vpn_t               new_vpn;
  logic               new_needs_d;
  logic               present_new;
  logic               lookup_admit;
  entry_id_t          lookup_entry;
  entry_id_t          slice_entry;
  logic               slice_drop;
  logic               slice_usable;
  logic               slice_answer;
  logic               walk_load;
  entry_id_t          walk_load_entry;
  logic [Entries-1:0] walk_target;
  logic [Entries-1:0] walk_drop;

  gdt_miss_entries #(
    .Entries(Entries),
    .Waiters(Waiters)
  ) u_entries (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alloc_i        (new_alloc),
    .alloc_index_i  (free_entry_pick.index),
    .alloc_vpn_i    (new_vpn),
    .alloc_ctx_i    (miss_ctx_i),
    .alloc_needs_d_i(new_needs_d),
    .alloc_admit_i  (present_new && lookup_admit),
    .admit_i        (lookup_admit),
    .admit_index_i  (lookup_entry),
    .slice_valid_i  (slc_rsp_valid_i),
    .slice_index_i  (slice_entry),
    .slice_drop_i   (slice_drop),
    .slice_usable_i (slice_usable),
    .slice_answer_i (slice_answer),
    .slice_entry_i  (slc_rsp_i.entry),
    .walk_load_i    (walk_load),
    .walk_index_i   (walk_load_entry),
    .walk_target_i  (walk_target),
    .walk_drop_i    (walk_drop),
    .walk_rsp_i     (walk_rsp_i),
    .inv_apply_i    (inv_apply_i),
    .inv_scope_i    (inv_scope_i),
    .member_i       (wt_member),
    .live_next_i    (wt_live_next),
    .pending_set_o  (pending_set),
    .pending_clear_o(pending_clear),
    .free_o         (ent_free),
    .lookup_o       (ent_lookup),
    .slice_o        (ent_slice),
    .walk_req_o     (ent_walk_req),
    .walk_o         (ent_walk),
    .answer_o       (ent_answer),
    .parity_o       (parity),
    .lookup_parity_o(ent_parity),
    .poison_o       (ent_poison),
    .older_than_o   (ent_older_than),
    .vpn_o          (ent_vpn),
    .ctx_o          (ent_ctx),
    .needs_d_o      (ent_needs_d),
    .trans_o        (ent_trans),
    .fault_o        (ent_fault),
    .cause_o        (ent_cause),
    .gpa_o          (ent_gpa),
    .implicit_o     (ent_implicit)
  );

  // ---------------------------------------------------------------------------
  // Room and reserve
  // ---------------------------------------------------------------------------
  logic [EntryCountWidth-1:0]  free_entries;
  logic [WaiterCountWidth-1:0] room_need;

  always_comb begin
    free_entries = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      free_entries = free_entries + EntryCountWidth'(ent_free[e]);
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
  logic               new_squashed;
  logic [Entries-1:0] merge_match;
  entry_pick_t        merge_pick;
  logic               new_merge;

  // The incoming request is never retired either, so it takes the waiter
  // table's one-subtract squash rule.
  function automatic logic squash_covers(rob_idx_t idx, rob_idx_t squash_idx,
                                         rob_idx_t retire_ptr);
    rob_idx_t distance;
    distance = rob_idx_t'(idx - squash_idx);
    return (rob_idx_t'(squash_idx + 1'b1) == retire_ptr) ||
           ((distance != '0) && !distance[RobIdxWidth-1]);
  endfunction

  assign new_vpn      = miss_req_i.va[PageOffWidth+:VpnWidth];
  assign new_needs_d  = is_write(miss_req_i.access);
  assign new_squashed = squash_valid_i &&
                        squash_covers(miss_req_i.rob, squash_idx_i, retire_ptr_i);

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      walk_target[e] = walk_rsp_valid_i && walk_rsp_i.targets[CoreId][e];
      merge_match[e] = (ent_walk_req[e] || ent_walk[e]) &&
                       !walk_target[e] &&
                       (ent_vpn[e] == new_vpn) &&
                       (ent_ctx[e] == miss_ctx_i) &&
                       (ent_needs_d[e] == new_needs_d);
    end
    merge_pick      = first_entry(merge_match);
    free_entry_pick = first_entry(ent_free);
  end

  assign new_merge  = miss_valid_i && merge_pick.found;
  assign new_alloc  = miss_valid_i && !merge_pick.found;
  assign new_waiter = miss_valid_i && !new_squashed;
  assign new_entry  = new_merge ? merge_pick.index : free_entry_pick.index;

  // ---------------------------------------------------------------------------
  // Lookup presentation
  // ---------------------------------------------------------------------------
  // Retries of this cycle's parity go oldest first, and a new miss is younger
  // than every retry. An entry waiting to retry always has a waiter, because
  // it is freed in the cycle its last waiter goes.
  logic [Entries-1:0] retry_cand;
  entry_pick_t        retry_pick;
  vpn_t               lookup_vpn;
  tlb_ctx_t           lookup_ctx;

  always_comb begin
    retry_pick = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      retry_cand[e] = ent_lookup[e] && (ent_parity[e] == parity);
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
  assign lookup_vpn   = retry_pick.found ? ent_vpn[retry_pick.index] : new_vpn;
  assign lookup_ctx   = retry_pick.found ? ent_ctx[retry_pick.index] : miss_ctx_i;

  assign slc_req_valid_o      = retry_pick.found || present_new;
  assign slc_req_o.slice      = slice_hash(lookup_vpn);
  assign slc_req_o.core       = core_id_t'(CoreId);
  assign slc_req_o.miss       = miss_id_t'(lookup_entry);
  assign slc_req_o.vpn        = lookup_vpn;
  assign slc_req_o.ctx        = lookup_ctx;
  assign slc_req_o.shared_ids = ctrl_i.shared_ids;
  assign lookup_admit         = slc_req_valid_o && slc_req_ready_i;

  // Every candidate beyond the admitted one lost its presentation cycle. A
  // slice answer that a fence overtook sends its lookup back to be presented
  // again, which costs it three presentation cycles.
  logic slice_repeat;

  // The slice's ready comes back late, so both counts are formed before it
  // and it only selects one.
  always_comb begin
    logic [ConflictCountWidth-1:0] candidates;
    logic [ConflictCountWidth-1:0] refused_all;
    candidates = ConflictCountWidth'(new_alloc);
    for (int unsigned e = 0; e < Entries; e++) begin
      candidates = candidates + ConflictCountWidth'(retry_cand[e]);
    end
    refused_all      = candidates + (slice_repeat ? ConflictCountWidth'(3) : '0);
    conflict_count_o = lookup_admit ? refused_all - ConflictCountWidth'(1) : refused_all;
  end

  // ---------------------------------------------------------------------------
  // Slice answer
  // ---------------------------------------------------------------------------
  // The answer must be usable by every live waiter of its entry. A guest
  // translation that the G-stage refuses for one of them goes to walk, so
  // that waiter gets its guest-page fault with the guest physical address.
  logic [Waiters-1:0] wt_slice_usable;
  waiter_pick_t       slice_primary;

  always_comb begin
    for (int unsigned w = 0; w < Waiters; w++) begin
      wt_slice_usable[w] = entry_usable(slc_rsp_i.entry, wt_access[w], wt_gmxr[w]);
    end
  end

  // A squash covers every waiter younger than its index, so when the oldest
  // of a set of waiters is squashed, all of them are. Both answer sources
  // pick their oldest waiter from held state, and the squash of this cycle,
  // which arrives late, only cancels the answer.
  logic       slice_oldest_found;
  waiter_id_t slice_oldest;

  gdt_miss_oldest #(
    .Width     (Waiters),
    .IndexWidth(WaiterIdWidth)
  ) u_slice_oldest (
    .rst_ni (rst_ni),
    .mask_i (wt_member[slice_entry]),
    .older_i(wt_older),
    .found_o(slice_oldest_found),
    .index_o(slice_oldest)
  );

  assign slice_entry   = entry_id_t'(slc_rsp_i.miss);
  assign slice_drop    = epoch_stale(slc_rsp_i.epoch, epoch_i) ||
                         ent_poison[slice_entry] || inv_apply_i;
  assign slice_usable  = slc_rsp_i.hit && ((wt_live_of[slice_entry] & ~wt_slice_usable) == '0);
  assign slice_primary = '{found: slice_oldest_found && !wt_squash[slice_oldest],
                           index: slice_oldest};
  assign slice_answer  = slc_rsp_valid_i && !slice_drop && slice_usable &&
                         slice_primary.found;
  assign slice_repeat  = slc_rsp_valid_i && slice_drop && (|wt_live_of[slice_entry]);

  assign l2_hit_event_o = slice_answer;

  // ---------------------------------------------------------------------------
  // Walk result
  // ---------------------------------------------------------------------------
  logic walk_success;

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
  typedef struct packed {
    rob_idx_t        rob;
    access_e         access;
    priv_e           priv;
    logic            sum;
    logic            mxr;
    logic            gmxr;
    logic [XLEN-1:0] va;
    tlb_entry_t      trans;
    logic            fault;
    cause_e          cause;
    pa_t             gpa;
    logic            implicit;
  } held_t;

  logic            pending_oldest_found;
  waiter_id_t      pending_oldest;
  waiter_pick_t    pending_first;
  logic            pending_use_oldest;
  waiter_pick_t    pending_pick;
  logic            pending_any;
  logic            pending_take;
  logic            refill_load;
  logic            hold_q;
  held_t           held_first;
  held_t           held_oldest;
  held_t           held;
  logic [XLEN-1:0] slice_va;

  gdt_miss_oldest #(
    .Width     (Waiters),
    .IndexWidth(WaiterIdWidth)
  ) u_pending_oldest (
    .rst_ni (rst_ni),
    .mask_i (wt_pending),
    .older_i(wt_older),
    .found_o(pending_oldest_found),
    .index_o(pending_oldest)
  );

  // The lowest pending slot answers first. When this cycle's squash covers
  // it, the oldest pending waiter stands in, which is live if any is.
  assign pending_first      = first_waiter(wt_pending);
  assign pending_use_oldest = wt_squash[pending_first.index];
  assign pending_pick       = '{found: pending_oldest_found && !wt_squash[pending_oldest],
                                index: pending_use_oldest ? pending_oldest : pending_first.index};
  assign pending_any        = pending_pick.found;
  // A scope applied this cycle may cover the held results, so none is read.
  assign pending_take = pending_any && !slice_answer && !fence_ack_valid_i && !inv_apply_i;
  assign fence_ack_taken_o = fence_ack_valid_i && !slice_answer;
  assign refill_load  = slice_answer || fence_ack_valid_i || pending_take;
  assign answer_taken = slice_answer || pending_take;

  assign answer_waiter = slice_answer ? slice_primary.index : pending_pick.index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= (pending_any && !pending_take) || (fence_ack_valid_i && slice_answer);
    end
  end

  assign hold_o = hold_q;

  always_comb begin
    waiter_id_t waiter [2];
    held_t      pick   [2];
    waiter[0] = pending_first.index;
    waiter[1] = pending_oldest;
    for (int unsigned p = 0; p < 2; p++) begin
      entry_id_t entry;
      entry                              = wt_entry[waiter[p]];
      pick[p].rob                        = wt_rob[waiter[p]];
      pick[p].access                     = wt_access[waiter[p]];
      pick[p].priv                       = wt_priv[waiter[p]];
      pick[p].sum                        = wt_sum[waiter[p]];
      pick[p].mxr                        = wt_mxr[waiter[p]];
      pick[p].gmxr                       = wt_gmxr[waiter[p]];
      pick[p].va                         = '0;
      pick[p].va[PageOffWidth-1:0]       = wt_offset[waiter[p]];
      pick[p].va[PageOffWidth+:VpnWidth] = ent_vpn[entry];
      pick[p].trans                      = ent_trans[entry];
      pick[p].fault                      = ent_fault[entry];
      pick[p].cause                      = ent_cause[entry];
      pick[p].gpa                        = ent_gpa[entry];
      pick[p].implicit                   = ent_implicit[entry];
    end
    held_first  = pick[0];
    held_oldest = pick[1];
  end

  assign held = pending_use_oldest ? held_oldest : held_first;

  always_comb begin
    slice_va                         = '0;
    slice_va[PageOffWidth-1:0]       = wt_offset[slice_primary.index];
    slice_va[PageOffWidth+:VpnWidth] = ent_vpn[slice_entry];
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
    .slice_i         (slice_answer),
    .slice_rob_i     (wt_rob[slice_primary.index]),
    .slice_access_i  (wt_access[slice_primary.index]),
    .slice_priv_i    (wt_priv[slice_primary.index]),
    .slice_sum_i     (wt_sum[slice_primary.index]),
    .slice_mxr_i     (wt_mxr[slice_primary.index]),
    .slice_gmxr_i    (wt_gmxr[slice_primary.index]),
    .slice_va_i      (slice_va),
    .slice_trans_i   (slc_rsp_i.entry),
    .rob_i           (held.rob),
    .access_i        (held.access),
    .priv_i          (held.priv),
    .sum_i           (held.sum),
    .mxr_i           (held.mxr),
    .gmxr_i          (held.gmxr),
    .va_i            (held.va),
    .trans_i         (held.trans),
    .fault_i         (held.fault),
    .fault_kind_i    (held.cause),
    .gpa_i           (held.gpa),
    .implicit_i      (held.implicit),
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
      wt_fetch[w] = is_fetch(wt_access[w]);
    end
    // Owners are taken from every target, which keeps the epoch compare off
    // the owner search. A result is dropped for all of its targets or none.
    for (int unsigned e = 0; e < Entries; e++) begin
      if (walk_target[e]) walk_waiters = walk_waiters | wt_member[e];
    end
    // every target shares the walk's 4 KiB VPN, so any of them names the slice
    for (int unsigned e = 0; e < Entries; e++) begin
      if (walk_target[e]) walk_slice = slice_hash(ent_vpn[e]);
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
    .waiter_rob_i       (wt_rob),
    .waiter_older_i     (wt_older),
    .slice_valid_i      (slice_answer),
    .slice_waiters_i    (wt_member[slice_entry]),
    .slice_entry_i      (slc_rsp_i.entry),
    .slice_id_i         (slice_hash(ent_vpn[slice_entry])),
    .slice_set_i        (slc_rsp_i.set),
    .slice_way_i        (slc_rsp_i.way),
    .slice_epoch_i      (slc_rsp_i.epoch),
    .walk_valid_i       (walk_success),
    .walk_waiters_i     (walk_waiters),
    .walk_entry_i       (walk_rsp_i.entry),
    .walk_fills_i       (walk_rsp_i.fills),
    .walk_slice_i       (walk_slice),
    .walk_epoch_i       (walk_rsp_i.epoch),
    .shadow_ins_valid_o (shadow_ins_valid_o),
    .shadow_ins_o       (shadow_ins_o)
  );

  // ---------------------------------------------------------------------------
  // Walk requests
  // ---------------------------------------------------------------------------
  gdt_miss_walk_req #(
    .Entries(Entries),
    .Waiters(Waiters),
    .CoreId (CoreId)
  ) u_walk_req (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ctrl_i          (ctrl_i),
    .csr_i           (csr_i),
    .retire_ptr_i    (retire_ptr_i),
    .ready_i         (ent_walk_req),
    .vpn_i           (ent_vpn),
    .ctx_i           (ent_ctx),
    .needs_d_i       (ent_needs_d),
    .member_i        (wt_member),
    .live_of_i       (wt_live_of),
    .squash_i        (wt_squash),
    .entry_i         (wt_entry),
    .rob_i           (wt_rob),
    .spec_i          (wt_spec),
    .older_i         (wt_older),
    .load_o          (walk_load),
    .load_index_o    (walk_load_entry),
    .nonspec_o       (miss_nonspec_o[Entries-1:0]),
    .walk_req_valid_o(walk_req_valid_o),
    .walk_req_ready_i(walk_req_ready_i),
    .walk_req_o      (walk_req_o)
  );

  assign walk_event_o = walk_req_valid_o && walk_req_ready_i;

  always_comb begin
    miss_live_o = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      miss_live_o[e] = (ent_walk_req[e] || ent_walk[e]) && (|wt_member[e]);
    end
  end

  if (Entries < MaxMissEntries) begin : g_nonspec_pad
    assign miss_nonspec_o[MaxMissEntries-1:Entries] = '0;
  end

  // Only some fields of the control and request structs matter here. The
  // answer's core and the presence of a free entry and waiter, which room_o
  // guarantees, are checked by assertions alone, and a pending waiter is
  // known to exist from the oldest pick.
  logic unused_bits;
  assign unused_bits = ^{ctrl_i, miss_req_i, slc_rsp_i.core, free_entry_pick.found,
                        free_waiter_found, pending_first.found};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // admitted lookups, to check the slice answer's cycle
  localparam int unsigned LookupLatency = 5;

  logic [LookupLatency-1:0] lookup_pipe_valid_q;
  entry_id_t                lookup_pipe_entry_q [LookupLatency];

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

  logic new_is_head;
  logic [Entries-1:0] entry_has_waiter;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) entry_has_waiter[e] = |wt_member[e];
  end

  assign new_is_head = miss_req_i.rob == retire_ptr_i;

  a_miss_has_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
    new_alloc |-> free_entry_pick.found);
  a_miss_has_waiter : assert property (@(posedge clk_i) disable iff (!rst_ni)
    new_waiter |-> free_waiter_found);
  a_reserve_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
    new_alloc && !new_is_head |-> free_entries >= EntryCountWidth'(2));
  a_reserve_waiter : assert property (@(posedge clk_i) disable iff (!rst_ni)
    new_waiter && !new_is_head |-> free_waiters >= WaiterCountWidth'(2));
  a_miss_not_fence : assert property (@(posedge clk_i) disable iff (!rst_ni)
    miss_valid_i |-> !is_fence(miss_req_i.access));
  a_new_squash_rule : assert property (@(posedge clk_i) disable iff (!rst_ni)
    miss_valid_i |-> new_squashed == (squash_valid_i &&
                                      rob_squashed(miss_req_i.rob, squash_idx_i, retire_ptr_i)));
  a_slice_answer_timing : assert property (@(posedge clk_i) disable iff (!rst_ni)
    slc_rsp_valid_i == lookup_pipe_valid_q[LookupLatency-1]);
  a_slice_answer_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
    slc_rsp_valid_i |-> slc_rsp_i.miss == miss_id_t'(lookup_pipe_entry_q[LookupLatency-1]) &&
                        slc_rsp_i.core == core_id_t'(CoreId) &&
                        ent_slice[slice_entry]);
  a_walk_result_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_rsp_valid_i |-> (MaxMissEntries'(walk_rsp_i.targets[CoreId]) &
                          ~MaxMissEntries'((1 << Entries) - 1)) == '0);
  a_lookup_parity : assert property (@(posedge clk_i) disable iff (!rst_ni)
    slc_req_valid_o && retry_pick.found |-> ent_parity[retry_pick.index] == parity);
  a_retry_has_waiter : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (retry_cand & ~entry_has_waiter) == '0);
  a_pending_in_answer : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_take |-> ent_answer[wt_entry[pending_pick.index]]);
  a_slice_pick_live : assert property (@(posedge clk_i) disable iff (!rst_ni)
    slc_rsp_valid_i |-> slice_primary.found == (|wt_live_of[slice_entry]));
  a_pending_pick_live : assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_pick.found == (|(wt_pending & wt_live)));
  a_one_lookup : assert property (@(posedge clk_i) disable iff (!rst_ni)
    slc_req_valid_o |-> !(present_new && retry_pick.found));
  a_conflict_count_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    conflict_count_o <= ConflictCountWidth'(Entries + 4));
  a_admit_has_candidate : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_admit |-> new_alloc || (|retry_cand));
  a_slice_answer_usable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    slice_answer |-> entry_usable(slc_rsp_i.entry, wt_access[slice_primary.index],
                                  wt_gmxr[slice_primary.index]));

  for (genvar e = 0; e < Entries; e++) begin : g_entry_assert
    a_walk_not_outstanding : assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_req_valid_o && walk_req_o.miss == miss_id_t'(e) |-> ent_walk[e]);
  end
`endif

endmodule
