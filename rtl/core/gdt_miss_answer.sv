// Answer selection of the miss handler. An L2 hit takes its fixed refill
// cycle, a fence acknowledgment takes the next free one, and a pending waiter
// of a held result takes any cycle left. While any answer waits, the core port
// is asked to withhold ready, so only requests already taken can overtake it.
module gdt_miss_answer
  import gdt_pkg::*;
#(
  parameter  type         rsp_t         = core_rsp_t,
  parameter  int unsigned Entries       = 8,
  parameter  int unsigned Waiters       = 16,
  localparam int unsigned EntryIdWidth  = (Entries > 1) ? $clog2(Entries) : 1,
  localparam int unsigned WaiterIdWidth = (Waiters > 1) ? $clog2(Waiters) : 1
) (
  input logic     clk_i,
  input logic     rst_ni,
  input rob_idx_t retire_ptr_i,
  input logic     squash_valid_i,
  input rob_idx_t squash_idx_i,
  input logic     inv_apply_i,

  // waiters
  input logic        [     Waiters-1:0]              pending_i,
  input logic        [     Waiters-1:0]              live_i,
  input logic        [     Waiters-1:0]              squash_i,
  input logic        [     Waiters-1:0][Waiters-1:0] older_i,
  input logic        [EntryIdWidth-1:0]              entry_i  [Waiters],
  input rob_idx_t    [     Waiters-1:0]              rob_i,
  input access_e                                     access_i [Waiters],
  input priv_e                                       priv_i   [Waiters],
  input logic        [     Waiters-1:0]              sum_i,
  input logic        [     Waiters-1:0]              mxr_i,
  input logic        [     Waiters-1:0]              gmxr_i,
  input logic        [PageOffWidth-1:0]              offset_i [Waiters],
  input ad_verdict_e                                 verdict_i[Waiters],

  // held results
  input logic       [Entries-1:0] answer_i,
  input vpn_t                     vpn_i     [Entries],
  input tlb_entry_t               trans_i   [Entries],
  input logic       [Entries-1:0] fault_i,
  input cause_e                   cause_i   [Entries],
  input pa_t                      gpa_i     [Entries],
  input logic       [Entries-1:0] implicit_i,
  input logic       [Entries-1:0] update_i,

  // L2 hit answered in this cycle, its entry and its waiter (one-hot)
  input logic                     slice_answer_i,
  input logic       [Entries-1:0] slice_index_i,
  input logic       [Waiters-1:0] slice_waiter_i,
  input tlb_entry_t               slice_entry_i,

  input  logic     fence_ack_valid_i,
  input  rob_idx_t fence_ack_rob_i,
  output logic     fence_ack_taken_o,

  // Waiter of the held answer taken in this cycle unless an L2 hit takes
  // the cycle (one-hot or empty), and the waiter answered in this cycle
  output logic [      Waiters-1:0] held_waiter_o,
  output logic                     answer_valid_o,
  output logic [WaiterIdWidth-1:0] answer_index_o,
  output logic                     hold_o,

  output logic refill_valid_o,
  output rsp_t refill_o
);

  typedef logic [EntryIdWidth-1:0] entry_id_t;
  typedef logic [WaiterIdWidth-1:0] waiter_id_t;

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
    logic            update;
    ad_verdict_e     verdict;
  } held_t;

  // pending waiters
  logic       first_found;
  waiter_id_t first_index;
  logic       oldest_found;
  waiter_id_t oldest_index;
  logic [Waiters-1:0] first_pick;
  logic [Waiters-1:0] oldest_pick;
  logic [Waiters-1:0] held_pick;
  logic       held_take;
  waiter_id_t slice_index;
  logic       use_oldest;
  logic       pick_found;
  waiter_id_t pick_index;
  logic       hold_q;
  logic       pending_take;
  logic [Waiters-1:0] pending_left;

  always_comb begin
    first_found = 1'b0;
    first_index = '0;
    for (int w = Waiters - 1; w >= 0; w--) begin
      if (pending_i[w]) begin
        first_found = 1'b1;
        first_index = waiter_id_t'(w);
      end
    end
    for (int unsigned w = 0; w < Waiters; w++) begin
      first_pick[w] = pending_i[w] && ((pending_i & ((Waiters'(1) << w) - 1'b1)) == '0);
    end
  end

  gdt_miss_oldest #(
    .Width     (Waiters),
    .IndexWidth(WaiterIdWidth)
  ) u_oldest (
    .rst_ni  (rst_ni),
    .mask_i  (pending_i),
    .older_i (older_i),
    .found_o (oldest_found),
    .oldest_o(oldest_pick),
    .index_o (oldest_index)
  );

  // The lowest pending slot answers first. When this cycle's squash covers
  // it, the oldest pending waiter stands in, which is live if any is.
  assign use_oldest = |(first_pick & squash_i);
  assign pick_found = oldest_found && !(|(oldest_pick & squash_i));
  assign pick_index = use_oldest ? oldest_index : first_index;
  assign held_pick  = use_oldest ? oldest_pick : first_pick;

  // A scope applied this cycle may cover the held results, so none is read.
  // An L2 hit answered in this cycle takes the lane from the held answer and
  // the fence acknowledgment, and it is known late, so it comes last.
  assign held_take         = pick_found && !fence_ack_valid_i && !inv_apply_i;
  assign pending_take      = held_take && !slice_answer_i;
  assign held_waiter_o     = held_take ? held_pick : '0;
  assign fence_ack_taken_o = fence_ack_valid_i && !slice_answer_i;
  assign answer_valid_o    = slice_answer_i || pending_take;
  assign answer_index_o    = slice_answer_i ? slice_index : pick_index;

  gdt_onehot_index #(
    .Width     (Waiters),
    .IndexWidth(WaiterIdWidth)
  ) u_slice_index (
    .onehot_i(slice_waiter_i),
    .index_o (slice_index)
  );

  // Ready stays low while a live waiter is still pending after this cycle.
  // Holding it only after a lost cycle let a new lookup in whenever another
  // waiter took the lane, so a stream of lookups could delay one answer
  // without limit.
  logic hold_d;

  assign pending_left = pending_i & live_i & ~held_waiter_o;
  assign hold_d       = slice_answer_i ? (|(pending_i & live_i)) || fence_ack_valid_i :
                                         (|pending_left);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= hold_d;
    end
  end

  assign hold_o = hold_q;

  // Both candidates are read before the squash picks one.
  held_t held_first;
  held_t held_oldest;
  held_t held;

  always_comb begin
    waiter_id_t waiter [2];
    held_t      pick   [2];
    waiter[0] = first_index;
    waiter[1] = oldest_index;
    for (int unsigned p = 0; p < 2; p++) begin
      entry_id_t entry;
      entry                              = entry_i[waiter[p]];
      pick[p].rob                        = rob_i[waiter[p]];
      pick[p].access                     = access_i[waiter[p]];
      pick[p].priv                       = priv_i[waiter[p]];
      pick[p].sum                        = sum_i[waiter[p]];
      pick[p].mxr                        = mxr_i[waiter[p]];
      pick[p].gmxr                       = gmxr_i[waiter[p]];
      pick[p].va                         = '0;
      pick[p].va[PageOffWidth-1:0]       = offset_i[waiter[p]];
      pick[p].va[PageOffWidth+:VpnWidth] = vpn_i[entry];
      pick[p].trans                      = trans_i[entry];
      pick[p].fault                      = fault_i[entry];
      pick[p].cause                      = cause_i[entry];
      pick[p].gpa                        = gpa_i[entry];
      pick[p].implicit                   = implicit_i[entry];
      pick[p].update                     = update_i[entry];
      pick[p].verdict                    = verdict_i[waiter[p]];
    end
    held_first  = pick[0];
    held_oldest = pick[1];
  end

  assign held = use_oldest ? held_oldest : held_first;

  // The L2 hit's waiter and entry are known from held state, so its fields
  // go through one-hot selects.
  logic [XLEN-1:0] slice_va;
  rob_idx_t        slice_rob;
  access_e         slice_access;
  priv_e           slice_priv;
  logic            slice_sum;
  logic            slice_mxr;
  logic            slice_gmxr;

  always_comb begin
    logic [PageOffWidth-1:0] offset;
    vpn_t                    vpn;
    offset       = '0;
    vpn          = '0;
    slice_rob    = '0;
    slice_access = access_e'('0);
    slice_priv   = priv_e'('0);
    slice_sum    = 1'b0;
    slice_mxr    = 1'b0;
    slice_gmxr   = 1'b0;
    for (int unsigned w = 0; w < Waiters; w++) begin
      offset       = offset | (slice_waiter_i[w] ? offset_i[w] : '0);
      slice_rob    = slice_rob | (slice_waiter_i[w] ? rob_i[w] : '0);
      slice_access = access_e'(slice_access | (slice_waiter_i[w] ? access_i[w] : access_e'('0)));
      slice_priv   = priv_e'(slice_priv | (slice_waiter_i[w] ? priv_i[w] : priv_e'('0)));
      slice_sum    = slice_sum | (slice_waiter_i[w] && sum_i[w]);
      slice_mxr    = slice_mxr | (slice_waiter_i[w] && mxr_i[w]);
      slice_gmxr   = slice_gmxr | (slice_waiter_i[w] && gmxr_i[w]);
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      vpn = vpn | (slice_index_i[e] ? vpn_i[e] : '0);
    end
    slice_va                         = '0;
    slice_va[PageOffWidth-1:0]       = offset;
    slice_va[PageOffWidth+:VpnWidth] = vpn;
  end

  gdt_miss_refill #(
    .rsp_t(rsp_t)
  ) u_refill (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .retire_ptr_i   (retire_ptr_i),
    .squash_valid_i (squash_valid_i),
    .squash_idx_i   (squash_idx_i),
    .load_i         (slice_answer_i || fence_ack_valid_i || held_take),
    .fence_ack_i    (fence_ack_valid_i),
    .fence_ack_rob_i(fence_ack_rob_i),
    .slice_i        (slice_answer_i),
    .slice_rob_i    (slice_rob),
    .slice_access_i (slice_access),
    .slice_priv_i   (slice_priv),
    .slice_sum_i    (slice_sum),
    .slice_mxr_i    (slice_mxr),
    .slice_gmxr_i   (slice_gmxr),
    .slice_va_i     (slice_va),
    .slice_trans_i  (slice_entry_i),
    .rob_i          (held.rob),
    .access_i       (held.access),
    .priv_i         (held.priv),
    .sum_i          (held.sum),
    .mxr_i          (held.mxr),
    .gmxr_i         (held.gmxr),
    .va_i           (held.va),
    .trans_i        (held.trans),
    .fault_i        (held.fault),
    .fault_kind_i   (held.cause),
    .gpa_i          (held.gpa),
    .implicit_i     (held.implicit),
    .update_i       (held.update),
    .verdict_i      (held.verdict),
    .refill_valid_o (refill_valid_o),
    .refill_o       (refill_o)
  );

  // a pending waiter is known to exist from the oldest pick
  logic unused_bits;
  assign unused_bits = ^{first_found};

`ifndef SYNTHESIS
  a_pending_in_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_take |-> answer_i[entry_i[pick_index]]);
  a_pending_pick_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_found == (|(pending_i & live_i)));
  a_answer_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pending_take |-> pending_i[pick_index] && !squash_i[pick_index]);
  a_slice_not_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slice_answer_i |-> $onehot(
    slice_waiter_i
  ) && (slice_waiter_i & pending_i) == '0);
  a_first_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_found |-> first_pick == (Waiters'(1) << first_index));
  a_hold_while_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_left != '0 |=> hold_o);
`endif

endmodule
