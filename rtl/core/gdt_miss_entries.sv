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
  localparam int unsigned EntryIdWidth  = (Entries > 1) ? $clog2(Entries) : 1,
  localparam int unsigned WaiterIdWidth = (Waiters > 1) ? $clog2(Waiters) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  // allocation of a new miss
  input logic                        alloc_i,
  input logic     [EntryIdWidth-1:0] alloc_index_i,
  input vpn_t                        alloc_vpn_i,
  input tlb_ctx_t                    alloc_ctx_i,
  input logic                        alloc_needs_d_i,
  input logic                        alloc_admit_i,    // its lookup is admitted in the same cycle

  // lookup admitted this cycle
  input logic                    admit_i,
  input logic [EntryIdWidth-1:0] admit_index_i,

  // slice answer
  input logic                          slice_valid_i,
  input logic       [EntryIdWidth-1:0] slice_index_i,
  input logic                          slice_drop_i,
  input logic                          slice_usable_i,
  input logic                          slice_answer_i,
  input tlb_entry_t                    slice_entry_i,

  // walk request and result
  input logic                          walk_load_i,
  input logic      [ EntryIdWidth-1:0] walk_index_i,
  input logic                          walk_commit_i,
  input logic      [WaiterIdWidth-1:0] walk_waiter_i,
  input logic                          withdraw_i,        // held walk request withdrawn
  input logic      [ EntryIdWidth-1:0] withdraw_index_i,
  input logic      [      Entries-1:0] walk_target_i,
  input logic      [      Entries-1:0] walk_drop_i,
  input walk_rsp_t                     walk_rsp_i,
  input logic      [      Waiters-1:0] walk_refused_i,    // answered now from an update outcome

  // leaf
  input logic   inv_apply_i,
  input scope_t inv_scope_i,

  // waiters
  input  logic [Waiters-1:0] member_i       [Entries],
  input  logic [Waiters-1:0] live_next_i    [Entries],
  input  logic [Waiters-1:0] pending_i,
  output logic [Waiters-1:0] pending_set_o,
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

  output logic [Entries-1:0] due_o,  // a waiting lookup may present this cycle
  output logic [Entries-1:0] retry_next_o,  // due next cycle, unless this cycle's squash frees it
  output logic [Entries-1:0] covered_o,  // a covering scope came since the lookup was admitted
  output logic [Entries-1:0] key_scope_o,  // this cycle's scope covers the key, apply or not
  output logic [Entries-1:0] older_than_o[Entries],  // [e][i]: i was allocated before e

  // key and result
  output vpn_t                     vpn_o     [Entries],
  output tlb_ctx_t                 ctx_o     [Entries],
  output logic       [Entries-1:0] needs_d_o,
  output tlb_entry_t               trans_o   [Entries],
  output logic       [Entries-1:0] fault_o,
  output cause_e                   cause_o   [Entries],
  output pa_t                      gpa_o     [Entries],
  output logic       [Entries-1:0] implicit_o,
  output logic       [Entries-1:0] update_o
);

  typedef logic [EntryIdWidth-1:0] entry_id_t;
  typedef logic [WaiterIdWidth-1:0] waiter_id_t;

  typedef enum logic [2:0] {
    EntFree    = 3'd0,
    EntLookup  = 3'd1,
    EntSlice   = 3'd2,
    EntWalkReq = 3'd3,
    EntWalk    = 3'd4,
    EntAnswer  = 3'd5,
    EntPark    = 3'd6
  } entry_state_e;

  entry_state_e       state_q  [Entries];
  entry_state_e       state_d  [Entries];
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

  vpn_t               vpn_q      [Entries];
  tlb_ctx_t           ctx_q      [Entries];
  logic [Entries-1:0] needs_d_q;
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
      free_o[e]     = state_q[e] == EntFree;
      lookup_o[e]   = state_q[e] == EntLookup;
      slice_o[e]    = state_q[e] == EntSlice;
      walk_req_o[e] = state_q[e] == EntWalkReq;
      walk_o[e]     = state_q[e] == EntWalk;
      answer_o[e]   = state_q[e] == EntAnswer;
      park_o[e]     = state_q[e] == EntPark;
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

  // next state
  always_comb begin
    logic [Waiters-1:0] live_next;
    logic [Waiters-1:0] refused;
    logic               started;
    logic               walk_sent;
    logic               withdrawn;
    logic               youngest;

    state_d         = state_q;
    due_d              = ~due_q;
    older_d         = older_q;
    pending_set_o   = '0;
    pending_clear_o = '0;

    for (int unsigned e = 0; e < Entries; e++) begin
      live_next = live_next_i[e];
      refused   = live_next & walk_refused_i;
      started   = admit_i && (admit_index_i == entry_id_t'(e));
      walk_sent = walk_load_i && (walk_index_i == entry_id_t'(e));
      withdrawn = withdraw_i && (withdraw_index_i == entry_id_t'(e));
      youngest  = 1'b0;

      case (state_q[e])
        EntLookup: begin
          if (started) state_d[e] = EntSlice;
          else if (!(|live_next)) state_d[e] = EntFree;
        end

        EntSlice: begin
          if (slice_valid_i && slice_index_i == entry_id_t'(e)) begin
            if (!(|live_next)) begin
              state_d[e] = EntFree;
            end else if (slice_drop_i) begin
              state_d[e] = EntLookup;
            end else if (!slice_usable_i) begin
              state_d[e] = EntWalkReq;
            end else begin
              state_d[e]    = EntAnswer;
              pending_set_o = pending_set_o | live_next;
            end
          end
        end

        EntWalkReq: begin
          if (walk_sent) begin
            state_d[e] = EntWalk;
          end else if (!(|live_next)) begin
            state_d[e] = EntFree;
          end
        end

        EntWalk: begin
          if (withdrawn) begin
            state_d[e] = EntFree;
          end else if (walk_target_i[e]) begin
            if (!(|live_next)) begin
              state_d[e] = EntFree;
            end else if (walk_drop_i[e]) begin
              state_d[e] = EntLookup;
              youngest   = 1'b1;
            end else if (walk_update && !(|refused)) begin
              state_d[e] = EntPark;
            end else begin
              state_d[e]    = EntAnswer;
              pending_set_o = pending_set_o | (walk_update ? refused : live_next);
            end
          end
        end

        // After an update outcome the waiters it did not refuse stay live
        // but never pending, and the entry parks once the others are gone.
        EntAnswer: begin
          if (!(|live_next)) begin
            state_d[e] = EntFree;
          end else if (inv_apply_i && key_scope[e]) begin
            state_d[e]      = EntLookup;
            pending_clear_o = pending_clear_o | member_i[e];
            youngest        = 1'b1;
          end else if (update_q[e] && !(|(live_next & pending_i))) begin
            state_d[e] = EntPark;
          end
        end

        EntPark: begin
          if (walk_sent) begin
            state_d[e] = EntWalk;
          end else if (!(|live_next)) begin
            state_d[e] = EntFree;
          end
        end

        EntFree: begin
          if (alloc_i && alloc_index_i == entry_id_t'(e)) begin
            state_d[e]      = alloc_admit_i ? EntSlice : EntLookup;
            due_d[e]        = 1'b0;
            youngest        = 1'b1;
          end
        end

        default: state_d[e] = EntFree;
      endcase

      // A new entry, or one back in its lookup after a walk or a held
      // answer, becomes the youngest
      if (youngest) begin
        for (int unsigned i = 0; i < Entries; i++) begin
          older_d[e][i] = 1'b0;
          older_d[i][e] = (i != e);
        end
      end

      // The admission clears the bit whatever scope comes with it, because
      // a new entry's key is written in that cycle and the epoch guard of
      // the slice answer covers it.
      covered_d[e] = !started && (covered_q[e] || (inv_apply_i && key_scope[e]));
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
      logic held;
      held = |member_i[e];
      case (state_q[e])
        EntLookup: retry_next_o[e] = held;
        EntSlice:  retry_next_o[e] = held && slice_valid_i && slice_drop_i &&
                                     (slice_index_i == entry_id_t'(e));
        EntWalk:   retry_next_o[e] = held && walk_target_i[e] && walk_drop_i[e];
        EntAnswer: retry_next_o[e] = held && inv_apply_i && key_scope[e];
        default:   retry_next_o[e] = 1'b0;
      endcase
      retry_next_o[e] = retry_next_o[e] && !due_q[e];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q        <= '0;
      covered_q    <= '0;
      update_q     <= '0;
      commit_q     <= '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        state_q[e] <= EntFree;
        older_q[e] <= '0;
      end
    end else begin
      state_q      <= state_d;
      due_q        <= due_d;
      covered_q    <= covered_d;
      older_q      <= older_d;
      if (slice_answer_i) update_q[slice_index_i] <= 1'b0;
      if (walk_load_i) commit_q[walk_index_i] <= walk_commit_i;
      for (int unsigned e = 0; e < Entries; e++) begin
        if (walk_target_i[e] && !walk_drop_i[e]) update_q[e] <= walk_update;
      end
    end
  end

  // key and result
  always_ff @(posedge clk_i) begin
    if (walk_load_i) commit_waiter_q[walk_index_i] <= walk_waiter_i;
    if (alloc_i) begin
      vpn_q[alloc_index_i]     <= alloc_vpn_i;
      ctx_q[alloc_index_i]     <= alloc_ctx_i;
      needs_d_q[alloc_index_i] <= alloc_needs_d_i;
    end
    if (slice_answer_i) begin
      trans_q[slice_index_i] <= slice_entry_i;
      fault_q[slice_index_i] <= 1'b0;
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      if (walk_target_i[e] && !walk_drop_i[e]) begin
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
  assign trans_o      = trans_q;
  assign fault_o      = fault_q;
  assign cause_o      = cause_q;
  assign gpa_o        = gpa_q;
  assign implicit_o   = implicit_q;
  assign update_o     = update_q;
  assign commit_waiter_o = commit_waiter_q;

  // the targets, drop flag and epoch of a walk result are judged outside
  logic unused_bits;
  assign unused_bits = ^{walk_rsp_i};

`ifndef SYNTHESIS
  logic [Waiters-1:0] member_past[Entries];

  always_ff @(posedge clk_i) begin
    member_past <= member_i;
  end

  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i |-> state_q[alloc_index_i] == EntFree);
  a_slice_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slice_valid_i |-> state_q[slice_index_i] == EntSlice);
  a_walk_load_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_load_i |-> state_q[walk_index_i] inside {EntWalkReq, EntPark});
  a_pending_set_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pending_set_o & pending_i) == '0);
  a_commit_from_park :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_load_i |-> walk_commit_i == (state_q[walk_index_i] == EntPark));
  a_commit_waiter_member :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_load_i && walk_commit_i |-> member_i[walk_index_i][walk_waiter_i]);
  a_withdraw_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    withdraw_i |-> walk_o[withdraw_index_i] && !walk_target_i[withdraw_index_i]);
  a_withdraw_no_waiter :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    withdraw_i |-> live_next_i[withdraw_index_i] == '0);

  for (genvar e = 0; e < Entries; e++) begin : g_entry_assert
    a_state_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[e] inside {EntFree, EntLookup, EntSlice, EntWalkReq, EntWalk, EntAnswer,
                         EntPark});
    a_retry_next :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (retry_next_o[e] && (|live_next_i[e])) == (state_d[e] == EntLookup && due_d[e]));
    a_walk_target_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_target_i[e] |-> state_q[e] == EntWalk);
    a_free_no_waiter :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[e] == EntFree |-> member_i[e] == '0);
    a_park_not_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[e] == EntPark |-> (member_i[e] & pending_i) == '0);
    a_park_no_result :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[e] == EntPark |-> !walk_target_i[e] &&
                                !(slice_valid_i && slice_index_i == entry_id_t'(e)));
    a_park_after_update :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[e] != EntPark && state_d[e] == EntPark |->
        update_q[e] || (walk_target_i[e] && walk_update));
    // a commit walk keeps exactly the waiters it was sent with
    a_key_covers_result :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[e] == EntAnswer && !fault_q[e] && scope_match(
      inv_scope_i, trans_q[e]
    ) |-> key_scope[e]);
    a_commit_no_new_member :
    assert property (@(posedge clk_i) disable iff (!rst_ni) commit_o[e] && $past(
      commit_o[e]
    ) |-> (member_i[e] & ~member_past[e]) == '0);
  end
`endif

endmodule
