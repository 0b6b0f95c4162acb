// L2 lookups of the miss handler. Entries waiting to present go in allocation
// order, each on its own parity, a new miss is presented only when none waits, and
// each slice answer is judged against the scopes that overtook it and the
// live waiters of its entry. The bank-conflict count of the cycle is formed
// here too.
module gdt_miss_lookup
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter  int unsigned Entries       = 8,
  parameter  int unsigned Waiters       = 16,
  parameter  int unsigned CoreId        = 0,
  parameter  int unsigned Slices        = 4,
  localparam int unsigned EntryIdWidth  = (Entries > 1) ? $clog2(Entries) : 1,
  localparam int unsigned WaiterIdWidth = (Waiters > 1) ? $clog2(Waiters) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  // entries
  input logic      [Entries-1:0] lookup_i,
  input logic      [Entries-1:0] slice_i,
  input logic      [Entries-1:0] due_i,
  input logic      [Entries-1:0] retry_next_i,
  input logic      [Entries-1:0] retry_slice_stale_i,
  input logic      [Entries-1:0] retry_walk_stale_i,
  input logic                    walk_stale_i,
  input logic      [Entries-1:0] any_live_i,
  input logic      [Waiters-1:0] live_next_i        [Entries],  // for the checks only
  input logic      [Entries-1:0] covered_i,
  input logic      [Entries-1:0] key_scope_i,
  input logic      [Entries-1:0] older_than_i       [Entries],
  input vpn_t                    vpn_i              [Entries],
  input tlb_ctx_t                ctx_i              [Entries],
  input slice_id_t               slice_id_i         [Entries],

  // new miss that takes a free entry this cycle
  input logic                         new_alloc_i,
  input logic      [EntryIdWidth-1:0] new_index_i,
  input logic      [     Entries-1:0] new_pick_i,   // one-hot of new_index_i
  input vpn_t                         new_vpn_i,
  input tlb_ctx_t                     new_ctx_i,
  input slice_id_t                    new_slice_i,

  // waiters
  input logic    [Waiters-1:0]              member_i [Entries],
  input logic    [Waiters-1:0]              live_of_i[Entries],  // for the checks only
  input logic    [Waiters-1:0]              squash_i,
  input access_e                            access_i [Waiters],
  input logic    [Waiters-1:0]              gmxr_i,
  input logic    [Waiters-1:0][Waiters-1:0] older_i,

  input epoch_t epoch_i,
  input logic   inv_apply_i,

  output logic       slc_req_valid_o,
  input  logic       slc_req_ready_i,
  output slice_req_t slc_req_o,
  input  logic       slc_rsp_valid_i,
  input  slice_rsp_t slc_rsp_i,

  // lookup admitted this cycle
  output logic                    admit_o,
  output logic [     Entries-1:0] admit_pick_o,   // one-hot of the presented entry
  output logic [EntryIdWidth-1:0] admit_index_o,
  output logic                    present_new_o,

  // Slice answer. answer_here_o marks the entry it belongs to, and the rest
  // describe that entry's waiters from held state: any_live_o whether one
  // is live, slice_waiter_o the oldest (answered first), rest_o the live
  // ones left to answer and members_o all of them, squashed ones included.
  output logic [Entries-1:0] answer_here_o,
  output logic [Entries-1:0] answer_entry_o,
  output logic               slice_drop_o,
  output logic               slice_drop_held_o,
  output logic               slice_usable_o,
  output logic               slice_answer_o,
  output logic               slice_any_live_o,
  output logic               slice_rest_any_o,
  output logic [Waiters-1:0] slice_waiter_o,
  output logic [Waiters-1:0] slice_rest_o,
  output logic [Waiters-1:0] slice_members_o,

  output logic [ConflictCountWidth-1:0] conflict_count_o  // one cycle late
);

  typedef logic [EntryIdWidth-1:0] entry_id_t;
  typedef logic [WaiterIdWidth-1:0] waiter_id_t;

  localparam int unsigned LookupLatency = 5;

  // Retries of a cycle's parity go oldest first, and a new miss is younger
  // than every retry. The retry of the next cycle is picked one cycle ahead
  // and registered with its key and slice, so the slices see only flops and
  // the new miss. The squash arrives too late for the pick, so only whether
  // it left the picked entry a waiter is registered. When it did not, the
  // entry is free and no lookup of the core presents in that cycle. An entry
  // waiting to retry always has a waiter, because it is freed in the cycle
  // its last waiter goes.
  logic               retry_found_d;
  entry_id_t          retry_index_d;
  logic [Entries-1:0] retry_pick_d;
  logic               retry_alive_d;
  logic               retry_found_q;
  logic               retry_alive_q;
  logic [Entries-1:0] retry_pick_q;
  entry_id_t          retry_index_q;
  vpn_t               retry_vpn_q;
  tlb_ctx_t           retry_ctx_q;
  slice_id_t          retry_slice_q;
  logic               retry_present;
  vpn_t               retry_vpn_d;
  tlb_ctx_t           retry_ctx_d;
  slice_id_t          retry_slice_d;

  // An entry allocated this cycle is not due next cycle, so the age order of
  // the held entries is enough. The epoch checks of the slice answer and the
  // walk result come last, so the pick is made for each outcome of the two
  // and the checks choose one. The key and slice go through one-hot selects.
  logic               slice_stale;
  logic [Entries-1:0] retry_pick_by[4];

  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      logic [Entries-1:0] cand;
      cand = retry_next_i | (k[0] ? retry_slice_stale_i : '0) | (k[1] ? retry_walk_stale_i : '0);
      for (int unsigned e = 0; e < Entries; e++) begin
        retry_pick_by[k][e] = cand[e] && !(|(cand & older_than_i[e]));
      end
    end
  end

  assign retry_pick_d = retry_pick_by[{walk_stale_i, slice_stale}];

  always_comb begin
    retry_vpn_d   = '0;
    retry_ctx_d   = '0;
    retry_slice_d = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      retry_vpn_d     = retry_vpn_d | (retry_pick_d[e] ? vpn_i[e] : '0);
      retry_ctx_d     = retry_ctx_d | (retry_pick_d[e] ? ctx_i[e] : '0);
      retry_slice_d   = retry_slice_d | (retry_pick_d[e] ? slice_id_i[e] : '0);
    end
  end

  gdt_onehot_index #(
    .Width     (Entries),
    .IndexWidth(EntryIdWidth)
  ) u_retry_index (
    .onehot_i(retry_pick_d),
    .index_o (retry_index_d)
  );

  // An entry that goes back to its lookup takes no waiter and answers none
  // in that cycle, so its live waiters now are the ones it keeps, and the
  // squash, which reaches them late, meets the one-hot pick in an AND-OR.
  assign retry_found_d = |retry_pick_d;
  assign retry_alive_d = |(retry_pick_d & any_live_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_found_q <= 1'b0;
      retry_alive_q <= 1'b0;
      retry_pick_q  <= '0;
    end else begin
      retry_found_q <= retry_found_d;
      retry_alive_q <= retry_alive_d;
      retry_pick_q  <= retry_pick_d;
    end
  end

  always_ff @(posedge clk_i) begin
    retry_index_q <= retry_index_d;
    retry_vpn_q   <= retry_vpn_d;
    retry_ctx_q   <= retry_ctx_d;
    retry_slice_q <= retry_slice_d;
  end

  // Lookups present in allocation order. A retry waits while an older entry
  // of the other parity is still waiting, and a new miss while any entry
  // waits. Otherwise a younger lookup can take every window of a sweeping
  // slice and hold an older one past its bound.
  logic [Entries-1:0] behind;
  logic               retry_behind;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      behind[e] = retry_pick_q[e] && (|(lookup_i & older_than_i[e]));
    end
  end

  assign retry_behind  = |behind;
  assign retry_present = retry_found_q && retry_alive_q && !retry_behind;
  assign present_new_o = new_alloc_i && !retry_found_q && !(|lookup_i);
  assign admit_index_o = retry_found_q ? retry_index_q : new_index_i;
  assign admit_pick_o  = retry_found_q ? retry_pick_q : new_pick_i;

  assign slc_req_valid_o = retry_present || present_new_o;
  assign slc_req_o.slice = retry_found_q ? retry_slice_q : new_slice_i;
  assign slc_req_o.core  = core_id_t'(CoreId);
  assign slc_req_o.miss  = miss_id_t'(admit_index_o);
  assign slc_req_o.vpn   = retry_found_q ? retry_vpn_q : new_vpn_i;
  assign slc_req_o.ctx   = retry_found_q ? retry_ctx_q : new_ctx_i;
  assign admit_o         = slc_req_valid_o && slc_req_ready_i;

  // Every candidate beyond the admitted one lost its presentation cycle. A
  // slice answer that a covering scope overtook sends its lookup back to be
  // presented again, which costs it three presentation cycles.
  logic slice_repeat;

  // The slice's ready comes back late, so the count of candidates and the
  // admission are registered apart and the count leaves one cycle later.
  logic [ConflictCountWidth-1:0] refused_all;
  logic [ConflictCountWidth-1:0] refused_all_q;
  logic                          admit_q;

  always_comb begin
    refused_all = ConflictCountWidth'(new_alloc_i) + (slice_repeat ? ConflictCountWidth'(3) : '0);
    for (int unsigned e = 0; e < Entries; e++) begin
      refused_all = refused_all + ConflictCountWidth'(lookup_i[e] && due_i[e]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_all_q <= '0;
      admit_q       <= 1'b0;
    end else begin
      refused_all_q <= refused_all;
      admit_q       <= admit_o;
    end
  end

  assign conflict_count_o = refused_all_q - ConflictCountWidth'(admit_q);

  // Answer entry
  // The slice answers exactly five cycles after the admission, so the entry
  // of each answer is known from the admissions and its waiters are judged
  // from held state. The answer's own fields only meet the result in the
  // last gates. The entry number in the answer is checked against it.
  logic [Entries-1:0] expect_q[LookupLatency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < LookupLatency; i++) expect_q[i] <= '0;
    end else begin
      expect_q[0] <= admit_o ? admit_pick_o : '0;
      for (int unsigned i = 1; i < LookupLatency; i++) expect_q[i] <= expect_q[i-1];
    end
  end

  logic [Entries-1:0] answer_entry;

  assign answer_entry   = expect_q[LookupLatency-1];
  assign answer_entry_o = answer_entry;
  assign answer_here_o  = slc_rsp_valid_i ? answer_entry : '0;

  // Waiters of the answer entry. A squash covers every waiter younger than
  // its index, so when the oldest of a set of waiters is squashed, all of
  // them are.
  logic [Waiters-1:0] members;
  logic [Waiters-1:0] live;
  logic [Waiters-1:0] oldest;
  logic               oldest_found;
  waiter_id_t         oldest_index;
  logic               primary_found;

  always_comb begin
    for (int unsigned w = 0; w < Waiters; w++) begin
      logic [Entries-1:0] held_by;
      for (int unsigned e = 0; e < Entries; e++) held_by[e] = member_i[e][w];
      members[w] = |(held_by & answer_entry);
    end
  end

  assign live = members & ~squash_i;

  gdt_miss_oldest #(
    .Width     (Waiters),
    .IndexWidth(WaiterIdWidth)
  ) u_oldest (
    .rst_ni  (rst_ni),
    .mask_i  (members),
    .older_i (older_i),
    .found_o (oldest_found),
    .oldest_o(oldest),
    .index_o (oldest_index)
  );

  assign primary_found    = oldest_found && !(|(oldest & squash_i));
  assign slice_any_live_o = |live;
  assign slice_rest_o     = live & ~oldest;
  assign slice_rest_any_o = |(live & ~oldest);
  assign slice_waiter_o   = oldest;
  assign slice_members_o  = members;

  // What the live waiters need of a translation: A always, D for a write,
  // and for a guest entry the G-stage bit of each access class (a read
  // under MXR takes R or X).
  logic need_a;
  logic need_d;
  logic need_gx;
  logic need_gw;
  logic need_gr;
  logic need_grx;

  always_comb begin
    logic [Waiters-1:0] write;
    logic [Waiters-1:0] exec;
    logic [Waiters-1:0] read;
    for (int unsigned w = 0; w < Waiters; w++) begin
      write[w] = is_write(access_i[w]);
      exec[w]  = is_fetch(access_i[w]) || (access_i[w] == AccHlvx);
      read[w]  = !write[w] && !exec[w];
    end
    need_a   = |live;
    need_d   = |(live & write);
    need_gx  = |(live & exec);
    need_gw  = need_d;
    need_gr  = |(live & read & ~gmxr_i);
    need_grx = |(live & read & gmxr_i);
  end

  // Core epoch of the admission cycle, scope included. The slice's fixed
  // latency lines the last stage up with the answer.
  localparam int unsigned EpochDelay = 4;

  epoch_t admit_epoch_q[EpochDelay];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < EpochDelay; i++) admit_epoch_q[i] <= '0;
    end else begin
      admit_epoch_q[0] <= epoch_i;
      for (int unsigned i = 1; i < EpochDelay; i++) admit_epoch_q[i] <= admit_epoch_q[i-1];
    end
  end

  // drop cases
  logic drop_held;
  logic gperm_fit;
  logic entry_fits;
  gperm_t rsp_gperm;

  assign drop_held = (|(answer_entry & covered_i)) ||
                     (inv_apply_i && (|(answer_entry & key_scope_i)));
  assign rsp_gperm = slc_rsp_i.entry.gperm;
  assign gperm_fit = (!need_gx || rsp_gperm.x) && (!need_gw || rsp_gperm.w) &&
                     (!need_gr || rsp_gperm.r) && (!need_grx || rsp_gperm.r || rsp_gperm.x);

  // The answer must be usable by every live waiter of its entry. A guest
  // translation that the G-stage refuses for one of them goes to walk, so
  // that waiter gets its guest-page fault with the guest physical address.
  assign entry_fits     = (!need_a || slc_rsp_i.entry.perm.a) &&
                          (!need_d || slc_rsp_i.entry.perm.d) &&
                          (!slc_rsp_i.entry.virt || gperm_fit);
  assign slice_stale       = slc_rsp_valid_i &&
                             epoch_stale(slc_rsp_i.epoch, admit_epoch_q[EpochDelay-1]);
  assign slice_drop_held_o = drop_held;
  assign slice_drop_o      = slice_stale || drop_held;
  assign slice_usable_o = slc_rsp_i.hit && entry_fits;
  assign slice_answer_o = slc_rsp_valid_i && !slice_drop_o && slice_usable_o && primary_found;
  assign slice_repeat   = slc_rsp_valid_i && slice_drop_o && slice_any_live_o;

  // the slice position of a hit goes to the shadow insert
  logic unused_bits;
  assign unused_bits = ^{slc_rsp_i.core, slc_rsp_i.miss, slc_rsp_i.set, slc_rsp_i.way, oldest_index};

`ifndef SYNTHESIS
  // admitted lookups, to check the slice answer's cycle
  logic [LookupLatency-1:0] pipe_valid_q;
  entry_id_t                pipe_entry_q [LookupLatency];
  logic [Entries-1:0]       has_waiter;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[LookupLatency-2:0], admit_o};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_entry_q[0] <= admit_index_o;
    for (int unsigned i = 1; i < LookupLatency; i++) begin
      pipe_entry_q[i] <= pipe_entry_q[i-1];
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) has_waiter[e] = |member_i[e];
  end

  // the retry pick from this cycle's entry states, which the register must match
  logic [Entries-1:0] retry_cand;
  logic               retry_found;
  entry_id_t          retry_index;

  always_comb begin
    retry_found = 1'b0;
    retry_index = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      retry_cand[e] = lookup_i[e] && due_i[e];
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      if (retry_cand[e] && !(|(retry_cand & older_than_i[e]))) begin
        retry_found = 1'b1;
        retry_index = entry_id_t'(e);
      end
    end
  end

  // The slice answer as judged from the entry number it carries, with a
  // usable check per waiter.
  entry_id_t          ref_index;
  logic [Waiters-1:0] ref_usable;
  logic               ref_drop;
  logic               ref_usable_all;
  logic               ref_oldest_found;
  waiter_id_t         ref_oldest;
  logic               ref_answer;
  logic [Waiters-1:0] ref_oldest_pick;

  assign ref_index = entry_id_t'(slc_rsp_i.miss);

  always_comb begin
    for (int unsigned w = 0; w < Waiters; w++) begin
      ref_usable[w] = entry_usable(slc_rsp_i.entry, access_i[w], gmxr_i[w]);
    end
  end

  gdt_miss_oldest #(
    .Width     (Waiters),
    .IndexWidth(WaiterIdWidth)
  ) u_ref_oldest (
    .rst_ni  (rst_ni),
    .mask_i  (member_i[ref_index]),
    .older_i (older_i),
    .found_o (ref_oldest_found),
    .oldest_o(ref_oldest_pick),
    .index_o (ref_oldest)
  );

  assign ref_drop       = epoch_stale(slc_rsp_i.epoch, admit_epoch_q[EpochDelay-1]) ||
                          covered_i[ref_index] || (inv_apply_i && key_scope_i[ref_index]);
  assign ref_usable_all = slc_rsp_i.hit && ((live_of_i[ref_index] & ~ref_usable) == '0);
  assign ref_answer     = slc_rsp_valid_i && !ref_drop && ref_usable_all && ref_oldest_found &&
                          !squash_i[ref_oldest];

  a_retry_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retry_present |-> retry_found && retry_index_q == retry_index);
  a_retry_none :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !retry_found_q |-> !retry_found);
  a_retry_squashed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retry_found_q && !retry_alive_q |-> !lookup_i[retry_index_q]);
  a_retry_pick_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(retry_pick_d));
  a_retry_pick_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retry_found_q |-> retry_pick_q == (Entries'(1) << retry_index_q));
  a_retry_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retry_found_q |-> retry_vpn_q == vpn_i[retry_index_q] && retry_ctx_q == ctx_i[retry_index_q] &&
                      retry_slice_q == slice_hash(
    vpn_i[retry_index_q], Slices
  ));
  a_retry_alive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retry_found_d |-> retry_alive_d == (|live_next_i[retry_index_d]));
  a_new_slice :
  assert property (@(posedge clk_i) disable iff (!rst_ni) new_alloc_i |-> new_slice_i == slice_hash(
    new_vpn_i, Slices
  ) && new_pick_i == (Entries'(1) << new_index_i));

  a_slice_answer_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slc_rsp_valid_i == pipe_valid_q[LookupLatency-1]);
  a_slice_answer_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slc_rsp_valid_i |-> slc_rsp_i.miss == miss_id_t'(pipe_entry_q[LookupLatency-1]) &&
                        slc_rsp_i.core == core_id_t'(CoreId) &&
                        slice_i[ref_index]);
  a_slice_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slc_rsp_valid_i |-> answer_entry == (Entries'(1) << ref_index));
  a_slice_answer_ref :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slc_rsp_valid_i |-> slice_answer_o == ref_answer && slice_drop_o == ref_drop &&
                        slice_any_live_o == (|live_of_i[ref_index]) &&
                        (!slice_any_live_o || slice_usable_o == ref_usable_all) &&
                        (!oldest_found || (oldest_index == ref_oldest &&
                                           oldest == ref_oldest_pick)));
  a_lookup_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slc_req_valid_o && retry_present |-> lookup_i[retry_index_q] && due_i[retry_index_q]);
  a_retry_has_waiter :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (retry_cand & ~has_waiter) == '0);
  a_slice_pick_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slc_rsp_valid_i |-> primary_found == slice_any_live_o);
  a_one_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slc_req_valid_o |-> !(present_new_o && retry_present));
  a_conflict_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    conflict_count_o <= ConflictCountWidth'(Entries + 4));
  a_admit_has_candidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) admit_o |-> new_alloc_i || (|retry_cand));
  a_slice_answer_usable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slice_answer_o |-> entry_usable(
    slc_rsp_i.entry, access_i[oldest_index], gmxr_i[oldest_index]
  ));
`endif

endmodule
