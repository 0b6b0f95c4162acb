// Shootdown engine at the root of the invalidation tree. Each core has one
// fence slot. When no group is in the tree, every waiting fence joins a new
// group, and one scope flit per fence goes down the root with its own epoch,
// the last one marked. Once every leaf has acknowledged the group, every
// fence in it is answered, and fences that arrived meanwhile form the next.
module gdt_shootdown_engine
  import gdt_pkg::*;
#(
  parameter gdt_cfg_t Cfg = ReleaseCfg
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       [Cfg.NumCores-1:0] fence_valid_i,
  output logic       [Cfg.NumCores-1:0] fence_ready_o,
  input  fence_req_t [Cfg.NumCores-1:0] fence_i,
  output logic       [Cfg.NumCores-1:0] fence_done_o,
  // root of the tree
  output logic       down_valid_o,
  input  logic       down_ready_i,
  output inv_flit_t  down_flit_o,
  input  logic       up_valid_i,
  output logic       up_ready_o,       // always high out of reset
  /* verilator lint_off UNUSEDSIGNAL */
  // Acks are counted by kind and leaf, and the rest of a flit is not needed.
  input  inv_flit_t  up_flit_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic       fence_event_o
);

  localparam int unsigned NumCores  = Cfg.NumCores;
  localparam int unsigned NumLeaves = Cfg.NumLeaves;
  localparam int unsigned CoreWidth = (NumCores > 1) ? $clog2(NumCores) : 1;

  logic                             active_q;
  logic   [NumCores-1:0]            busy_q;      // slot holds a fence
  scope_t [NumCores-1:0]            scope_q;
  logic   [NumCores-1:0]            member_q;    // fence belongs to the group in flight
  logic   [NumCores-1:0]            sent_q;      // its scope flit has gone down
  logic                             group_q;
  logic   [NumLeaves-1:0]           acked_q;
  epoch_t                           epoch_q;
  logic   [NumCores-1:0]            done_q;
  logic                             event_q;

  logic   [NumCores-1:0]            accept;
  logic   [NumCores-1:0]            waiting;
  logic                             launch;
  logic   [NumCores-1:0]            members;
  logic   [NumCores-1:0]            to_send;
  logic   [NumCores-1:0]            pick;
  logic   [CoreWidth-1:0]           pick_idx;
  logic                             down_fire;
  logic                             ack_in;
  logic   [NumLeaves-1:0]           ack_leaf;
  logic   [NumLeaves-1:0]           acked_next;
  logic                             finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else         active_q <= 1'b1;
  end

  // Fence slots
  assign fence_ready_o = {NumCores{active_q}} & ~busy_q;
  assign accept        = fence_valid_i & fence_ready_o;

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (accept[c]) scope_q[c] <= fence_i[c].scope;
    end
  end

  // Group launch
  // The launch cycle already offers the first flit. The group is frozen at
  // that edge, so a fence accepted in the same cycle waits for the next one.
  assign waiting = busy_q & ~member_q;
  assign launch  = !group_q && (waiting != '0);
  assign members = group_q ? member_q : waiting;
  assign to_send = members & ~sent_q;
  assign pick    = to_send & ~(to_send - 1'b1);

  always_comb begin
    pick_idx = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (pick[c]) pick_idx = CoreWidth'(c);
    end
  end

  // Scope flits
  always_comb begin
    down_flit_o       = '0;
    down_flit_o.kind  = FlitScope;
    down_flit_o.last  = (to_send & ~pick) == '0;
    down_flit_o.epoch = epoch_q + 1'b1;
    down_flit_o.scope = scope_q[pick_idx];
  end

  assign down_valid_o = to_send != '0;
  assign down_fire    = down_valid_o && down_ready_i;

  // Acknowledgments
  // Everything that comes up is taken at once, so nothing waits behind a
  // frame for the engine. Only acks are counted in this release.
  assign up_ready_o = active_q;
  assign ack_in     = up_valid_i && up_ready_o && (up_flit_i.kind == FlitAck) &&
                      (int'(up_flit_i.leaf) < NumLeaves);
  assign ack_leaf   = ack_in ? NumLeaves'(1) << up_flit_i.leaf : '0;
  assign acked_next = acked_q | ack_leaf;
  assign finish     = group_q && (acked_next == '1);

  // Group state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      member_q <= '0;
      sent_q   <= '0;
      group_q  <= 1'b0;
      acked_q  <= '0;
      epoch_q  <= '0;
      done_q   <= '0;
      event_q  <= 1'b0;
    end else begin
      done_q  <= finish ? member_q : '0;
      event_q <= down_fire;
      if (down_fire) epoch_q <= epoch_q + 1'b1;

      if (finish) begin
        busy_q   <= (busy_q & ~member_q) | accept;
        member_q <= '0;
        sent_q   <= '0;
        group_q  <= 1'b0;
        acked_q  <= '0;
      end else begin
        busy_q  <= busy_q | accept;
        acked_q <= acked_next;
        if (launch) begin
          group_q  <= 1'b1;
          member_q <= waiting;
        end
        if (down_fire) sent_q <= sent_q | pick;
      end
    end
  end

  // The event pulse is registered because the ready chain of the tree
  // already fills most of the cycle that down_fire is computed in.
  assign fence_done_o  = done_q;
  assign fence_event_o = event_q;

`ifndef SYNTHESIS
  a_sink_always : assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q |-> up_ready_o);
  a_ack_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (acked_q & ack_leaf) == '0);
  a_ack_after_last : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_in |-> group_q && (to_send == '0));
  a_ack_leaf_valid : assert property (@(posedge clk_i) disable iff (!rst_ni)
    up_valid_i && up_flit_i.kind == FlitAck |-> int'(up_flit_i.leaf) < NumLeaves);
  a_no_scope_up : assert property (@(posedge clk_i) disable iff (!rst_ni)
    up_valid_i |-> up_flit_i.kind != FlitScope);
  a_members_busy : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (member_q & ~busy_q) == '0 && (sent_q & ~member_q) == '0);
  a_group_nonempty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_q |-> member_q != '0);
  a_done_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (done_q & busy_q) == '0);
  a_down_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    down_valid_o && !down_ready_i |=> down_valid_o && $stable(down_flit_o));
  for (genvar c = 0; c < NumCores; c++) begin : g_fence_check
    a_fence_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
      fence_valid_i[c] && !fence_ready_o[c] |=> fence_valid_i[c] && $stable(fence_i[c]));
  end
  a_reset_quiet : assert property (@(posedge clk_i)
    !rst_ni |-> fence_ready_o == '0 && !down_valid_o && !up_ready_o && fence_done_o == '0);
`endif

endmodule
