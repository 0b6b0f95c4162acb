// Shootdown engine at the root of the invalidation tree. It has one slot per
// core and one for a remote request, which the fabric port sends up the tree
// as a frame when it holds the credit. When no group is in the tree, every
// waiting fence joins a new group, and one scope flit per fence goes down the
// root with its own epoch, the last one marked. Once every leaf has
// acknowledged the group, its local fences are answered and a remote one is
// answered to the fabric port with a frame that also returns the credit.
module gdt_shootdown_engine
  import gdt_pkg::*;
#(
  parameter gdt_cfg_t Cfg = ReleaseCfg
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic       [Cfg.NumCores-1:0] fence_valid_i,
  output logic       [Cfg.NumCores-1:0] fence_ready_o,
  input  fence_req_t [Cfg.NumCores-1:0] fence_i,
  output logic       [Cfg.NumCores-1:0] fence_done_o,
  // fabric port: room for a group's broadcasts, and broadcasts of each core
  // that still wait for remote acknowledgments
  input  logic                          bcast_room_i,
  input  logic       [Cfg.NumCores-1:0] bcast_pending_i,
  // root of the tree
  output logic                          down_valid_o,
  input  logic                          down_ready_i,
  output inv_flit_t                     down_flit_o,
  input  logic                          up_valid_i,
  output logic                          up_ready_o,       // always high out of reset
  /* verilator lint_off UNUSEDSIGNAL */
  // Acks are counted by kind and leaf, and a frame only brings its scope.
  input  inv_flit_t                     up_flit_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                          fence_event_o
);

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned NumLeaves = Cfg.NumLeaves;
  localparam int unsigned NumSlots = NumCores + 1;
  localparam int unsigned RemoteSlot = NumCores;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned FabricLeaf = leaf_fabric(Cfg);

  function automatic logic is_barrier(access_e access);
    return access inside {AccSfenceWInval, AccSfenceInvalIr};
  endfunction

  logic                             active_q;
  logic   [NumSlots-1:0]            busy_q;      // slot holds a fence
  scope_t [NumSlots-1:0]            scope_q;
  logic   [NumCores-1:0]            barrier_q;   // W.INVAL or INVAL.IR, no scope
  logic   [NumSlots-1:0]            member_q;    // fence belongs to the group in flight
  logic   [NumSlots-1:0]            sent_q;      // its scope flit has gone down
  logic                             group_q;
  logic   [NumLeaves-1:0]           acked_q;
  epoch_t                           epoch_q;
  logic   [NumCores-1:0]            done_q;
  logic                             credit_back_q;   // remote answer frame owed
  logic                             event_q;

  logic   [NumCores-1:0]            accept;
  logic                             remote_in;
  logic   [NumSlots-1:0]            arrive;
  logic   [NumSlots-1:0]            scoped;
  logic   [NumSlots-1:0]            waiting;
  logic   [NumSlots-1:0]            eligible;
  logic                             launch;
  logic   [NumSlots-1:0]            members;
  logic   [NumSlots-1:0]            to_send;
  logic   [NumSlots-1:0]            pick;
  logic   [SlotWidth-1:0]           pick_idx;
  logic                             scope_offer;
  logic                             down_fire;
  logic                             scope_fire;
  logic                             frame_fire;
  logic                             ack_in;
  logic   [NumLeaves-1:0]           ack_leaf;
  logic   [NumLeaves-1:0]           acked_next;
  logic                             finish;
  logic   [NumCores-1:0]            barrier_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // Fence slots
  assign fence_ready_o = {NumCores{active_q}} & ~busy_q[NumCores-1:0];
  assign accept        = fence_valid_i & fence_ready_o;
  assign remote_in     = up_valid_i && up_ready_o && (up_flit_i.kind == FlitFrame);
  assign arrive        = {remote_in, accept};

  // A free slot loads whatever its core presents, so the late valid of a
  // core's fence stays off the enable of these registers
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (fence_ready_o[c]) begin
        scope_q[c]   <= fence_i[c].scope;
        barrier_q[c] <= is_barrier(fence_i[c].access);
      end
    end
    if (remote_in) scope_q[RemoteSlot] <= up_flit_i.scope;
  end

  // Barriers
  // SFENCE.W.INVAL and SFENCE.INVAL.IR send no scope. The fence slot sends
  // them only after every earlier fence of its core has completed here, so
  // they wait only for the remote acknowledgments of that core's broadcasts.
  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      barrier_done[c] = busy_q[c] && barrier_q[c] && !bcast_pending_i[c] && !done_q[c];
    end
  end

  // Group launch
  // The launch cycle already offers the first flit. The group is frozen at
  // that edge, so a fence accepted in the same cycle waits for the next one.
  // Local fences join only when the fabric port has room to broadcast them,
  // and a remote request never waits for that room, so two clusters that
  // broadcast at once keep applying each other's requests.
  always_comb begin
    scoped = busy_q;
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (barrier_q[c]) scoped[c] = 1'b0;
    end
  end

  assign waiting  = scoped & ~member_q;
  assign eligible = {waiting[RemoteSlot], waiting[NumCores-1:0] & {NumCores{bcast_room_i}}};
  assign launch   = !group_q && !credit_back_q && (eligible != '0);
  assign members  = group_q ? member_q : eligible;
  assign to_send  = (group_q || launch) ? (members & ~sent_q) : '0;
  assign pick     = to_send & ~(to_send - 1'b1);

  always_comb begin
    pick_idx = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      if (pick[s]) pick_idx = SlotWidth'(s);
    end
  end

  // Down flits
  // The answer frame of a remote request goes first, and the next group
  // waits for it, so the fabric port gets its credit back before the group.
  // A scope flit names its origin in leaf: the core, or the fabric leaf for
  // a remote request, which the fabric port does not broadcast again.
  assign scope_offer = to_send != '0;

  always_comb begin
    down_flit_o = '0;
    if (credit_back_q) begin
      down_flit_o.kind = FlitFrame;
      down_flit_o.leaf = leaf_id_t'(FabricLeaf);
    end else begin
      down_flit_o.kind  = FlitScope;
      down_flit_o.leaf  = (int'(pick_idx) == RemoteSlot) ? leaf_id_t'(FabricLeaf) :
                                                            leaf_id_t'(pick_idx);
      down_flit_o.last  = (to_send & ~pick) == '0;
      down_flit_o.epoch = epoch_q + 1'b1;
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if (pick[slot]) down_flit_o.scope = scope_q[slot];
      end
    end
  end

  assign down_valid_o = credit_back_q || scope_offer;
  assign down_fire    = down_valid_o && down_ready_i;
  assign frame_fire   = down_fire && credit_back_q;
  assign scope_fire   = down_fire && !credit_back_q;

  // Acknowledgments
  // Everything that comes up is taken at once, so nothing waits behind a
  // remote request for the engine.
  assign up_ready_o = active_q;
  assign ack_in     = up_valid_i && up_ready_o && (up_flit_i.kind == FlitAck) &&
                      (int'(up_flit_i.leaf) < NumLeaves);
  assign ack_leaf   = ack_in ? NumLeaves'(1) << up_flit_i.leaf : '0;
  assign acked_next = acked_q | ack_leaf;
  assign finish     = group_q && (acked_next == '1);

  // Group state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= '0;
      member_q      <= '0;
      sent_q        <= '0;
      group_q       <= 1'b0;
      acked_q       <= '0;
      epoch_q       <= '0;
      done_q        <= '0;
      credit_back_q <= 1'b0;
      event_q       <= 1'b0;
    end else begin
      done_q  <= (finish ? member_q[NumCores-1:0] : '0) | barrier_done;
      event_q <= scope_fire;
      if (scope_fire) epoch_q <= epoch_q + 1'b1;

      if (finish) begin
        busy_q   <= (busy_q & ~member_q & ~{1'b0, barrier_done}) | arrive;
        member_q <= '0;
        sent_q   <= '0;
        group_q  <= 1'b0;
        acked_q  <= '0;
        if (member_q[RemoteSlot]) credit_back_q <= 1'b1;
      end else begin
        busy_q  <= (busy_q & ~{1'b0, barrier_done}) | arrive;
        acked_q <= acked_next;
        if (launch) begin
          group_q  <= 1'b1;
          member_q <= eligible;
        end
        if (scope_fire) sent_q <= sent_q | pick;
        if (frame_fire) credit_back_q <= 1'b0;
      end
    end
  end

  // The event pulse is registered because the ready chain of the tree
  // already fills most of the cycle that down_fire is computed in.
  assign fence_done_o  = done_q;
  assign fence_event_o = event_q;

`ifndef SYNTHESIS
  a_sink_always :
  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q |-> up_ready_o);
  a_ack_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (acked_q & ack_leaf) == '0);
  a_ack_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_in |-> group_q && (to_send == '0));
  a_ack_leaf_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    up_valid_i && up_flit_i.kind == FlitAck |-> int'(up_flit_i.leaf) < NumLeaves);
  a_no_scope_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    up_valid_i |-> up_flit_i.kind != FlitScope);
  // the fabric port holds one credit, so a remote request finds its slot free
  a_remote_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    remote_in |-> !busy_q[RemoteSlot] && !credit_back_q &&
                  int'(up_flit_i.leaf) == FabricLeaf);
  a_members_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (member_q & ~busy_q) == '0 && (sent_q & ~member_q) == '0);
  a_members_scoped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (member_q[NumCores-1:0] & barrier_q & busy_q[NumCores-1:0]) == '0);
  a_group_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_q |-> member_q != '0);
  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (done_q & busy_q[NumCores-1:0]) == '0);
  a_frame_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_back_q |-> !group_q);
  a_down_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    down_valid_o && !down_ready_i |=> down_valid_o && $stable(
    down_flit_o
  ));
  for (genvar c = 0; c < NumCores; c++) begin : g_fence_check
    a_fence_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fence_valid_i[c] && !fence_ready_o[c] |=> fence_valid_i[c] && $stable(
      fence_i[c]
    ));
  end
  a_reset_quiet :
  assert property (@(posedge clk_i)
    !rst_ni |-> fence_ready_o == '0 && !down_valid_o && !up_ready_o && fence_done_o == '0);
`endif

endmodule
