// Entry table of the miss handler. An entry holds one key (4 KiB VPN,
// context, needs-D) from allocation through its L2 lookup, a walk if the
// slice misses, and the answer phase, and it keeps the translation or fault
// its waiters are answered from. A walk that stops at a PTE needing A or D
// answers only the waiters it refuses, and the entry then parks without a
// walk until one of its waiters reaches the retire pointer and sends the
// commit walk. A commit walk belongs to that one waiter. An entry is freed
// as soon as no live waiter is left, and a scope that covers the key's
// 512 GiB region sends a held result back to the lookup.
module gdt_miss_entries
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter  int unsigned Entries       = 8,
  parameter  int unsigned Waiters       = 16,
  parameter  int unsigned Slices        = 4,
  localparam int unsigned EntryIdWidth  = (Entries > 1) ? $clog2(Entries) : 1,
  localparam int unsigned WaiterIdWidth = (Waiters > 1) ? $clog2(Waiters) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  // allocation of a new miss into the first free entry (alloc_pick_i)
  input logic                    alloc_i,
  input logic      [Entries-1:0] alloc_pick_i,
  input vpn_t                    alloc_vpn_i,
  input tlb_ctx_t                alloc_ctx_i,
  input logic                    alloc_needs_d_i,
  input slice_id_t               alloc_slice_i,
  input logic                    alloc_admit_i,    // its lookup is admitted in the same cycle

  // lookup admitted this cycle
  input logic               admit_i,
  input logic [Entries-1:0] admit_pick_i,

  // slice answer, for the entry marked in answer_here_i, and what its
  // waiters are (gdt_miss_lookup)
  input logic       [Entries-1:0] answer_here_i,
  input logic                     slice_drop_i,
  input logic                     slice_drop_held_i,  // the drop cases other than the epoch
  input logic                     slice_usable_i,
  input logic                     slice_any_live_i,
  input logic                     slice_rest_any_i,
  input tlb_entry_t               slice_entry_i,

  // walk request and result
  input logic                          walk_load_i,
  input logic      [      Entries-1:0] walk_pick_i,
  input logic                          walk_commit_i,
  input logic      [WaiterIdWidth-1:0] walk_waiter_i,
  input logic                          withdraw_i,       // held walk request withdrawn
  input logic      [      Entries-1:0] withdraw_pick_i,
  input logic      [      Entries-1:0] walk_target_i,
  input logic      [      Entries-1:0] walk_drop_i,
  input walk_rsp_t                     walk_rsp_i,
  input logic      [      Waiters-1:0] walk_refused_i,   // answered now from an update outcome

  // leaf
  input logic   inv_apply_i,
  input scope_t inv_scope_i,

  // Waiters. merge_i marks the entry a new waiter joins, and the answer of
  // the cycle takes answer_held_i unless an L2 hit is answered
  // (answer_slice_i). live_next_i is for the checks only.
  input  logic [Waiters-1:0] member_i       [Entries],
  input  logic [Waiters-1:0] live_of_i      [Entries],
  input  logic [Waiters-1:0] live_next_i    [Entries],
  input  logic [Entries-1:0] merge_i,
  input  logic [Waiters-1:0] pending_i,
  input  logic [Waiters-1:0] answer_held_i,
  input  logic               answer_slice_i,
  output logic [Waiters-1:0] pending_walk_o,
  output logic [Waiters-1:0] pending_clear_o,

  // state by kind
  output logic [Entries-1:0] free_o,
  output logic [Entries-1:0] lookup_o,  // waits to present its L2 lookup
  output logic [Entries-1:0] slice_o,  // lookup admitted, slice answer outstanding
  output logic [Entries-1:0] walk_req_o,  // L2 missed, walk request not yet issued
  output logic [Entries-1:0] walk_o,  // walk request issued, result outstanding
  output logic [Entries-1:0] answer_o,  // holds a result, waiters being answered
  output logic [Entries-1:0] park_o,  // waits for a waiter at the retire pointer
  output logic [Entries-1:0] commit_o,  // walk request or walk is a commit walk
  output logic [WaiterIdWidth-1:0] commit_waiter_o[Entries],
  output logic [Waiters-1:0] commit_pick_o[Entries],  // one-hot of commit_waiter_o

  output logic [Entries-1:0] due_o,  // a waiting lookup may present this cycle
  // Lookups due next cycle, unless this cycle's squash frees them:
  // retry_next_o whatever the epochs of the answers in transit, and the
  // others when the slice answer's or the walk result's epoch is stale.
  output logic [Entries-1:0] retry_next_o,
  output logic [Entries-1:0] retry_slice_stale_o,
  output logic [Entries-1:0] retry_walk_stale_o,
  output logic [Entries-1:0] covered_o,  // a covering scope came since the lookup was admitted
  output logic [Entries-1:0] key_scope_o,  // this cycle's scope covers the key, apply or not
  output logic [Entries-1:0] older_than_o[Entries],  // [e][i]: i was allocated before e

  // key and result
  output vpn_t                     vpn_o     [Entries],
  output tlb_ctx_t                 ctx_o     [Entries],
  output logic       [Entries-1:0] needs_d_o,
  output slice_id_t                slice_id_o[Entries],  // slice of the key
  output tlb_entry_t               trans_o   [Entries],
  output logic       [Entries-1:0] fault_o,
  output cause_e                   cause_o   [Entries],
  output pa_t                      gpa_o     [Entries],
  output logic       [Entries-1:0] implicit_o,
  output logic       [Entries-1:0] update_o
);

  typedef logic [WaiterIdWidth-1:0] waiter_id_t;

  // One flop per state, so the late answers of slices and walks reach each
  // next-state bit through a short AND-OR.
  localparam int unsigned StFree = 0;
  localparam int unsigned StLookup = 1;
  localparam int unsigned StSlice = 2;
  localparam int unsigned StWalkReq = 3;
  localparam int unsigned StWalk = 4;
  localparam int unsigned StAnswer = 5;
  localparam int unsigned StPark = 6;
  localparam int unsigned NumStates = 7;

  typedef logic [NumStates-1:0] state_t;

  localparam state_t StateFree = state_t'(1) << StFree;

  state_t             state_q  [Entries];
  state_t             state_d  [Entries];
  // An entry's due bit is cleared at allocation and toggles every cycle, so
  // a lookup that waits presents again only on every second cycle from T+2.
  logic [Entries-1:0] due_q;
  logic [Entries-1:0] due_d;
  logic [Entries-1:0] covered_q;
  logic [Entries-1:0] covered_d;
  // [i][j]: i was allocated before j. An entry that goes back to its lookup
  // after a walk or a held answer counts as allocated again, because its
  // requests then count as accepted in that cycle for the lookup order.
  logic [Entries-1:0] older_q  [Entries];
  logic [Entries-1:0] older_d  [Entries];
  logic [Entries-1:0] commit_q;
  waiter_id_t         commit_waiter_q [Entries];
  logic [Waiters-1:0] commit_pick_q   [Entries];

  vpn_t               vpn_q      [Entries];
  tlb_ctx_t           ctx_q      [Entries];
  logic [Entries-1:0] needs_d_q;
  slice_id_t          slice_id_q [Entries];
  tlb_entry_t         trans_q    [Entries];
  logic [Entries-1:0] fault_q;
  cause_e             cause_q    [Entries];
  pa_t                gpa_q      [Entries];
  logic [Entries-1:0] implicit_q;
  logic [Entries-1:0] update_q;
  logic [Entries-1:0] key_scope;
  logic               walk_update;

  assign walk_update = walk_rsp_i.update && !walk_rsp_i.fault;

  // state by kind
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      free_o[e]     = state_q[e][StFree];
      lookup_o[e]   = state_q[e][StLookup];
      slice_o[e]    = state_q[e][StSlice];
      walk_req_o[e] = state_q[e][StWalkReq];
      walk_o[e]     = state_q[e][StWalk];
      answer_o[e]   = state_q[e][StAnswer];
      park_o[e]     = state_q[e][StPark];
      commit_o[e]   = walk_o[e] && commit_q[e];
      for (int unsigned i = 0; i < Entries; i++) begin
        older_than_o[e][i] = older_q[i][e];
      end
    end
  end

  // Key match. The probe spans the key's 512 GiB region with G clear, which
  // contains every translation or fault the entry can hold, a 512 GiB leaf
  // included, so the held result needs no compare of its own.
  localparam int unsigned RegionLsb = 3 * WalkIndexWidth;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      tlb_entry_t probe;
      probe        = '0;
      probe.vpn    = {vpn_q[e][VpnWidth-1:RegionLsb], inv_scope_i.vpn[RegionLsb-1:0]};
      probe.level  = Level4K;
      probe.virt   = ctx_q[e].virt;
      probe.asid   = ctx_q[e].asid;
      probe.vmid   = ctx_q[e].vmid;
      probe.core   = ctx_q[e].core;
      key_scope[e] = scope_match(inv_scope_i, probe);
    end
  end

  // Next state. Each state's live waiters after this cycle are its live
  // waiters now with the answered one and a merging one applied, and only
  // these can change them: a merge reaches a WalkReq or Walk entry that no
  // walk result names, an answer of an L2 hit an entry that gets its slice
  // answer, and a held answer an Answer entry, never in the cycle of a scope.
  // A held walk request is withdrawn only in a cycle without its result.
  // The forms below use that.
  logic [Entries-1:0] youngest;
  logic [Entries-1:0] walk_keep;

  always_comb begin
    pending_walk_o  = '0;
    pending_clear_o = '0;

    for (int unsigned e = 0; e < Entries; e++) begin
      logic   live_any;
      logic   alloc_here;
      logic   started;
      logic   here;
      logic   answered;
      logic   walk_sent;
      logic   withdrawn;
      logic   target;
      logic   refused_any;
      logic   parks;
      logic   scope_back;
      logic   answer_pending;
      logic   lookup_left;
      logic   slice_left;
      logic   walk_req_left;
      logic   walk_left;
      logic   answer_left;
      logic   park_left;
      state_t cur;
      state_t nxt;

      cur         = state_q[e];
      live_any    = |live_of_i[e];
      alloc_here  = alloc_i && alloc_pick_i[e];
      started     = admit_i && admit_pick_i[e];
      here        = answer_here_i[e];
      answered    = slice_any_live_i && !slice_drop_i && slice_usable_i;
      walk_sent   = walk_load_i && walk_pick_i[e];
      withdrawn   = withdraw_i && withdraw_pick_i[e];
      target      = walk_target_i[e];
      refused_any = |(live_of_i[e] & walk_refused_i);
      parks       = walk_update && !refused_any;
      scope_back  = inv_apply_i && key_scope[e];

      // whether a live waiter is left after this cycle, per state
      lookup_left   = live_any;
      slice_left    = answered ? slice_rest_any_i : slice_any_live_i;
      walk_req_left = live_any || merge_i[e];
      walk_left     = live_any;
      park_left     = live_any;

      // An L2 hit answered this cycle takes no waiter of an Answer entry,
      // and a held answer is taken only when none is.
      answer_left    = answer_slice_i ? live_any : (|(live_of_i[e] & ~answer_held_i));
      answer_pending = answer_slice_i ? (|(live_of_i[e] & pending_i)) :
                                        (|(live_of_i[e] & pending_i & ~answer_held_i));

      nxt            = '0;
      nxt[StFree]    = (cur[StFree] && !alloc_here) ||
                       (cur[StLookup] && !started && !lookup_left) ||
                       (cur[StSlice] && here && !slice_left) ||
                       (cur[StWalkReq] && !walk_sent && !walk_req_left) ||
                       (cur[StWalk] && (withdrawn || (target && !walk_left))) ||
                       (cur[StAnswer] && !answer_left) ||
                       (cur[StPark] && !walk_sent && !park_left);
      nxt[StLookup]  = (cur[StFree] && alloc_here && !alloc_admit_i) ||
                       (cur[StLookup] && !started && lookup_left) ||
                       (cur[StSlice] && here && slice_left && slice_drop_i) ||
                       (cur[StWalk] && target && walk_left && walk_drop_i[e]) ||
                       (cur[StAnswer] && live_any && scope_back);
      nxt[StSlice]   = (cur[StFree] && alloc_here && alloc_admit_i) ||
                       (cur[StLookup] && started) ||
                       (cur[StSlice] && !here);
      nxt[StWalkReq] = (cur[StSlice] && here && slice_left && !slice_drop_i && !slice_usable_i) ||
                       (cur[StWalkReq] && !walk_sent && walk_req_left);
      nxt[StWalk]    = ((cur[StWalkReq] || cur[StPark]) && walk_sent) ||
                       (cur[StWalk] && !withdrawn && !target);
      nxt[StAnswer]  = (cur[StSlice] && here && slice_left && answered) ||
                       (cur[StWalk] && target && walk_left && !parks && !walk_drop_i[e]) ||
                       (cur[StAnswer] && answer_left && !scope_back &&
                        !(update_q[e] && !answer_pending));
      // After an update outcome the waiters it did not refuse stay live
      // but never pending, and the entry parks once the others are gone.
      nxt[StPark]    = (cur[StWalk] && target && walk_left && parks && !walk_drop_i[e]) ||
                       (cur[StAnswer] && answer_left && !scope_back && update_q[e] &&
                        !answer_pending) ||
                       (cur[StPark] && !walk_sent && park_left);
      state_d[e]     = nxt;

      walk_keep[e]   = cur[StWalk] && target && !walk_drop_i[e];
      youngest[e]    = (cur[StFree] && alloc_here) ||
                       (cur[StWalk] && target && walk_left && walk_drop_i[e]) ||
                       (cur[StAnswer] && live_any && scope_back);

      pending_clear_o = pending_clear_o | ((cur[StAnswer] && live_any && scope_back) ?
                                           member_i[e] : '0);
    end

    // A live waiter of a kept walk result becomes pending unless an update
    // outcome leaves it waiting, and then its entry answers too.
    for (int unsigned w = 0; w < Waiters; w++) begin
      logic [Entries-1:0] live_in;
      for (int unsigned e = 0; e < Entries; e++) live_in[e] = live_of_i[e][w];
      pending_walk_o[w] = (|(live_in & walk_keep)) && (!walk_update || walk_refused_i[w]);
    end
  end

  // A new entry, or one back in its lookup after a walk or a held answer,
  // becomes the youngest
  always_comb begin
    older_d = older_q;
    for (int unsigned e = 0; e < Entries; e++) begin
      due_d[e] = !(state_q[e][StFree] && alloc_i && alloc_pick_i[e]) && !due_q[e];
      if (youngest[e]) begin
        for (int unsigned i = 0; i < Entries; i++) begin
          older_d[e][i] = 1'b0;
          older_d[i][e] = (i != e);
        end
      end

      // The admission clears the bit whatever scope comes with it, because
      // a new entry's key is written in that cycle and the epoch guard of
      // the slice answer covers it.
      covered_d[e] = !(admit_i && admit_pick_i[e]) &&
                     (covered_q[e] || (inv_apply_i && key_scope[e]));
    end
  end

  // Lookups due next cycle, for the presentation register. An entry that is
  // not due now cannot be admitted now, so this cycle's admission, which the
  // slices decide late, is left out. So is this cycle's squash, which also
  // arrives late, and the withdrawal of a held walk request, which follows
  // the squash. On the way into a lookup no waiter is answered and none
  // merges in, so only a squash can take the last waiter, and the lookup
  // registers whether one is left.
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      logic retry_turn;
      retry_turn             = (|member_i[e]) && !due_q[e];
      retry_next_o[e]        = retry_turn &&
                               (state_q[e][StLookup] ||
                                (state_q[e][StSlice] && answer_here_i[e] && slice_drop_held_i) ||
                                (state_q[e][StWalk] && walk_target_i[e] && inv_apply_i &&
                                 key_scope[e]) ||
                                (state_q[e][StAnswer] && inv_apply_i && key_scope[e]));
      retry_slice_stale_o[e] = retry_turn && state_q[e][StSlice] && answer_here_i[e];
      retry_walk_stale_o[e]  = retry_turn && state_q[e][StWalk] && walk_target_i[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q        <= '0;
      covered_q    <= '0;
      update_q     <= '0;
      commit_q     <= '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        state_q[e] <= StateFree;
        older_q[e] <= '0;
      end
    end else begin
      state_q      <= state_d;
      due_q        <= due_d;
      covered_q    <= covered_d;
      older_q      <= older_d;
      for (int unsigned e = 0; e < Entries; e++) begin
        if (walk_load_i && walk_pick_i[e]) commit_q[e] <= walk_commit_i;
        if (answer_here_i[e]) update_q[e] <= 1'b0;
        if (walk_target_i[e]) update_q[e] <= walk_update;
      end
    end
  end

  // Key and result. The result registers of an entry are read only while it
  // answers, so a slice answer or walk result is written whether or not it
  // is kept.
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (walk_load_i && walk_pick_i[e]) begin
        commit_waiter_q[e] <= walk_waiter_i;
        commit_pick_q[e]   <= Waiters'(1) << walk_waiter_i;
      end
      if (alloc_i && alloc_pick_i[e]) begin
        vpn_q[e]      <= alloc_vpn_i;
        ctx_q[e]      <= alloc_ctx_i;
        needs_d_q[e]  <= alloc_needs_d_i;
        slice_id_q[e] <= alloc_slice_i;
      end
      if (answer_here_i[e]) begin
        trans_q[e] <= slice_entry_i;
        fault_q[e] <= 1'b0;
      end
      if (walk_target_i[e]) begin
        trans_q[e]    <= walk_rsp_i.entry;
        fault_q[e]    <= walk_rsp_i.fault;
        cause_q[e]    <= walk_rsp_i.cause;
        gpa_q[e]      <= walk_rsp_i.gpa;
        implicit_q[e] <= walk_rsp_i.implicit;
      end
    end
  end

  assign due_o        = due_q;
  assign covered_o    = covered_q;
  assign key_scope_o  = key_scope;
  assign vpn_o        = vpn_q;
  assign ctx_o        = ctx_q;
  assign needs_d_o    = needs_d_q;
  assign slice_id_o   = slice_id_q;
  assign trans_o      = trans_q;
  assign fault_o      = fault_q;
  assign cause_o      = cause_q;
  assign gpa_o        = gpa_q;
  assign implicit_o   = implicit_q;
  assign update_o     = update_q;
  assign commit_waiter_o = commit_waiter_q;
  assign commit_pick_o   = commit_pick_q;

  // the targets, drop flag and epoch of a walk result are judged outside
  logic unused_bits;
  assign unused_bits = ^{walk_rsp_i};

`ifndef SYNTHESIS
  typedef logic [EntryIdWidth-1:0] entry_id_t;

  typedef enum logic [2:0] {
    EntFree    = 3'd0,
    EntLookup  = 3'd1,
    EntSlice   = 3'd2,
    EntWalkReq = 3'd3,
    EntWalk    = 3'd4,
    EntAnswer  = 3'd5,
    EntPark    = 3'd6
  } entry_state_e;

  logic [Waiters-1:0] member_past[Entries];

  always_ff @(posedge clk_i) begin
    member_past <= member_i;
  end

  // The next state as judged from each entry's live waiters after this
  // cycle, which the forms above must match.
  entry_state_e       ref_state  [Entries];
  entry_state_e       ref_next   [Entries];
  logic [Waiters-1:0] ref_pending_slice;
  logic [Waiters-1:0] ref_pending_walk;
  logic [Waiters-1:0] ref_pending_clear;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      ref_state[e] = entry_state_e'(0);
      for (int unsigned k = 0; k < NumStates; k++) begin
        if (state_q[e][k]) ref_state[e] = entry_state_e'(k);
      end
    end
  end

  always_comb begin
    ref_pending_slice = '0;
    ref_pending_walk  = '0;
    ref_pending_clear = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      logic [Waiters-1:0] live_next;
      logic [Waiters-1:0] refused;
      live_next   = live_next_i[e];
      refused     = live_next & walk_refused_i;
      ref_next[e] = ref_state[e];
      case (ref_state[e])
        EntLookup: begin
          if (admit_i && admit_pick_i[e]) ref_next[e] = EntSlice;
          else if (!(|live_next)) ref_next[e] = EntFree;
        end
        EntSlice: begin
          if (answer_here_i[e]) begin
            if (!(|live_next)) ref_next[e] = EntFree;
            else if (slice_drop_i) ref_next[e] = EntLookup;
            else if (!slice_usable_i) ref_next[e] = EntWalkReq;
            else begin
              ref_next[e]       = EntAnswer;
              ref_pending_slice = ref_pending_slice | live_next;
            end
          end
        end
        EntWalkReq, EntPark: begin
          if (walk_load_i && walk_pick_i[e]) ref_next[e] = EntWalk;
          else if (!(|live_next)) ref_next[e] = EntFree;
        end
        EntWalk: begin
          if (withdraw_i && withdraw_pick_i[e]) begin
            ref_next[e] = EntFree;
          end else if (walk_target_i[e]) begin
            if (!(|live_next)) ref_next[e] = EntFree;
            else if (walk_drop_i[e]) ref_next[e] = EntLookup;
            else if (walk_update && !(|refused)) ref_next[e] = EntPark;
            else begin
              ref_next[e]      = EntAnswer;
              ref_pending_walk = ref_pending_walk | (walk_update ? refused : live_next);
            end
          end
        end
        EntAnswer: begin
          if (!(|live_next)) begin
            ref_next[e] = EntFree;
          end else if (inv_apply_i && key_scope[e]) begin
            ref_next[e]       = EntLookup;
            ref_pending_clear = ref_pending_clear | member_i[e];
          end else if (update_q[e] && !(|(live_next & pending_i))) begin
            ref_next[e] = EntPark;
          end
        end
        EntFree: begin
          if (alloc_i && alloc_pick_i[e]) ref_next[e] = alloc_admit_i ? EntSlice : EntLookup;
        end
        default: ref_next[e] = EntFree;
      endcase
    end
  end

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> $onehot(
    alloc_pick_i
  ) && (alloc_pick_i & ~free_o) == '0);
  a_slice_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (answer_here_i & ~slice_o) == '0);
  a_walk_load_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_load_i |-> $onehot(
    walk_pick_i
  ) && (walk_pick_i & ~(walk_req_o | park_o)) == '0);
  a_commit_from_park :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_load_i |-> walk_commit_i == (|(walk_pick_i & park_o)));
  a_withdraw_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) withdraw_i |-> $onehot(
    withdraw_pick_i
  ) && (withdraw_pick_i & ~(walk_o & ~walk_target_i)) == '0);
  a_pending_set_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pending_walk_o & pending_i) == '0);
  a_ref_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_clear_o == ref_pending_clear && pending_walk_o == ref_pending_walk);
  a_merge_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (merge_i & ~((walk_req_o | walk_o) & ~walk_target_i)) == '0);

  for (genvar e = 0; e < Entries; e++) begin : g_entry_assert
    a_state_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(state_q[e]));
    a_state_ref :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_d[e] == (state_t'(1) << ref_next[e]));
    a_commit_waiter_member :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_load_i && walk_commit_i && walk_pick_i[e] |-> member_i[e][walk_waiter_i]);
    a_withdraw_no_waiter :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      withdraw_i && withdraw_pick_i[e] |-> live_next_i[e] == '0);
    a_retry_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((retry_next_o[e] || (retry_slice_stale_o[e] && slice_drop_i) ||
        (retry_walk_stale_o[e] && walk_drop_i[e])) && (|live_next_i[e])) ==
      (state_d[e][StLookup] && due_d[e]));
    a_walk_target_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni) walk_target_i[e] |-> walk_o[e]);
    a_free_no_waiter :
    assert property (@(posedge clk_i) disable iff (!rst_ni) free_o[e] |-> member_i[e] == '0);
    a_park_not_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      park_o[e] |-> (member_i[e] & pending_i) == '0);
    a_park_no_result :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      park_o[e] |-> !walk_target_i[e] && !answer_here_i[e]);
    a_park_after_update :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !park_o[e] && state_d[e][StPark] |-> update_q[e] || (walk_target_i[e] && walk_update));
    a_slice_key :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !free_o[e] |-> slice_id_q[e] == slice_hash(
      vpn_q[e], Slices
    ));
    a_key_covers_result :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      answer_o[e] && !fault_q[e] && scope_match(
      inv_scope_i, trans_q[e]
    ) |-> key_scope[e]);
    // a commit walk keeps exactly the waiters it was sent with
    a_commit_no_new_member :
    assert property (@(posedge clk_i) disable iff (!rst_ni) commit_o[e] && $past(
      commit_o[e]
    ) |-> (member_i[e] & ~member_past[e]) == '0);
  end
`endif

endmodule
