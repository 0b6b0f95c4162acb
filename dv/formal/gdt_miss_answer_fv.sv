// Refill lane harness: gdt_miss_answer with waiters, fence answers and scopes
// from free inputs under the miss handler's rules, and one waiter slot
// followed from the cycle its result is held until it is answered.
module gdt_miss_answer_fv
  import gdt_pkg::*;
#(
  parameter int unsigned Entries    = FormalCfg.MissEntries,
  parameter int unsigned Waiters    = FormalCfg.WaiterSlots,
  parameter int unsigned FenceQueue = 4,   // fence queue entries per core
  localparam int unsigned WaiterIdWidth = (Waiters > 1) ? $clog2(Waiters) : 1,
  localparam int unsigned EntryIdWidth  = (Entries > 1) ? $clog2(Entries) : 1
) (
  input  logic                     clk_i,
  input  logic                     accept_lookup_i,   // core port takes a lookup
  input  logic                     accept_fence_i,    // core port takes a fence
  input  logic                     new_valid_i,       // a lookup of T-2 gets a waiter
  input  logic [WaiterIdWidth-1:0] new_index_i,
  input  logic                     new_oldest_i,      // the new waiter is older than every other
  input  logic [Waiters-1:0]       result_i,          // walk results held for these waiters
  input  logic                     slice_answer_i,
  input  logic [WaiterIdWidth-1:0] slice_waiter_i,
  input  logic                     fence_ack_valid_i,
  input  logic                     squash_valid_i,
  input  logic [WaiterIdWidth-1:0] squash_from_i,     // this waiter and every younger one
  input  logic                     inv_apply_i,
  input  logic [WaiterIdWidth-1:0] track_i            // symbolic slot, constant after reset
);

  localparam int unsigned CountWidth = 6;

  typedef logic [WaiterIdWidth-1:0] waiter_id_t;
  typedef logic [CountWidth-1:0]    count_t;

  `include "gdt_fv_reset.svh"

  // Waiter slots
  // Slot w is valid from the cycle after its lookup's T+2 until it is
  // answered or squashed. Ages form a total order, so a squash covers one
  // waiter and every younger one, as the ROB order of the waiters does.
  logic [Waiters-1:0]              valid_q;
  logic [Waiters-1:0]              pending_q;
  logic [Waiters-1:0][Waiters-1:0] older_q;
  logic [Waiters-1:0]              squash;
  logic [Waiters-1:0]              live;

  always_comb begin
    for (int w = 0; w < Waiters; w++) begin
      squash[w] = squash_valid_i && valid_q[w] &&
                  ((waiter_id_t'(w) == squash_from_i) || older_q[squash_from_i][w]);
      live[w]   = valid_q[w] && !squash[w];
    end
  end

  logic               hold;
  logic [Waiters-1:0] slice_pick;
  logic [Waiters-1:0] held_waiter;
  logic               answer_valid;
  waiter_id_t answer_index;
  logic       fence_ack_taken;
  logic       refill_valid;
  core_rsp_t  refill;

  logic [EntryIdWidth-1:0] entry_id [Waiters];
  rob_idx_t [Waiters-1:0] rob;
  access_e               access   [Waiters];
  priv_e                 priv     [Waiters];
  logic [PageOffWidth-1:0] offset [Waiters];
  vpn_t                  vpn      [Entries];
  tlb_entry_t            trans    [Entries];
  cause_e                cause    [Entries];
  pa_t                   gpa      [Entries];
  ad_verdict_e           verdict  [Waiters];

  // The lane picks by slot and age only, so every waiter reads entry 0,
  // which holds an answer
  always_comb begin
    for (int w = 0; w < Waiters; w++) begin
      entry_id[w] = '0;
      rob[w]      = rob_idx_t'(w);
      access[w]   = AccLoad;
      priv[w]     = PrivS;
      offset[w]   = '0;
      verdict[w]  = AdNeeded;
    end
    for (int e = 0; e < Entries; e++) begin
      vpn[e]     = '0;
      trans[e]   = '0;
      cause[e]   = CauseNone;
      gpa[e]     = '0;
    end
  end

  assign slice_pick = Waiters'(1) << slice_waiter_i;

  gdt_miss_answer #(
    .Entries(Entries),
    .Waiters(Waiters)
  ) u_dut (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .retire_ptr_i     ('0),
    .squash_valid_i   (1'b0),
    .squash_idx_i     ('0),
    .inv_apply_i      (inv_apply_i),
    .pending_i        (pending_q),
    .live_i           (live),
    .squash_i         (squash),
    .older_i          (older_q),
    .entry_i          (entry_id),
    .rob_i            (rob),
    .access_i         (access),
    .priv_i           (priv),
    .sum_i            ('0),
    .mxr_i            ('0),
    .gmxr_i           ('0),
    .offset_i         (offset),
    .verdict_i        (verdict),
    .answer_i         ('1),
    .vpn_i            (vpn),
    .trans_i          (trans),
    .fault_i          ('0),
    .cause_i          (cause),
    .gpa_i            (gpa),
    .implicit_i       ('0),
    .update_i         ('0),
    .slice_answer_i   (slice_answer_i),
    .slice_index_i    ('0),
    .slice_waiter_i   (slice_pick),
    .slice_entry_i    ('0),
    .fence_ack_valid_i(fence_ack_valid_i),
    .fence_ack_rob_i  ('0),
    .fence_ack_taken_o(fence_ack_taken),
    .held_waiter_o    (held_waiter),
    .answer_valid_o   (answer_valid),
    .answer_index_o   (answer_index),
    .hold_o           (hold),
    .refill_valid_o   (refill_valid),
    .refill_o         (refill)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Lookups in T+1 and T+2, and fence answers owed
  logic [1:0] inflight_q;
  count_t     fences_owed_q;
  count_t     valid_count;

  always_comb begin
    valid_count = '0;
    for (int w = 0; w < Waiters; w++) valid_count = valid_count + count_t'(valid_q[w]);
  end

  logic [Waiters-1:0] answer_mask;
  logic [Waiters-1:0] slice_mask;
  logic [Waiters-1:0] new_mask;

  always_comb begin
    answer_mask = '0;
    slice_mask  = '0;
    new_mask    = '0;
    if (answer_valid)   answer_mask[answer_index] = 1'b1;
    if (slice_answer_i) slice_mask[slice_waiter_i] = 1'b1;
    if (new_valid_i)    new_mask[new_index_i] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q    <= '0;
      fences_owed_q <= '0;
      valid_q       <= '0;
      pending_q     <= '0;
      older_q       <= '0;
    end else begin
      inflight_q    <= {inflight_q[0], accept_lookup_i};
      fences_owed_q <= fences_owed_q + count_t'(accept_fence_i) - count_t'(fence_ack_taken);
      valid_q       <= (live & ~answer_mask) | new_mask;
      pending_q     <= ((pending_q | (result_i & valid_q)) & live & ~answer_mask);
      for (int w = 0; w < Waiters; w++) begin
        if (new_mask[w]) begin
          for (int x = 0; x < Waiters; x++) begin
            if (x != w) begin
              older_q[w][x] <= new_oldest_i;
              older_q[x][w] <= !new_oldest_i;
            end
          end
          older_q[w][w] <= 1'b0;
        end
      end
    end
  end

  // The port takes one request a cycle and none while the lane holds it. A
  // lookup needs a waiter slot for itself and each lookup still in flight.
  f_port_hold : assume property (@(posedge clk_i)
    !rst_ni || !(accept_lookup_i || accept_fence_i) || !hold);
  f_port_one : assume property (@(posedge clk_i)
    !rst_ni || !(accept_lookup_i && accept_fence_i));
  f_room : assume property (@(posedge clk_i)
    !rst_ni || !accept_lookup_i ||
    valid_count + count_t'(inflight_q[0]) + count_t'(inflight_q[1]) < count_t'(Waiters));

  // A squash covers a suffix of the age order, named by its oldest waiter
  f_squash_pivot : assume property (@(posedge clk_i)
    !rst_ni || !squash_valid_i || valid_q[squash_from_i]);

  // A waiter comes only from a lookup at T+2, into a free slot
  f_new_from_lookup : assume property (@(posedge clk_i)
    !rst_ni || !new_valid_i || (inflight_q[1] && !valid_q[new_index_i]));

  // An L2 hit answers a live waiter that holds no walk result
  f_slice_waiter : assume property (@(posedge clk_i)
    !rst_ni || !slice_answer_i || (live[slice_waiter_i] && !pending_q[slice_waiter_i]));

  // Fence answers only for fences taken, at most a queue's worth
  f_fence_owed : assume property (@(posedge clk_i)
    !rst_ni || !fence_ack_valid_i || fences_owed_q != '0);
  f_fence_queue : assume property (@(posedge clk_i)
    !rst_ni || !accept_fence_i || fences_owed_q < count_t'(FenceQueue));

  waiter_id_t track_q;

  always_ff @(posedge clk_i) track_q <= track_i;

  f_track_constant : assume property (@(posedge clk_i)
    !rst_ni || track_i == track_q);

  // ---------------------------------------------------------------------------
  // Followed waiter
  // ---------------------------------------------------------------------------
  logic   track_waits;
  logic   track_answered;
  count_t lost_q;
  count_t scopes_q;
  count_t acks_q;

  assign track_waits    = pending_q[track_q] && live[track_q];
  assign track_answered = answer_valid && answer_index == track_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q   <= '0;
      scopes_q <= '0;
      acks_q   <= '0;
    end else if (!track_waits || track_answered) begin
      lost_q   <= '0;
      scopes_q <= '0;
      acks_q   <= '0;
    end else begin
      if (lost_q != '1)                        lost_q   <= lost_q + 1'b1;
      if (inv_apply_i && scopes_q != '1)       scopes_q <= scopes_q + 1'b1;
      if (fence_ack_taken && acks_q != '1)     acks_q   <= acks_q + 1'b1;
    end
  end

  // A waiting answer loses at most one cycle to every other waiter, one to
  // every fence answer a full queue can owe, and one to every scope applied
  f_wait_bound : assert property (@(posedge clk_i)
    !rst_ni || !track_waits || int'(lost_q) <= int'(Waiters - 1 + FenceQueue) + int'(scopes_q));
  f_fence_acks : assert property (@(posedge clk_i)
    !rst_ni || acks_q <= count_t'(FenceQueue));

  // Induction helpers: the room and queue limits hold, ready is held from
  // the second cycle of a wait, and every lost cycle used up one of the
  // requests that were already taken when the wait began
  count_t owed_total;

  assign owed_total = valid_count - 1'b1 + count_t'(inflight_q[0]) + count_t'(inflight_q[1]) +
                      fences_owed_q;

  logic order_broken;

  always_comb begin
    order_broken = 1'b0;
    for (int x = 0; x < Waiters; x++) begin
      for (int y = 0; y < Waiters; y++) begin
        if (x != y && valid_q[x] && valid_q[y]) begin
          if (older_q[x][y] == older_q[y][x]) order_broken = 1'b1;
          for (int z = 0; z < Waiters; z++) begin
            if (z != x && z != y && valid_q[z] && older_q[x][y] && older_q[y][z] &&
                !older_q[x][z]) begin
              order_broken = 1'b1;
            end
          end
        end
      end
    end
  end

  f_order_kept : assert property (@(posedge clk_i)
    !rst_ni || !order_broken);
  f_pending_valid : assert property (@(posedge clk_i)
    !rst_ni || (pending_q & ~valid_q) == '0);
  f_room_kept : assert property (@(posedge clk_i)
    !rst_ni || valid_count + count_t'(inflight_q[0]) + count_t'(inflight_q[1]) <=
               count_t'(Waiters));
  f_queue_kept : assert property (@(posedge clk_i)
    !rst_ni || fences_owed_q <= count_t'(FenceQueue));
  f_hold_kept : assert property (@(posedge clk_i)
    !rst_ni || !track_waits || lost_q == '0 || hold);
  f_wait_budget : assert property (@(posedge clk_i)
    !rst_ni || !track_waits ||
    int'(lost_q) + int'(owed_total) <= int'(Waiters - 1 + FenceQueue) + int'(scopes_q));
  f_acks_budget : assert property (@(posedge clk_i)
    !rst_ni || !track_waits || int'(acks_q) + int'(fences_owed_q) <= int'(FenceQueue));
  f_scopes_lost : assert property (@(posedge clk_i)
    !rst_ni || scopes_q <= lost_q);

  // A lane with a live waiter always answers something or applies a scope
  f_lane_busy : assert property (@(posedge clk_i)
    !rst_ni || !track_waits || answer_valid || fence_ack_taken || inv_apply_i);

`ifndef FORMAL
  a_wait_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_waits |-> int'(lost_q) <= int'(Waiters - 1 + FenceQueue) + int'(scopes_q));
