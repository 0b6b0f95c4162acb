// Shootdown engine harness: fences from free cores, a free fabric port and
// tree below the root, and leaves that acknowledge each group once, after
// its last scope
module gdt_fence_engine_fv
  import gdt_pkg::*;
#(
  parameter gdt_cfg_t    Cfg       = FormalCfg,
  parameter int unsigned DownWait  = 2,   // root refuses a flit at most this many cycles in a row
  parameter int unsigned AckWait   = 12,  // every leaf acknowledges within this many cycles of a group's last scope
  parameter int unsigned RoomWait  = 2,   // fabric port lacks broadcast room at most this many cycles in a row
  parameter int unsigned DoneBound = 2 * AckWait + 3 * DownWait + RoomWait + 3
) (
  input  logic                     clk_i,
  input  logic [Cfg.NumCores-1:0]  fence_valid_i,
  input  scope_t [Cfg.NumCores-1:0] scope_i,
  input  logic                     bcast_room_i,
  input  logic [Cfg.NumCores-1:0]  bcast_pending_i,
  input  logic                     down_ready_i,
  input  logic                     up_valid_i,
  input  leaf_id_t                 up_leaf_i
);

  localparam int unsigned NumCores  = Cfg.NumCores;
  localparam int unsigned NumLeaves = Cfg.NumLeaves;

  `include "gdt_fv_reset.svh"

  // Core tags
  // Every fence carries the number of its core in asid[0]. The engine never
  // looks into a scope, so the tag only lets the harness tell the flits
  // apart at the root.
  fence_req_t [NumCores-1:0] fence;
  inv_flit_t                 up_flit;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      fence[c]               = '0;
      fence[c].core          = core_id_t'(c);
      fence[c].access        = AccSfenceVma;
      fence[c].scope         = scope_i[c];
      fence[c].scope.asid[0] = 1'(c);
    end
    up_flit      = '0;
    up_flit.kind = FlitAck;
    up_flit.leaf = up_leaf_i;
    up_flit.last = 1'b1;
  end

  logic [NumCores-1:0] fence_ready;
  logic [NumCores-1:0] fence_done;
  logic                down_valid;
  inv_flit_t           down_flit;
  logic                up_ready;
  logic                fence_event;

  gdt_shootdown_engine #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .fence_valid_i(fence_valid_i),
    .fence_ready_o(fence_ready),
    .fence_i      (fence),
    .fence_done_o (fence_done),
    .bcast_room_i (bcast_room_i),
    .bcast_pending_i(bcast_pending_i),
    .down_valid_o (down_valid),
    .down_ready_i (down_ready_i),
    .down_flit_o  (down_flit),
    .up_valid_i   (up_valid_i),
    .up_ready_o   (up_ready),
    .up_flit_i    (up_flit),
    .fence_event_o(fence_event)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  logic                          down_fire;
  logic [NumCores-1:0]           flit_core;
  logic [NumCores-1:0]           accept;
  logic                          last_fire;
  logic [NumLeaves-1:0]          ack_leaf;

  // frames to the fabric port carry no scope for the leaves
  assign down_fire = down_valid && down_ready_i && (down_flit.kind == FlitScope);
  assign last_fire = down_fire && down_flit.last;
  assign accept    = fence_valid_i & fence_ready;
  assign ack_leaf  = (up_valid_i && up_ready) ? NumLeaves'(1) << up_leaf_i : '0;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      flit_core[c] = down_fire && (down_flit.scope.asid[0] == 1'(c));
    end
  end

  // Per fence: its scope, whether its flit has gone down, whether a last
  // flit has followed it, and which leaves acknowledged that last flit.
  // Per leaf: whether it still owes an acknowledgment for a group.
  logic   [NumCores-1:0]                open_q;
  scope_t [NumCores-1:0]                scope_q;
  logic   [NumCores-1:0]                sent_q;
  logic   [NumCores-1:0]                closed_q;
  logic   [NumCores-1:0][NumLeaves-1:0] acked_q;
  logic   [NumLeaves-1:0]               owed_q;
  epoch_t                               epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= '0;
      sent_q   <= '0;
      closed_q <= '0;
      acked_q  <= '0;
      owed_q   <= '0;
      epoch_q  <= '0;
    end else begin
      if (down_fire) epoch_q <= down_flit.epoch;
      owed_q <= last_fire ? '1 : (owed_q & ~ack_leaf);
      for (int c = 0; c < NumCores; c++) begin
        if (accept[c]) begin
          open_q[c]   <= 1'b1;
          sent_q[c]   <= 1'b0;
          closed_q[c] <= 1'b0;
          acked_q[c]  <= '0;
        end else if (fence_done[c]) begin
          open_q[c] <= 1'b0;
        end else begin
          if (flit_core[c]) sent_q[c] <= 1'b1;
          if (last_fire && (sent_q[c] || flit_core[c])) closed_q[c] <= 1'b1;
          if (closed_q[c]) acked_q[c] <= acked_q[c] | (ack_leaf & owed_q);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCores; c++) begin
      if (accept[c]) scope_q[c] <= fence[c].scope;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // A core holds its fence until it is taken, and a leaf acknowledges only a
  // group whose last scope has gone down and only once.
  for (genvar c = 0; c < NumCores; c++) begin : g_held
    f_fence_held : assume property (@(posedge clk_i)
      !rst_ni || !$past(rst_ni) || !$past(fence_valid_i[c] && !fence_ready[c]) ||
      (fence_valid_i[c] && scope_i[c] == $past(scope_i[c])));
  end
  f_ack_owed : assume property (@(posedge clk_i)
    !rst_ni || !up_valid_i || ((int'(up_leaf_i) < NumLeaves) && owed_q[up_leaf_i]));

  // Bounded environment
  // The root takes a flit after at most DownWait refusals, each leaf's
  // acknowledgment is up within AckWait cycles of the group's last scope
  // (the leaves' own bounds and the switch counters' bound on the way up),
  // and the fabric port has room again after at most RoomWait cycles.
  localparam int unsigned WaitWidth = 6;

  logic [WaitWidth-1:0] down_wait_q;
  logic [WaitWidth-1:0] ack_wait_q;
  logic [WaitWidth-1:0] room_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_wait_q <= '0;
      ack_wait_q  <= '0;
      room_wait_q <= '0;
    end else begin
      down_wait_q <= (down_valid && !down_ready_i && down_wait_q != '1) ? down_wait_q + 1'b1 : '0;
      ack_wait_q  <= (last_fire || owed_q == '0) ? '0 :
                     (ack_wait_q != '1) ? ack_wait_q + 1'b1 : ack_wait_q;
      room_wait_q <= (!bcast_room_i && room_wait_q != '1) ? room_wait_q + 1'b1 : '0;
    end
  end

  f_down_wait : assume property (@(posedge clk_i)
    !rst_ni || !down_valid || down_ready_i || down_wait_q < WaitWidth'(DownWait));
  f_ack_wait : assume property (@(posedge clk_i)
    !rst_ni || owed_q == '0 || ack_wait_q < WaitWidth'(AckWait));
  f_room_wait : assume property (@(posedge clk_i)
    !rst_ni || bcast_room_i || room_wait_q < WaitWidth'(RoomWait));

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A fence is done only after every leaf has acknowledged a group whose
  // last scope went down with or after its own scope
  logic [NumCores-1:0] done_early;
  logic [NumCores-1:0] flit_wrong;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      done_early[c] = fence_done[c] && !(open_q[c] && closed_q[c] && (acked_q[c] == '1));
      flit_wrong[c] = flit_core[c] && !(open_q[c] && !sent_q[c] && down_flit.scope == scope_q[c]);
    end
  end

  f_done_after_leaves : assert property (@(posedge clk_i)
    !rst_ni || done_early == '0);

  // Each fence sends its own scope down exactly once
  f_scope_once : assert property (@(posedge clk_i)
    !rst_ni || flit_wrong == '0);

  // Flits number the epochs one by one, so a leaf that has applied epoch E
  // has applied every scope sent before the one that carries E
  f_epoch_step : assert property (@(posedge clk_i)
    !rst_ni || !down_fire || down_flit.epoch == epoch_t'(epoch_q + 1));

  // Every fence is done within DoneBound cycles of its acceptance (the
  // cycle after acceptance counts as one). With the
  // done-after-leaves property and the open flag, which only a new
  // acceptance sets again, each fence gets exactly one answer.
  logic [NumCores-1:0][WaitWidth-1:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        if (accept[c])                             age_q[c] <= '0;
        else if (open_q[c] && age_q[c] != '1)      age_q[c] <= age_q[c] + 1'b1;
      end
    end
  end

  logic [NumCores-1:0] done_late;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      done_late[c] = open_q[c] && age_q[c] >= WaitWidth'(DoneBound);
    end
  end

  f_done_bound : assert property (@(posedge clk_i)
    !rst_ni || done_late == '0);

  // One group in the tree at a time
  f_one_group : assert property (@(posedge clk_i)
    !rst_ni || !last_fire || owed_q == '0);

`ifndef FORMAL
  a_done_after_leaves : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fence_done != '0 |-> done_early == '0);
  a_scope_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    down_fire |-> flit_wrong == '0);
  a_epoch_step : assert property (@(posedge clk_i) disable iff (!rst_ni)
    down_fire |-> down_flit.epoch == epoch_t'(epoch_q + 1));
  a_one_group : assert property (@(posedge clk_i) disable iff (!rst_ni)
    last_fire |-> owed_q == '0);
`endif

  c_both_done : cover property (@(posedge clk_i)
    rst_ni && fence_done == '1);
  c_next_group_waits : cover property (@(posedge clk_i)
    rst_ni && fence_done[0] && open_q[1] && !sent_q[1]);
  // Tightness of the bound, for the proof only: random stimulus does not
  // line up the worst case
`ifdef FORMAL
  c_done_at_bound : cover property (@(posedge clk_i)
    rst_ni && fence_done[0] && age_q[0] == WaitWidth'(DoneBound - 1));
`endif

endmodule

`ifndef FORMAL
// Random driver for the engine harness in the simulator
module tb_fence_engine_fv;
  import gdt_pkg::*;

  localparam gdt_cfg_t    Cfg       = FormalCfg;
  localparam int unsigned SimCycles = 20000;

  logic                          clk;
  logic   [Cfg.NumCores-1:0]     fence_valid;
  scope_t [Cfg.NumCores-1:0]     scope;
  logic                          bcast_room;
  logic   [Cfg.NumCores-1:0]     bcast_pending;
  logic                          down_ready;
  logic                          up_valid;
  leaf_id_t                      up_leaf;

  gdt_fence_engine_fv u_harness (
    .clk_i        (clk),
    .fence_valid_i(fence_valid),
    .scope_i      (scope),
    .bcast_room_i (bcast_room),
    .bcast_pending_i(bcast_pending),
    .down_ready_i (down_ready),
    .up_valid_i   (up_valid),
    .up_leaf_i    (up_leaf)
  );

  `include "gdt_fv_driver.svh"

  int unsigned         cycle;
  int unsigned         done_count;
  logic [Cfg.NumCores-1:0] waiting;

  always @(posedge clk) waiting <= fence_valid & ~u_harness.fence_ready;

  // Fences are held until taken, and acknowledgments come from owing
  // leaves only
  always @(negedge clk) begin
    for (int c = 0; c < Cfg.NumCores; c++) begin
      if (!waiting[c]) begin
        fence_valid[c] = chance(20);
        scope[c]       = scope_t'({$urandom, $urandom, $urandom});
      end
    end
    bcast_room    = chance(80) || u_harness.room_wait_q >= 6'(u_harness.RoomWait);
    bcast_pending = Cfg.NumCores'($urandom) & Cfg.NumCores'($urandom);
    down_ready    = chance(60) || u_harness.down_wait_q >= 6'(u_harness.DownWait);
    up_valid   = 1'b0;
    up_leaf    = leaf_id_t'($urandom_range(Cfg.NumLeaves - 1));
    if (u_harness.owed_q[up_leaf] && chance(40)) up_valid = 1'b1;

    // the last owed leaves answer in time for the bound
    if (!up_valid && u_harness.owed_q != '0 &&
        int'(u_harness.ack_wait_q) + $countones(u_harness.owed_q) >= int'(u_harness.AckWait)) begin
      for (int l = Cfg.NumLeaves - 1; l >= 0; l--) begin
        if (u_harness.owed_q[l]) up_leaf = leaf_id_t'(l);
      end
      up_valid = 1'b1;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (u_harness.rst_ni) done_count <= done_count + $countones(u_harness.fence_done);
  end

  initial begin
    cycle       = 0;
    done_count  = 0;
    fence_valid = '0;
    waiting     = '0;
    scope       = '0;
    wait (cycle == SimCycles);
    $display("%0d fences done", done_count);
    if (done_count < 100) $error("too few fences completed");
    $display("TEST PASSED");
    $finish;
  end

endmodule
`endif
