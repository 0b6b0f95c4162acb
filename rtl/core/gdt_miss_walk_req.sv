// Walk-request stage of the miss handler. The entry of the oldest live
// waiter among those that missed the slice goes first, so the head's walk is
// never queued behind younger ones. A parked entry competes only with its
// waiter at the retire pointer, which is then the oldest of all, and sends a
// commit walk for that waiter's access. The request register keeps its age
// current while the scheduler holds it back, and it withdraws a held request
// that no live waiter needs any more, freeing the entry in the same edge.
module gdt_miss_walk_req
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter  int unsigned Entries       = 8,
  parameter  int unsigned Waiters       = 16,
  parameter  int unsigned CoreId        = 0,
  localparam int unsigned EntryIdWidth  = (Entries > 1) ? $clog2(Entries) : 1,
  localparam int unsigned WaiterIdWidth = (Waiters > 1) ? $clog2(Waiters) : 1
) (
  input logic     clk_i,
  input logic     rst_ni,
  input ctrl_t    ctrl_i,
  input csr_t     csr_i,
  input rob_idx_t retire_ptr_i,
  input logic     head_squash_i, // this cycle's port squash covers the ROB head

  // entries that missed the slice, and their keys
  input logic     [Entries-1:0] ready_i,
  input logic     [Entries-1:0] park_i,
  input vpn_t                   vpn_i    [Entries],
  input tlb_ctx_t               ctx_i    [Entries],
  input logic     [Entries-1:0] needs_d_i,

  // waiters
  input logic [Waiters-1:0] member_i[Entries],
  input logic [Waiters-1:0] live_of_i[Entries],
  input logic [Waiters-1:0] live_next_of_i[Entries],  // for the checks only
  input logic [Entries-1:0] merge_i,  // a new waiter joins the entry
  input logic [Waiters-1:0] squash_i,
  input logic [EntryIdWidth-1:0] entry_i[Waiters],
  input rob_idx_t [Waiters-1:0] rob_i,
  input logic [Waiters-1:0] spec_i,
  input access_e access_i[Waiters],
  input priv_e priv_i[Waiters],
  input logic [Waiters-1:0] sum_i,
  input logic [Waiters-1:0] mxr_i,
  input logic [Waiters-1:0][Waiters-1:0] older_i,

  // entry taken into the request register this cycle
  output logic load_o,
  output logic [Entries-1:0] load_pick_o,  // one-hot of load_index_o
  output logic [EntryIdWidth-1:0] load_index_o,
  output logic load_commit_o,
  output logic [WaiterIdWidth-1:0] load_waiter_o,
  output logic withdraw_o,
  output logic [Entries-1:0] withdraw_pick_o,
  output logic [Entries-1:0] nonspec_o,  // oldest live waiter is at the head or not speculative

  output logic      walk_req_valid_o,
  input  logic      walk_req_ready_i,
  output walk_req_t walk_req_o
);

  typedef logic [EntryIdWidth-1:0] entry_id_t;
  typedef logic [WaiterIdWidth-1:0] waiter_id_t;

  // oldest waiter of a ready entry, or a parked waiter at the head
  logic [Waiters-1:0] at_head;
  logic [Waiters-1:0] ready_waiters;
  logic               oldest_found;
  logic [Waiters-1:0] oldest_pick;
  waiter_id_t         oldest_index;
  logic               pick_found;
  entry_id_t          pick_index;
  logic [Entries-1:0] pick;
  logic               pick_commit;

  always_comb begin
    ready_waiters = '0;
    for (int unsigned w = 0; w < Waiters; w++) begin
      at_head[w] = rob_i[w] == retire_ptr_i;
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      if (ready_i[e]) ready_waiters = ready_waiters | member_i[e];
      if (park_i[e]) ready_waiters = ready_waiters | (member_i[e] & at_head);
    end
  end

  gdt_miss_oldest #(
    .Width     (Waiters),
    .IndexWidth(WaiterIdWidth)
  ) u_oldest (
    .rst_ni  (rst_ni),
    .mask_i  (ready_waiters),
    .older_i (older_i),
    .found_o (oldest_found),
    .oldest_o(oldest_pick),
    .index_o (oldest_index)
  );

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) pick[e] = |(oldest_pick & member_i[e]);
  end

  // A squash that covers the oldest waiter covers every younger one too.
  logic      walk_req_valid_q;
  walk_req_t walk_req_q;

  assign pick_found   = oldest_found && !(|(oldest_pick & squash_i));
  assign pick_index   = entry_i[oldest_index];
  assign pick_commit  = |(pick & park_i);
  assign load_o        = pick_found && (!walk_req_valid_q || walk_req_ready_i);
  assign load_pick_o   = pick;
  assign load_index_o  = pick_index;
  assign load_commit_o = pick_commit;
  assign load_waiter_o = oldest_index;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      nonspec_o[e] = 1'b0;
      for (int unsigned w = 0; w < Waiters; w++) begin
        if (member_i[e][w] && (!spec_i[w] || at_head[w])) nonspec_o[e] = 1'b1;
      end
    end
  end

  // every waiter's age is ready before the search ends
  rob_idx_t [Waiters-1:0] age;

  always_comb begin
    for (int unsigned w = 0; w < Waiters; w++) begin
      age[w] = rob_age(rob_i[w], retire_ptr_i);
    end
  end

  // A commit request belongs to one waiter. When a squash takes that waiter
  // while the request is still held, we withdraw the request and free its
  // entry, because the scheduler would otherwise start the walk later with
  // the squashed waiter's access, for whatever waiter came next. A plain
  // request is withdrawn once its entry keeps no live waiter, counting one
  // that merges in this cycle, so no context or AXI read goes to squashed
  // work.
  entry_id_t          held_entry_q;
  logic [Entries-1:0] held_pick_q;
  waiter_id_t         held_waiter_q;
  logic               held_live;
  logic               withdraw;

  always_ff @(posedge clk_i) begin
    if (load_o) begin
      held_entry_q  <= pick_index;
      held_pick_q   <= pick;
      held_waiter_q <= oldest_index;
    end
  end

  // A held plain request's entry takes no answer, so only a merge can add
  // to its live waiters.
  logic [Entries-1:0] entry_live;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) entry_live[e] = |live_of_i[e];
  end

  assign held_live = walk_req_q.commit ?
                     member_i[held_entry_q][held_waiter_q] && !squash_i[held_waiter_q] :
                     |(held_pick_q & (entry_live | merge_i));

  // The waiters see the squash one cycle late, so a commit walk may be
  // loaded in the cycle in which the port squash takes the head. We hide it
  // from the scheduler in the next cycle and withdraw it then, when the
  // registered squash has reached its waiter. The port squash only sets a
  // flag, which keeps it off the enables of the request register.
  logic turn_squashed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_squashed_q <= 1'b0;
    end else begin
      turn_squashed_q <= load_o && pick_commit && head_squash_i;
    end
  end

  assign withdraw = walk_req_valid_q && (!walk_req_ready_i || turn_squashed_q) && !held_live;

  assign withdraw_o      = withdraw;
  assign withdraw_pick_o = held_pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_req_valid_q <= 1'b0;
    end else if (load_o) begin
      walk_req_valid_q <= 1'b1;
    end else if (walk_req_ready_i || withdraw) begin
      walk_req_valid_q <= 1'b0;
    end
  end

  // A held request can wait for a context for a long time, and the scheduler
  // grants contexts by age. Its age follows the retire pointer and takes on
  // the age of any older waiter queued behind it, because otherwise a stale
  // age would let other cores' requests pass the head's walk indefinitely.
  rob_idx_t  held_rob_q;
  rob_idx_t  held_age;
  rob_idx_t  queued_age;

  assign held_age   = rob_age(held_rob_q, retire_ptr_i);
  assign queued_age = pick_found ? age[oldest_index] : '1;

  always_ff @(posedge clk_i) begin
    if (load_o) begin
      held_rob_q <= rob_i[oldest_index];
    end
  end

  // The guest walk starts from vsatp (Bare means G-stage only) and hgatp,
  // and a host walk from satp.
  always_ff @(posedge clk_i) begin
    if (load_o) begin
      walk_req_q.core       <= core_id_t'(CoreId);
      walk_req_q.miss       <= miss_id_t'(pick_index);
      walk_req_q.vpn        <= vpn_i[pick_index];
      walk_req_q.ctx        <= ctx_i[pick_index];
      walk_req_q.shared_ids <= ctrl_i.shared_ids;
      walk_req_q.needs_d    <= needs_d_i[pick_index];
      walk_req_q.mode       <= ctx_i[pick_index].virt ? csr_i.vsatp_mode : csr_i.satp_mode;
      walk_req_q.root_ppn   <= ctx_i[pick_index].virt ? csr_i.vsatp_ppn : csr_i.satp_ppn;
      walk_req_q.g_mode     <= csr_i.hgatp_mode;
      walk_req_q.g_root_ppn <= csr_i.hgatp_ppn;
      walk_req_q.g_mxr      <= csr_i.mstatus_mxr;
      walk_req_q.age        <= age[oldest_index];
      walk_req_q.nonspec    <= nonspec_o[pick_index];
      walk_req_q.commit     <= pick_commit;
      walk_req_q.access     <= pick_commit ? access_i[oldest_index] : access_e'('0);
      walk_req_q.priv       <= pick_commit ? priv_i[oldest_index] : priv_e'('0);
      // the formatter reads a bare .sum on the left as an array method
      {walk_req_q.sum}      <= pick_commit && sum_i[oldest_index];
      walk_req_q.mxr        <= pick_commit && mxr_i[oldest_index];
    end else if (walk_req_valid_q) begin
      walk_req_q.age <= (queued_age < held_age) ? queued_age : held_age;
    end
  end

  assign walk_req_valid_o = walk_req_valid_q && !turn_squashed_q;
  assign walk_req_o       = walk_req_q;

  // only the modes, roots and MXR of the sideband and one control bit matter
  logic unused_bits;
  assign unused_bits = ^{ctrl_i, csr_i};