`endif

  // Tightness of the bound, for the proof only
`ifdef FORMAL
  c_wait_long : cover property (@(posedge clk_i)
    rst_ni && track_answered && lost_q == count_t'(Waiters - 1 + FenceQueue));
  c_fence_acks : cover property (@(posedge clk_i)
    rst_ni && track_answered && acks_q == count_t'(FenceQueue));
`endif

endmodule

`ifndef FORMAL
// Random driver for the refill lane harness. New waiters and walk results
// keep coming while one answer waits, the stream that the lane must not let
// hold an answer back.
module tb_miss_answer_fv
  import gdt_pkg::*;
#(
  parameter int unsigned Entries = FormalCfg.MissEntries,
  parameter int unsigned Waiters = FormalCfg.WaiterSlots
);

  localparam int unsigned SimCycles = 20000;

  logic                         clk;
  logic                         accept_lookup;
  logic                         accept_fence;
  logic                         new_valid;
  logic [$clog2(Waiters)-1:0]   new_index;
  logic                         new_oldest;
  logic [Waiters-1:0]           result;
  logic                         slice_answer;
  logic [$clog2(Waiters)-1:0]   slice_waiter;
  logic                         fence_ack_valid;
  logic                         squash_valid;
  logic [$clog2(Waiters)-1:0]   squash_from;
  logic                         inv_apply;
  logic [$clog2(Waiters)-1:0]   track;

  gdt_miss_answer_fv #(
    .Entries(Entries),
    .Waiters(Waiters)
  ) u_harness (
    .clk_i            (clk),
    .accept_lookup_i  (accept_lookup),
    .accept_fence_i   (accept_fence),
    .new_valid_i      (new_valid),
    .new_index_i      (new_index),
    .new_oldest_i     (new_oldest),
    .result_i         (result),
    .slice_answer_i   (slice_answer),
    .slice_waiter_i   (slice_waiter),
    .fence_ack_valid_i(fence_ack_valid),
    .squash_valid_i   (squash_valid),
    .squash_from_i    (squash_from),
    .inv_apply_i      (inv_apply),
    .track_i          (track)
  );

  `include "gdt_fv_driver.svh"

  int unsigned cycle;
  int unsigned waits;
  int unsigned longest;

  always @(negedge clk) begin
    int unsigned free_slots;

    // Requests whenever the port is open, lookups mostly
    free_slots = 0;
    for (int w = 0; w < Waiters; w++) free_slots += !u_harness.valid_q[w];
    accept_lookup = !u_harness.hold && chance(95) &&
                    free_slots > int'(u_harness.inflight_q[0]) + int'(u_harness.inflight_q[1]);
    accept_fence  = !u_harness.hold && !accept_lookup && chance(50) &&
                    int'(u_harness.fences_owed_q) < 4;

    // Every lookup that reaches T+2 gets a waiter. The followed slot, the
    // highest, is taken now and then, and the others in the lowest free
    // slot, so the followed waiter sits above the churn.
    new_valid  = 1'b0;
    new_index  = '0;
    new_oldest = chance(30);
    if (u_harness.inflight_q[1]) begin
      if (!u_harness.valid_q[track] && chance(10)) begin
        new_valid = 1'b1;
        new_index = track;
      end else begin
        for (int w = Waiters - 1; w >= 0; w--) begin
          if (!u_harness.valid_q[w] && (w != int'(track) || free_slots == 1)) begin
            new_valid = 1'b1;
            new_index = w[$clog2(Waiters)-1:0];
          end
        end
      end
    end

    // Walk results come soon, L2 hits for waiters without one, and none in
    // a squash cycle
    squash_from  = $urandom_range(Waiters - 1);
    squash_valid = chance(2) && u_harness.valid_q[squash_from];
    for (int w = 0; w < Waiters; w++) result[w] = chance(80);
    slice_answer = 1'b0;
    slice_waiter = '0;
    if (!squash_valid && chance(10)) begin
      for (int w = 0; w < Waiters; w++) begin
        if (u_harness.valid_q[w] && !u_harness.pending_q[w]) begin
          slice_answer = 1'b1;
          slice_waiter = w[$clog2(Waiters)-1:0];
        end
      end
    end
    fence_ack_valid = u_harness.fences_owed_q != '0 && chance(70);
    inv_apply       = chance(1);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (u_harness.rst_ni && u_harness.track_answered) begin
      waits <= waits + 1;
      if (int'(u_harness.lost_q) > longest) longest <= int'(u_harness.lost_q);
    end
  end

  initial begin
    cycle           = 0;
    waits           = 0;
    longest         = 0;
    track           = '1;
    accept_lookup   = 1'b0;
    accept_fence    = 1'b0;
    new_valid       = 1'b0;
    new_index       = '0;
    new_oldest      = 1'b0;
    result          = '0;
    slice_answer    = 1'b0;
    slice_waiter    = '0;
    fence_ack_valid = 1'b0;
    squash_valid    = 1'b0;
    squash_from     = '0;
    inv_apply       = 1'b0;
    wait (cycle == SimCycles);
    $display("followed slot answered %0d times, at most %0d cycles lost", waits, longest);
    if (waits < 100) $error("the followed slot was answered too rarely");
    $display("TEST PASSED");
    $finish;
  end

endmodule
`endif
