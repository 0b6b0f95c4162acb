// Waiter table of the miss handler. Each slot holds one request that waits
// on a miss entry, with what its answer needs (the A/D verdict of the last
// update outcome of its entry included), and an age matrix that orders the
// live waiters. A squash frees the slots it covers in the cycle
// it is presented, so every output below already reflects it. Which slots
// it covers comes in registered (covered_i), found one cycle earlier from
// the port squash, the slot indices (rob_o) and the slot being written
// (write_o), because the age arithmetic is too slow on these paths.
module gdt_miss_waiters
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter  int unsigned Entries          = 8,
  parameter  int unsigned Waiters          = 16,
  localparam int unsigned EntryIdWidth     = (Entries > 1) ? $clog2(Entries) : 1,
  localparam int unsigned WaiterIdWidth    = (Waiters > 1) ? $clog2(Waiters) : 1,
  localparam int unsigned WaiterCountWidth = $clog2(Waiters + 1)
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input rob_idx_t               retire_ptr_i,
  input logic                   squash_valid_i,
  input rob_idx_t               squash_idx_i,
  input logic     [Waiters-1:0] covered_i,

  // new waiter
  input logic                         new_valid_i,
  input logic      [EntryIdWidth-1:0] new_entry_i,
  input core_req_t                    new_req_i,
  input logic                         new_sum_i,
  input logic                         new_mxr_i,
  input logic                         new_gmxr_i,

  // Answered waiter. An L2 hit answered this cycle (answer_slice_i, late)
  // takes its waiter, otherwise the held answer's waiter goes (answer_held_i,
  // empty when no held answer can be taken). Both masks are one-hot or empty.
  input logic               answer_slice_i,
  input logic [Waiters-1:0] slice_waiter_i,
  input logic [Waiters-1:0] answer_held_i,

  // pending changes of the entry table: set by an L2 hit answered this
  // cycle, set by a walk result, and cleared by a scope
  input logic [Waiters-1:0] pending_slice_i,
  input logic [Waiters-1:0] pending_walk_i,
  input logic [Waiters-1:0] pending_clear_i,

  // A/D verdicts of an update outcome, kept by the waiters of its targets
  input logic        [Waiters-1:0] verdict_set_i,
  input ad_verdict_e               verdict_i    [Waiters],

  // table
  output logic [Waiters-1:0] pending_o,
  output logic [Waiters-1:0] write_o,
  output logic [EntryIdWidth-1:0] entry_o[Waiters],
  output rob_idx_t [Waiters-1:0] rob_o,
  output access_e access_o[Waiters],
  output priv_e priv_o[Waiters],
  output logic [Waiters-1:0] sum_o,
  output logic [Waiters-1:0] mxr_o,
  output logic [Waiters-1:0] gmxr_o,
  output logic [Waiters-1:0] spec_o,
  output ad_verdict_e verdict_o[Waiters],
  output logic [PageOffWidth-1:0] offset_o[Waiters],
  output logic [Waiters-1:0][Waiters-1:0] older_o,  // [i][j]: waiter i is older than waiter j

  // liveness
  output logic [Waiters-1:0] squash_o,
  output logic [Waiters-1:0] live_o,
  output logic [Waiters-1:0] member_o      [Entries],
  output logic [Waiters-1:0] live_of_o     [Entries],
  output logic [Waiters-1:0] live_next_of_o[Entries],  // for the checks of the entry table

  // free slots
  output logic [WaiterCountWidth-1:0] free_count_o,
  output logic                        free_found_o
);

  typedef logic [EntryIdWidth-1:0] entry_id_t;
  typedef logic [WaiterIdWidth-1:0] waiter_id_t;

  logic [Waiters-1:0]              valid_q;
  logic [Waiters-1:0]              pending_q;
  entry_id_t                       entry_q  [Waiters];
  logic [Entries-1:0]              entry_oh_q [Waiters];
  rob_idx_t [Waiters-1:0]          rob_q;
  access_e                         access_q [Waiters];
  priv_e                           priv_q   [Waiters];
  logic [Waiters-1:0]              sum_q;
  logic [Waiters-1:0]              mxr_q;
  logic [Waiters-1:0]              gmxr_q;
  logic [Waiters-1:0]              spec_q;
  ad_verdict_e                     verdict_q[Waiters];  // two bits per slot
  logic [PageOffWidth-1:0]         offset_q [Waiters];
  logic [Waiters-1:0][Waiters-1:0] older_q;

  waiter_id_t free_index;

  // liveness and membership
  logic [Waiters-1:0] answer_mask;
  logic [Waiters-1:0] new_mask;

  assign answer_mask = answer_slice_i ? slice_waiter_i : answer_held_i;

  always_comb begin
    new_mask = '0;
    if (new_valid_i) new_mask[free_index] = 1'b1;
  end

  always_comb begin
    for (int unsigned w = 0; w < Waiters; w++) begin
      squash_o[w] = covered_i[w];
      live_o[w]   = valid_q[w] && !squash_o[w];
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned w = 0; w < Waiters; w++) begin
        member_o[e][w] = valid_q[w] && entry_oh_q[w][e];
      end
      live_of_o[e] = member_o[e] & live_o;
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      live_next_of_o[e] = (live_of_o[e] & ~answer_mask) |
                          ((new_entry_i == entry_id_t'(e)) ? new_mask : '0);
    end
  end

  // free slots
  always_comb begin
    free_count_o = '0;
    free_found_o = 1'b0;
    free_index = '0;
    for (int unsigned w = 0; w < Waiters; w++) begin
      free_count_o = free_count_o + WaiterCountWidth'(!valid_q[w]);
    end
    for (int w = Waiters - 1; w >= 0; w--) begin
      if (!valid_q[w]) begin
        free_found_o = 1'b1;
        free_index = waiter_id_t'(w);
      end
    end
  end

  // valid and pending
  logic [Waiters-1:0] valid_d;
  logic [Waiters-1:0] pending_d;

  // The answer of an L2 hit and the walk's pending bits are known late, so
  // they come last. A scope never clears a bit that is set in the same cycle.
  logic [Waiters-1:0] valid_keep;
  logic [Waiters-1:0] pending_keep;

  assign valid_keep   = (valid_q & ~squash_o) | new_mask;
  assign pending_keep = pending_q & ~squash_o & ~new_mask & ~pending_clear_i;
  assign valid_d      = valid_keep & ~answer_mask;
  assign pending_d    = (pending_keep & ~answer_mask) | (answer_slice_i ? pending_slice_i : '0) |
                        pending_walk_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      pending_q <= '0;
    end else begin
      valid_q   <= valid_d;
      pending_q <= pending_d;
    end
  end

  // Live waiters lie within half the index range of each other, so the
  // sign of a difference orders the new waiter against each of them.
  always_ff @(posedge clk_i) begin
    if (new_valid_i) begin
      for (int unsigned w = 0; w < Waiters; w++) begin
        rob_idx_t diff;
        diff = rob_idx_t'(rob_q[w] - new_req_i.rob);
        older_q[w][free_index] <= diff[RobIdxWidth-1];
        older_q[free_index][w] <= !diff[RobIdxWidth-1];
      end
      entry_q[free_index]  <= new_entry_i;
      entry_oh_q[free_index] <= Entries'(1) << new_entry_i;
      rob_q[free_index]    <= new_req_i.rob;
      access_q[free_index] <= new_req_i.access;
      priv_q[free_index]   <= new_req_i.priv;
      sum_q[free_index]    <= new_sum_i;
      mxr_q[free_index]    <= new_mxr_i;
      gmxr_q[free_index]   <= new_gmxr_i;
      spec_q[free_index]   <= new_req_i.spec;
      offset_q[free_index] <= new_req_i.va[PageOffWidth-1:0];
    end
  end

  // A verdict is read only for a waiter that its entry answers from an update
  // outcome, which judged that waiter, so the slot needs no reset.
  always_ff @(posedge clk_i) begin
    for (int unsigned w = 0; w < Waiters; w++) begin
      if (verdict_set_i[w]) verdict_q[w] <= verdict_i[w];
    end
  end

  assign pending_o = pending_q;
  assign write_o   = new_mask;
  assign entry_o   = entry_q;
  assign rob_o     = rob_q;
  assign access_o  = access_q;
  assign priv_o    = priv_q;
  assign sum_o     = sum_q;
  assign mxr_o     = mxr_q;
  assign gmxr_o    = gmxr_q;
  assign spec_o    = spec_q;
  assign verdict_o = verdict_q;
  assign offset_o  = offset_q;
  assign older_o   = older_q;

  // the fence operands and the upper VA bits of the request are not kept
  logic unused_bits;
  assign unused_bits = ^{new_req_i};

`ifndef SYNTHESIS
  // A waiter is never retired, so a squash covers it when the squash index
  // names everything or lies behind it.
  function automatic logic squash_covers(rob_idx_t idx, rob_idx_t squash_idx, logic all);
    rob_idx_t distance;
    distance = rob_idx_t'(idx - squash_idx);
    return all || ((distance != '0) && !distance[RobIdxWidth-1]);
  endfunction

  logic               squash_all;
  logic [Waiters-1:0] covered_ref;
  logic [Waiters-1:0] squash_ref;

  assign squash_all = rob_idx_t'(squash_idx_i + 1'b1) == retire_ptr_i;

  logic [Waiters-1:0] onehot_ok;

  always_comb begin
    for (int unsigned w = 0; w < Waiters; w++) begin
      onehot_ok[w]   = entry_oh_q[w] == (Entries'(1) << entry_q[w]);
      covered_ref[w] = squash_valid_i && squash_covers(rob_q[w], squash_idx_i, squash_all);
      squash_ref[w]  = valid_q[w] && squash_valid_i &&
        rob_squashed(rob_q[w], squash_idx_i, retire_ptr_i);
    end
  end

  a_covered_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) covered_i === covered_ref);
  a_squash_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (squash_o & valid_q) == squash_ref);
  a_new_has_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) new_valid_i |-> free_found_o);
  logic [Waiters-1:0] pending_set;

  assign pending_set = (answer_slice_i ? pending_slice_i : '0) | pending_walk_i;

  a_answer_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
    slice_waiter_i
  ) && $onehot0(
    answer_held_i
  ));
  a_answer_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (answer_mask & ~(valid_q & ~squash_o)) == '0);
  a_answered_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> (valid_q & $past(
    answer_mask
  )) == '0);
  a_verdict_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (verdict_set_i & ~valid_q) == '0);
  a_pending_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pending_set & pending_clear_i) == '0);
  a_pending_slice_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pending_slice_i & slice_waiter_i) == '0);
  a_entry_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (valid_q & ~onehot_ok) == '0);

  for (genvar w = 0; w < Waiters; w++) begin : g_waiter_assert
    a_pending_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q[w] |-> valid_q[w]);
    a_waiter_not_retired :
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[w] |-> !rob_retired(
      rob_q[w], retire_ptr_i
    ));
  end
`endif

endmodule