`ifndef SYNTHESIS
  // a held request may change only its age
  walk_req_t walk_req_fixed;

  always_comb begin
    walk_req_fixed     = walk_req_o;
    walk_req_fixed.age = '0;
  end

  a_walk_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_req_valid_o && !walk_req_ready_i && !withdraw |=>
      walk_req_valid_o && $stable(
    walk_req_fixed
  ));
  a_withdraw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    withdraw |-> walk_req_valid_q && (!walk_req_ready_i || turn_squashed_q) &&
                 live_next_of_i[held_entry_q] == '0);
  a_turn_squashed_withdrawn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) turn_squashed_q |-> withdraw);
  a_held_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_req_valid_q |-> held_pick_q == (Entries'(1) << held_entry_q));
  a_load_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_found |-> pick == (Entries'(1) << pick_index));
  a_held_live_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_req_valid_q && !walk_req_q.commit |-> held_live == (|live_next_of_i[held_entry_q]));
  a_withdrawn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) withdraw |=> !walk_req_valid_o);
  a_held_commit_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_req_valid_o && walk_req_o.commit |-> member_i[held_entry_q][held_waiter_q] &&
                                             rob_i[held_waiter_q] == retire_ptr_i);
  a_held_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_req_valid_o |-> walk_req_o.miss == miss_id_t'(held_entry_q));
  a_walk_req_age :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_req_valid_o && !walk_req_ready_i && pick_found |=>
    walk_req_o.age <= $past(
    queued_age
  ));
  a_walk_pick_candidate :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_found |-> (ready_i[pick_index] || park_i[pick_index]) && (|live_of_i[pick_index]));
  a_commit_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_o && pick_commit |-> rob_i[oldest_index] == retire_ptr_i &&
                              member_i[pick_index][oldest_index]);
  a_commit_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_o && pick_commit |=> walk_req_o.commit && walk_req_o.nonspec &&
                              walk_req_o.age == '0);
  a_plain_fields_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    walk_req_valid_o && !walk_req_o.commit |->
      walk_req_o.access == access_e'('0) && walk_req_o.priv == priv_e'('0) &&
      !walk_req_o.sum && !walk_req_o.mxr);
  a_ready_not_parked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ready_i & park_i) == '0);
`endif

endmodule
