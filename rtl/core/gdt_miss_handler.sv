// The miss handler keeps a core's outstanding misses and answers them on the refill lane.
// Each miss entry holds one key (4 KiB VPN, context, needs-D) and goes through an L2
// lookup, a walk if the slice misses, and an answer phase, while waiter slots hold the
// requests that wait on it. New misses merge only into entries that have gone to walk, and
// a lookup is presented only on its own parity, so an L2 hit always answers at 8 + 2k.
// An entry whose walk stopped at a PTE needing A or D parks without a walk context until
// one of its waiters is at the retire pointer, and then sends a commit walk for it, which
// serves that waiter alone.
module gdt_miss_handler
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter gdt_cfg_t    Cfg    = ReleaseCfg,
  parameter int unsigned CoreId = 0,
  parameter type         rsp_t  = core_rsp_t
) (
  input logic  clk_i,
  input logic  rst_ni,
  input ctrl_t ctrl_i,
  input csr_t  csr_i,

  // T+2 miss from the lookup pipeline: the request missed the L1 and the
  // shadow buffer (or a store found D clear) and needs a translation. The
  // miss handler must take it in this cycle; gdt_core_tlb only accepts a
  // request at T when room_o allowed it. A miss that this cycle's squash
  // covers still comes, and gets an entry and a lookup but no waiter.
  input logic      miss_valid_i,
  input core_req_t miss_req_i,
  input tlb_ctx_t  miss_ctx_i,
  input logic      miss_sum_i,
  input logic      miss_mxr_i,
  input logic      miss_gmxr_i,

  // Room for new requests, judged by gdt_core_tlb together with the number
  // of requests in T+1 and T+2 (inflight_i, 0 to 2). room_o: a request of
  // any age may be accepted. room_head_o: only the request whose ROB index
  // equals the retire pointer (uses the reserved entry and waiter slot).
  // hold_o: the refill lane has answers waiting and wants a free cycle, so
  // gdt_core_tlb withholds ready this cycle.
  input  logic [1:0] inflight_i,
  output logic       room_o,
  output logic       room_head_o,
  output logic       hold_o,

  // Retire pointer and squash as registered at the core port, and whether
  // the port squash of this cycle covers the ROB head.
  input rob_idx_t retire_ptr_i,
  input logic     squash_valid_i,
  input rob_idx_t squash_idx_i,
  input logic     head_squash_i,

  // The squash coverage of each waiter slot is registered outside from the
  // port squash. waiter_write_o marks the slot that takes miss_req_i this
  // cycle, and waiter_squash_i is what the squash on the inputs above covers.
  output rob_idx_t [Cfg.WaiterSlots-1:0] waiter_rob_o,
  output logic     [Cfg.WaiterSlots-1:0] waiter_write_o,
  input  logic     [Cfg.WaiterSlots-1:0] waiter_squash_i,

  // refill lane, owned here. L2-hit answers take their fixed cycle; fence
  // acknowledgments go first in free cycles, then walk answers.
  output logic     refill_valid_o,
  output rsp_t     refill_o,
  input  logic     fence_ack_valid_i,
  input  rob_idx_t fence_ack_rob_i,
  output logic     fence_ack_taken_o,

  // every translation that reaches the miss handler, owned by its oldest
  // live waiter per L1 (an owner is valid only when such a waiter exists)
  output logic        shadow_ins_valid_o,
  output shadow_ins_t shadow_ins_o,

  // slices, walks (same rules as the gdt_core_tlb ports)
  output logic                            slc_req_valid_o,
  input  logic                            slc_req_ready_i,
  output slice_req_t                      slc_req_o,
  input  logic                            slc_rsp_valid_i,
  input  slice_rsp_t                      slc_rsp_i,
  output logic                            walk_req_valid_o,
  input  logic                            walk_req_ready_i,
  output walk_req_t                       walk_req_o,
  input  logic                            walk_rsp_valid_i,
  input  walk_rsp_t                       walk_rsp_i,
  output logic       [MaxMissEntries-1:0] miss_live_o,
  output logic       [MaxMissEntries-1:0] miss_nonspec_o,

  // leaf: the core's current epoch (kept by gdt_core_tlb) and the scope being
  // applied this cycle
  input epoch_t epoch_i,
  input logic   inv_apply_i,
  input scope_t inv_scope_i,

  output logic                          l2_hit_event_o,
  output logic [ConflictCountWidth-1:0] conflict_count_o,
  output logic                          walk_event_o
);

  localparam int unsigned Entries = Cfg.MissEntries;
  localparam int unsigned Waiters = Cfg.WaiterSlots;
  localparam int unsigned WaiterIdWidth = (Waiters > 1) ? $clog2(Waiters) : 1;
  localparam int unsigned EntryIdWidth = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned EntryCountWidth = $clog2(Entries + 1);
  localparam int unsigned WaiterCountWidth = $clog2(Waiters + 1);

  typedef logic [WaiterIdWidth-1:0] waiter_id_t;
  typedef logic [EntryIdWidth-1:0] entry_id_t;

  typedef struct packed {
    logic               found;
    logic [Entries-1:0] pick;    // one-hot
  } entry_pick_t;

  function automatic entry_pick_t first_entry(logic [Entries-1:0] mask);
    entry_pick_t result;
    result.found = |mask;
    for (int unsigned e = 0; e < Entries; e++) begin
      result.pick[e] = mask[e] && ((mask & ((Entries'(1) << e) - 1'b1)) == '0);
    end
    return result;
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
  logic [Waiters-1:0]              pending_walk;
  logic [Waiters-1:0]              pending_clear;
  logic [Waiters-1:0]              verdict_set;
  ad_verdict_e                     verdict      [Waiters];
  ad_verdict_e                     wt_verdict   [Waiters];

  logic         new_waiter;
  entry_id_t    new_entry;
  logic         answer_taken;
  waiter_id_t   answer_waiter;
  logic [Waiters-1:0] held_waiter;
  logic               slice_answer;
  logic [Waiters-1:0] slice_waiter;
  logic [Waiters-1:0] slice_rest;
  logic [Waiters-1:0] slice_members;

  gdt_miss_waiters #(
    .Entries(Entries),
    .Waiters(Waiters)
  ) u_waiters (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .retire_ptr_i   (retire_ptr_i),
    .squash_valid_i (squash_valid_i),
    .squash_idx_i   (squash_idx_i),
    .covered_i      (waiter_squash_i),
    .new_valid_i    (new_waiter),
    .new_entry_i    (new_entry),
    .new_req_i      (miss_req_i),
    .new_sum_i      (miss_sum_i),
    .new_mxr_i      (miss_mxr_i),
    .new_gmxr_i     (miss_gmxr_i),
    .answer_slice_i (slice_answer),
    .slice_waiter_i (slice_waiter),
    .answer_held_i  (held_waiter),
    .pending_slice_i(slice_rest),
    .pending_walk_i (pending_walk),
    .pending_clear_i(pending_clear),
    .verdict_set_i  (verdict_set),
    .verdict_i      (verdict),
    .pending_o      (wt_pending),
    .write_o        (waiter_write_o),
    .entry_o        (wt_entry),
    .rob_o          (wt_rob),
    .access_o       (wt_access),
    .priv_o         (wt_priv),
    .sum_o          (wt_sum),
    .mxr_o          (wt_mxr),
    .gmxr_o         (wt_gmxr),
    .spec_o         (wt_spec),
    .verdict_o      (wt_verdict),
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

  assign waiter_rob_o = wt_rob;

  // ---------------------------------------------------------------------------
  // Entry table
  // ---------------------------------------------------------------------------
  logic [Entries-1:0] ent_free;
  logic [Entries-1:0] ent_lookup;
  logic [Entries-1:0] ent_slice;
  logic [Entries-1:0] ent_walk_req;
  logic [Entries-1:0] ent_walk;
  logic [Entries-1:0] ent_answer;
  logic [Entries-1:0] ent_park;
  logic [Entries-1:0] ent_commit;
  waiter_id_t         ent_commit_waiter [Entries];
  logic [Waiters-1:0] ent_commit_pick   [Entries];
  logic [Entries-1:0] ent_due;
  logic [Entries-1:0] ent_retry_next;
  logic [Entries-1:0] ent_retry_slice_stale;
  logic [Entries-1:0] ent_retry_walk_stale;
  logic [Entries-1:0] ent_covered;
  logic [Entries-1:0] ent_key_scope;
  logic [Entries-1:0] ent_older_than [Entries];   // [e][i]: i was allocated before e
  vpn_t               ent_vpn      [Entries];
  tlb_ctx_t           ent_ctx      [Entries];
  logic [Entries-1:0] ent_needs_d;
  slice_id_t          ent_slice_id [Entries];
  logic [Entries-1:0] ent_any_live;
  tlb_entry_t         ent_trans    [Entries];
  logic [Entries-1:0] ent_fault;
  cause_e             ent_cause    [Entries];
  pa_t                ent_gpa      [Entries];
  logic [Entries-1:0] ent_implicit;
  logic [Entries-1:0] ent_update;

  logic               new_alloc;
  entry_pick_t        free_entry_pick;
  entry_id_t          free_entry_index;
  vpn_t               new_vpn;
  slice_id_t          new_slice;
  logic               new_needs_d;
  logic [Entries-1:0] new_joins;
  logic               present_new;
  logic               lookup_admit;
  logic [Entries-1:0] lookup_pick;
  entry_id_t          lookup_entry;
  logic [Entries-1:0] answer_here;
  logic [Entries-1:0] answer_entry;
  logic               slice_drop;
  logic               slice_drop_held;
  logic               slice_usable;
  logic               slice_any_live;
  logic               slice_rest_any;
  logic               walk_load;
  logic [Entries-1:0] walk_load_pick;
  entry_id_t          walk_load_entry;
  logic               walk_load_commit;
  waiter_id_t         walk_load_waiter;
  logic               walk_withdraw;
  logic [Entries-1:0] walk_withdraw_pick;
  logic [Entries-1:0] walk_target;
  logic               walk_stale;
  logic [Entries-1:0] walk_drop;
  logic [Waiters-1:0] walk_refused;

  gdt_miss_entries #(
    .Entries(Entries),
    .Waiters(Waiters),
    .Slices (Cfg.NumSlices)
  ) u_entries (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .alloc_i            (new_alloc),
    .alloc_pick_i       (free_entry_pick.pick),
    .alloc_vpn_i        (new_vpn),
    .alloc_ctx_i        (miss_ctx_i),
    .alloc_needs_d_i    (new_needs_d),
    .alloc_slice_i      (new_slice),
    .alloc_admit_i      (present_new && lookup_admit),
    .admit_i            (lookup_admit),
    .admit_pick_i       (lookup_pick),
    .answer_here_i      (answer_here),
    .slice_drop_i       (slice_drop),
    .slice_drop_held_i  (slice_drop_held),
    .slice_usable_i     (slice_usable),
    .slice_any_live_i   (slice_any_live),
    .slice_rest_any_i   (slice_rest_any),
    .slice_entry_i      (slc_rsp_i.entry),
    .walk_load_i        (walk_load),
    .walk_pick_i        (walk_load_pick),
    .walk_commit_i      (walk_load_commit),
    .walk_waiter_i      (walk_load_waiter),
    .withdraw_i         (walk_withdraw),
    .withdraw_pick_i    (walk_withdraw_pick),
    .walk_target_i      (walk_target),
    .walk_drop_i        (walk_drop),
    .walk_rsp_i         (walk_rsp_i),
    .walk_refused_i     (walk_refused),
    .inv_apply_i        (inv_apply_i),
    .inv_scope_i        (inv_scope_i),
    .member_i           (wt_member),
    .live_of_i          (wt_live_of),
    .live_next_i        (wt_live_next),
    .merge_i            (new_joins),
    .pending_i          (wt_pending),
    .answer_held_i      (held_waiter),
    .answer_slice_i     (slice_answer),
    .pending_walk_o     (pending_walk),
    .pending_clear_o    (pending_clear),
    .free_o             (ent_free),
    .lookup_o           (ent_lookup),
    .slice_o            (ent_slice),
    .walk_req_o         (ent_walk_req),
    .walk_o             (ent_walk),
    .answer_o           (ent_answer),
    .park_o             (ent_park),
    .commit_o           (ent_commit),
    .commit_waiter_o    (ent_commit_waiter),
    .commit_pick_o      (ent_commit_pick),
    .due_o              (ent_due),
    .retry_next_o       (ent_retry_next),
    .retry_slice_stale_o(ent_retry_slice_stale),
    .retry_walk_stale_o (ent_retry_walk_stale),
    .covered_o          (ent_covered),
    .key_scope_o        (ent_key_scope),
    .older_than_o       (ent_older_than),
    .vpn_o              (ent_vpn),
    .ctx_o              (ent_ctx),
    .needs_d_o          (ent_needs_d),
    .slice_id_o         (ent_slice_id),
    .trans_o            (ent_trans),
    .fault_o            (ent_fault),
    .cause_o            (ent_cause),
    .gpa_o              (ent_gpa),
    .implicit_o         (ent_implicit),
    .update_o           (ent_update)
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
  logic [Entries-1:0] merge_open;
  entry_pick_t        merge_pick;
  entry_id_t          merge_index;
  logic               new_merge;

  // The incoming request is never retired either, so it takes the waiter
  // table's one-subtract squash rule.
  function automatic logic squash_covers(rob_idx_t idx, rob_idx_t squash_idx, rob_idx_t retire_ptr);
    rob_idx_t distance;
    distance = rob_idx_t'(idx - squash_idx);
    return (rob_idx_t'(squash_idx + 1'b1) == retire_ptr) ||
           ((distance != '0) && !distance[RobIdxWidth-1]);
  endfunction

  assign new_vpn      = miss_req_i.va[PageOffWidth+:VpnWidth];
  assign new_slice    = slice_hash(new_vpn, Cfg.NumSlices);
  assign new_needs_d  = is_write(miss_req_i.access);
  assign new_squashed = squash_valid_i &&
                        squash_covers(miss_req_i.rob, squash_idx_i, retire_ptr_i);

  // A parked entry or a commit walk takes no new waiter, so a new miss of
  // its key gets its own entry and lookup. Neither does an entry that a walk
  // result names in this cycle, and that result arrives late, so it meets
  // the key compares last.
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      merge_open[e] = (ent_walk_req[e] || ent_walk[e]) &&
                      !ent_commit[e] &&
                      (ent_vpn[e] == new_vpn) &&
                      (ent_ctx[e] == miss_ctx_i) &&
                      (ent_needs_d[e] == new_needs_d);
    end
    merge_match     = merge_open & ~walk_target;
    merge_pick      = first_entry(merge_match);
    free_entry_pick = first_entry(ent_free);
  end

  gdt_onehot_index #(
    .Width     (Entries),
    .IndexWidth(EntryIdWidth)
  ) u_merge_index (
    .onehot_i(merge_pick.pick),
    .index_o (merge_index)
  );

  gdt_onehot_index #(
    .Width     (Entries),
    .IndexWidth(EntryIdWidth)
  ) u_free_index (
    .onehot_i(free_entry_pick.pick),
    .index_o (free_entry_index)
  );

  assign new_merge  = miss_valid_i && merge_pick.found;
  assign new_alloc  = miss_valid_i && !merge_pick.found;
  assign new_waiter = miss_valid_i && !new_squashed;
  assign new_entry  = new_merge ? merge_index : free_entry_index;
  assign new_joins  = (miss_valid_i && !new_squashed) ? merge_pick.pick : '0;

  // ---------------------------------------------------------------------------
  // L2 lookups
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) ent_any_live[e] = |wt_live_of[e];
  end

  gdt_miss_lookup #(
    .Entries(Entries),
    .Waiters(Waiters),
    .CoreId (CoreId),
    .Slices (Cfg.NumSlices)
  ) u_lookup (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .lookup_i           (ent_lookup),
    .slice_i            (ent_slice),
    .due_i              (ent_due),
    .retry_next_i       (ent_retry_next),
    .retry_slice_stale_i(ent_retry_slice_stale),
    .retry_walk_stale_i (ent_retry_walk_stale),
    .walk_stale_i       (walk_stale),
    .any_live_i         (ent_any_live),
    .live_next_i        (wt_live_next),
    .covered_i          (ent_covered),
    .key_scope_i        (ent_key_scope),
    .older_than_i       (ent_older_than),
    .vpn_i              (ent_vpn),
    .ctx_i              (ent_ctx),
    .slice_id_i         (ent_slice_id),
    .new_alloc_i        (new_alloc),
    .new_index_i        (free_entry_index),
    .new_pick_i         (free_entry_pick.pick),
    .new_vpn_i          (new_vpn),
    .new_ctx_i          (miss_ctx_i),
    .new_slice_i        (new_slice),
    .member_i           (wt_member),
    .live_of_i          (wt_live_of),
    .squash_i           (wt_squash),
    .access_i           (wt_access),
    .gmxr_i             (wt_gmxr),
    .older_i            (wt_older),
    .epoch_i            (epoch_i),
    .inv_apply_i        (inv_apply_i),
    .slc_req_valid_o    (slc_req_valid_o),
    .slc_req_ready_i    (slc_req_ready_i),
    .slc_req_o          (slc_req_o),
    .slc_rsp_valid_i    (slc_rsp_valid_i),
    .slc_rsp_i          (slc_rsp_i),
    .admit_o            (lookup_admit),
    .admit_pick_o       (lookup_pick),
    .admit_index_o      (lookup_entry),
    .present_new_o      (present_new),
    .answer_here_o      (answer_here),
    .answer_entry_o     (answer_entry),
    .slice_drop_o       (slice_drop),
    .slice_drop_held_o  (slice_drop_held),
    .slice_usable_o     (slice_usable),
    .slice_answer_o     (slice_answer),
    .slice_any_live_o   (slice_any_live),
    .slice_rest_any_o   (slice_rest_any),
    .slice_waiter_o     (slice_waiter),
    .slice_rest_o       (slice_rest),
    .slice_members_o    (slice_members),
    .conflict_count_o   (conflict_count_o)
  );

  assign l2_hit_event_o = slice_answer;

  // ---------------------------------------------------------------------------
  // Walk results
  // ---------------------------------------------------------------------------
  logic               walk_success;
  logic [Waiters-1:0] walk_waiters;
  slice_id_t          walk_slice;

  gdt_miss_result #(
    .Entries(Entries),
    .Waiters(Waiters),
    .CoreId (CoreId)
  ) u_result (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .walk_rsp_valid_i(walk_rsp_valid_i),
    .walk_rsp_i      (walk_rsp_i),
    .epoch_i         (epoch_i),
    .inv_apply_i     (inv_apply_i),
    .key_scope_i     (ent_key_scope),
    .slice_id_i      (ent_slice_id),
    .member_i        (wt_member),
    .access_i        (wt_access),
    .priv_i          (wt_priv),
    .sum_i           (wt_sum),
    .mxr_i           (wt_mxr),
    .gmxr_i          (wt_gmxr),
    .target_o        (walk_target),
    .drop_o          (walk_drop),
    .stale_o         (walk_stale),
    .success_o       (walk_success),
    .refused_o       (walk_refused),
    .judged_o        (verdict_set),
    .verdict_o       (verdict),
    .waiters_o       (walk_waiters),
    .slice_o         (walk_slice)
  );

  // ---------------------------------------------------------------------------
  // Refill lane
  // ---------------------------------------------------------------------------
  gdt_miss_answer #(
    .rsp_t  (rsp_t),
    .Entries(Entries),
    .Waiters(Waiters)
  ) u_answer (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .retire_ptr_i     (retire_ptr_i),
    .squash_valid_i   (squash_valid_i),
    .squash_idx_i     (squash_idx_i),
    .inv_apply_i      (inv_apply_i),
    .pending_i        (wt_pending),
    .live_i           (wt_live),
    .squash_i         (wt_squash),
    .older_i          (wt_older),
    .entry_i          (wt_entry),
    .rob_i            (wt_rob),
    .access_i         (wt_access),
    .priv_i           (wt_priv),
    .sum_i            (wt_sum),
    .mxr_i            (wt_mxr),
    .gmxr_i           (wt_gmxr),
    .offset_i         (wt_offset),
    .verdict_i        (wt_verdict),
    .answer_i         (ent_answer),
    .vpn_i            (ent_vpn),
    .trans_i          (ent_trans),
    .fault_i          (ent_fault),
    .cause_i          (ent_cause),
    .gpa_i            (ent_gpa),
    .implicit_i       (ent_implicit),
    .update_i         (ent_update),
    .slice_answer_i   (slice_answer),
    .slice_index_i    (answer_entry),
    .slice_waiter_i   (slice_waiter),
    .slice_entry_i    (slc_rsp_i.entry),
    .fence_ack_valid_i(fence_ack_valid_i),
    .fence_ack_rob_i  (fence_ack_rob_i),
    .fence_ack_taken_o(fence_ack_taken_o),
    .held_waiter_o    (held_waiter),
    .answer_valid_o   (answer_taken),
    .answer_index_o   (answer_waiter),
    .hold_o           (hold_o),
    .refill_valid_o   (refill_valid_o),
    .refill_o         (refill_o)
  );

  // ---------------------------------------------------------------------------
  // Shadow insert
  // ---------------------------------------------------------------------------
  logic [Waiters-1:0] wt_fetch;
  slice_id_t          answer_slice_id;

  always_comb begin
    answer_slice_id = '0;
    for (int unsigned w = 0; w < Waiters; w++) begin
      wt_fetch[w] = is_fetch(wt_access[w]);
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      answer_slice_id = answer_slice_id | (answer_entry[e] ? ent_slice_id[e] : '0);
    end
  end

  gdt_miss_insert #(
    .Waiters(Waiters)
  ) u_insert (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .retire_ptr_i      (retire_ptr_i),
    .squash_valid_i    (squash_valid_i),
    .squash_idx_i      (squash_idx_i),
    .inv_apply_i       (inv_apply_i),
    .inv_scope_i       (inv_scope_i),
    .waiter_fetch_i    (wt_fetch),
    .waiter_squash_i   (wt_squash),
    .waiter_rob_i      (wt_rob),
    .waiter_older_i    (wt_older),
    .slice_valid_i     (slice_answer),
    .slice_waiters_i   (slice_members),
    .slice_entry_i     (slc_rsp_i.entry),
    .slice_id_i        (answer_slice_id),
    .slice_set_i       (slc_rsp_i.set),
    .slice_way_i       (slc_rsp_i.way),
    .slice_epoch_i     (epoch_i),
    .walk_valid_i      (walk_success),
    .walk_waiters_i    (walk_waiters),
    .walk_entry_i      (walk_rsp_i.entry),
    .walk_fills_i      (walk_rsp_i.fills),
    .walk_slice_i      (walk_slice),
    .walk_epoch_i      (walk_rsp_i.epoch),
    .shadow_ins_valid_o(shadow_ins_valid_o),
    .shadow_ins_o      (shadow_ins_o)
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
    .head_squash_i   (head_squash_i),
    .ready_i         (ent_walk_req),
    .park_i          (ent_park),
    .vpn_i           (ent_vpn),
    .ctx_i           (ent_ctx),
    .needs_d_i       (ent_needs_d),
    .member_i        (wt_member),
    .live_of_i       (wt_live_of),
    .live_next_of_i  (wt_live_next),
    .merge_i         (new_joins),
    .squash_i        (wt_squash),
    .entry_i         (wt_entry),
    .rob_i           (wt_rob),
    .spec_i          (wt_spec),
    .access_i        (wt_access),
    .priv_i          (wt_priv),
    .sum_i           (wt_sum),
    .mxr_i           (wt_mxr),
    .older_i         (wt_older),
    .load_o          (walk_load),
    .load_pick_o     (walk_load_pick),
    .load_index_o    (walk_load_entry),
    .load_commit_o   (walk_load_commit),
    .load_waiter_o   (walk_load_waiter),
    .withdraw_o      (walk_withdraw),
    .withdraw_pick_o (walk_withdraw_pick),
    .nonspec_o       (miss_nonspec_o[Entries-1:0]),
    .walk_req_valid_o(walk_req_valid_o),
    .walk_req_ready_i(walk_req_ready_i),
    .walk_req_o      (walk_req_o)
  );

  assign walk_event_o = walk_req_valid_o && walk_req_ready_i;

  // A parked entry holds no walk, so the scheduler does not see it. A commit
  // walk lives only as long as its own waiter, so the scheduler abandons it
  // before any AtomicCompare once that waiter is squashed.
  always_comb begin
    miss_live_o = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      miss_live_o[e] = ent_commit[e] ? (|(wt_member[e] & ent_commit_pick[e])) :
                                       (ent_walk_req[e] || ent_walk[e]) && (|wt_member[e]);
    end
  end

  if (Entries < MaxMissEntries) begin : g_nonspec_pad
    assign miss_nonspec_o[MaxMissEntries-1:Entries] = '0;
  end

  // Only some fields of the request struct matter here. The presence of a
  // free entry and waiter, which room_o guarantees, is checked by assertions
  // alone.
  logic unused_bits;
  assign unused_bits = ^{miss_req_i, free_entry_pick.found, free_waiter_found, answer_taken,
                         answer_waiter, lookup_entry, walk_load_entry};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic new_is_head;

  assign new_is_head = miss_req_i.rob == retire_ptr_i;

  a_miss_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) new_alloc |-> free_entry_pick.found);
  a_miss_has_waiter :
  assert property (@(posedge clk_i) disable iff (!rst_ni) new_waiter |-> free_waiter_found);
  a_reserve_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    new_alloc && !new_is_head |-> free_entries >= EntryCountWidth'(2));
  a_reserve_waiter :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    new_waiter && !new_is_head |-> free_waiters >= WaiterCountWidth'(2));
  a_miss_not_fence :
  assert property (@(posedge clk_i) disable iff (!rst_ni) miss_valid_i |-> !is_fence(
    miss_req_i.access
  ));
  a_new_squash_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    miss_valid_i |-> new_squashed == (squash_valid_i &&
                                      rob_squashed(
    miss_req_i.rob, squash_idx_i, retire_ptr_i
  )));
  a_no_merge_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) new_merge |-> !ent_park[merge_index]);
  a_no_merge_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) new_merge |-> !ent_commit[merge_index]);
  a_held_request_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_req_valid_o |-> walk_req_o.commit == ent_commit[walk_req_o.miss[EntryIdWidth-1:0]] &&
                         walk_req_o.vpn == ent_vpn[walk_req_o.miss[EntryIdWidth-1:0]] &&
                         walk_req_o.ctx == ent_ctx[walk_req_o.miss[EntryIdWidth-1:0]] &&
                         walk_req_o.needs_d == ent_needs_d[walk_req_o.miss[EntryIdWidth-1:0]]);
  a_slice_pending_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (slice_answer ? slice_rest : '0) == u_entries.ref_pending_slice);
  a_update_not_inserted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_success |-> !walk_rsp_i.update);

  for (genvar e = 0; e < Entries; e++) begin : g_entry_assert
    a_walk_not_outstanding :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_req_valid_o && walk_req_o.miss == miss_id_t'(e) |-> ent_walk[e]);
    a_park_no_walk :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ent_park[e] |-> !miss_live_o[e] &&
                      !(walk_req_valid_o && walk_req_o.miss == miss_id_t'(e)));
    a_commit_live_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      miss_live_o[e] && ent_commit[e] |-> wt_rob[ent_commit_waiter[e]] == retire_ptr_i);
    a_commit_squashed_not_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ent_commit[e] && wt_squash[ent_commit_waiter[e]] |=> !miss_live_o[e]);
  end
`endif

endmodule
