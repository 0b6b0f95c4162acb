// Three-port invalidation tree switch with one-flit input buffers and a
// ratio arbiter per output. Scopes from the parent are copied to both
// children, acknowledgments from a child go to the parent, and frames are
// routed by leaf number with the two leaf masks. Each output prefers the
// input with the larger traffic ratio and lets the weaker one through after
// count_load_i competitions won by the stronger one. An output re-arbitrates
// every cycle, so it holds valid until taken but may change its flit while
// ready is low; the next buffer simply takes whatever it accepts.
module gdt_inv_switch
  import gdt_pkg::*;
#(
  parameter logic        [MaxLeaves-1:0] LeftLeaves  = '0,
  parameter logic        [MaxLeaves-1:0] RightLeaves = '0,
  parameter int unsigned                 RatioParent = 1,
  parameter int unsigned                 RatioLeft   = 1,
  parameter int unsigned                 RatioRight  = 1
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic      [2:0][CountWidth-1:0] count_load_i,   // parent, left, right output
  // parent port
  input  logic                            down_valid_i,
  output logic                            down_ready_o,
  input  inv_flit_t                       down_flit_i,
  output logic                            up_valid_o,
  input  logic                            up_ready_i,
  output inv_flit_t                       up_flit_o,
  // left port
  output logic                            left_valid_o,
  input  logic                            left_ready_i,
  output inv_flit_t                       left_flit_o,
  input  logic                            left_valid_i,
  output logic                            left_ready_o,
  input  inv_flit_t                       left_flit_i,
  // right port
  output logic                            right_valid_o,
  input  logic                            right_ready_i,
  output inv_flit_t                       right_flit_o,
  input  logic                            right_valid_i,
  output logic                            right_ready_o,
  input  inv_flit_t                       right_flit_i
);

  localparam int unsigned NumPorts = 3;
  localparam int unsigned PortParent = 0;
  localparam int unsigned PortLeft = 1;
  localparam int unsigned PortRight = 2;

  localparam int unsigned Ratio[NumPorts] = '{RatioParent, RatioLeft, RatioRight};

  // The two inputs that can reach output o, and which of them is stronger.
  // Ties go to the lower port number.
  function automatic int unsigned first_input(int unsigned o);
    return (o == PortParent) ? PortLeft : PortParent;
  endfunction

  function automatic int unsigned second_input(int unsigned o);
    return (o == PortRight) ? PortLeft : PortRight;
  endfunction

  function automatic int unsigned strong_input(int unsigned o);
    return (Ratio[first_input(o)] >= Ratio[second_input(o)]) ? first_input(o) : second_input(o);
  endfunction

  function automatic int unsigned weak_input(int unsigned o);
    return (Ratio[first_input(o)] >= Ratio[second_input(o)]) ? second_input(o) : first_input(o);
  endfunction

  function automatic logic in_mask(logic [MaxLeaves-1:0] mask, leaf_id_t leaf);
    return (int'(leaf) < MaxLeaves) && mask[leaf];
  endfunction

  logic                          active_q;
  logic      [NumPorts-1:0]      in_valid;
  inv_flit_t [NumPorts-1:0]      in_flit;
  logic      [NumPorts-1:0]      in_ready;
  logic      [NumPorts-1:0]      buf_full_q;
  inv_flit_t [NumPorts-1:0]      buf_flit_q;
  logic      [NumPorts-1:0]      buf_free;

  logic      [NumPorts-1:0]      out_valid;
  logic      [NumPorts-1:0]      out_ready;
  inv_flit_t [NumPorts-1:0]      out_flit;

  // want[o][i]: input i holds a copy for output o that has not left yet
  logic [NumPorts-1:0][NumPorts-1:0] want;
  logic [NumPorts-1:0][NumPorts-1:0] grant;
  logic [NumPorts-1:0][NumPorts-1:0] sent;   // grant accepted this cycle

  logic                          copy_left_q;   // parent flit already sent left
  logic                          copy_right_q;  // parent flit already sent right
  logic                          down_to_left;
  logic                          down_to_right;
  logic                          left_across;
  logic                          right_across;
  logic                          left_done;
  logic                          right_done;

  // Port mapping
  assign in_valid[PortParent] = down_valid_i;
  assign in_valid[PortLeft]   = left_valid_i;
  assign in_valid[PortRight]  = right_valid_i;
  assign in_flit[PortParent]  = down_flit_i;
  assign in_flit[PortLeft]    = left_flit_i;
  assign in_flit[PortRight]   = right_flit_i;
  assign down_ready_o         = in_ready[PortParent];
  assign left_ready_o         = in_ready[PortLeft];
  assign right_ready_o        = in_ready[PortRight];

  assign out_ready[PortParent] = up_ready_i;
  assign out_ready[PortLeft]   = left_ready_i;
  assign out_ready[PortRight]  = right_ready_i;
  assign up_valid_o            = out_valid[PortParent];
  assign left_valid_o          = out_valid[PortLeft];
  assign right_valid_o         = out_valid[PortRight];
  assign up_flit_o             = out_flit[PortParent];
  assign left_flit_o           = out_flit[PortLeft];
  assign right_flit_o          = out_flit[PortRight];

  // Ready outputs stay low through reset and come up one cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // Routing
  // A frame from the parent outside the left mask goes right. From a child,
  // only a frame for the sibling's subtree crosses, and everything else
  // climbs, including frames for the engine.
  assign down_to_left  = (buf_flit_q[PortParent].kind == FlitScope) ||
                         in_mask(LeftLeaves, buf_flit_q[PortParent].leaf);
  assign down_to_right = (buf_flit_q[PortParent].kind == FlitScope) ||
                         !in_mask(LeftLeaves, buf_flit_q[PortParent].leaf);
  assign left_across   = (buf_flit_q[PortLeft].kind == FlitFrame) &&
                         in_mask(RightLeaves, buf_flit_q[PortLeft].leaf);
  assign right_across  = (buf_flit_q[PortRight].kind == FlitFrame) &&
                         in_mask(LeftLeaves, buf_flit_q[PortRight].leaf);

  always_comb begin
    want = '0;
    want[PortLeft][PortParent]  = buf_full_q[PortParent] && down_to_left && !copy_left_q;
    want[PortRight][PortParent] = buf_full_q[PortParent] && down_to_right && !copy_right_q;
    want[PortParent][PortLeft]  = buf_full_q[PortLeft] && !left_across;
    want[PortRight][PortLeft]   = buf_full_q[PortLeft] && left_across;
    want[PortParent][PortRight] = buf_full_q[PortRight] && !right_across;
    want[PortLeft][PortRight]   = buf_full_q[PortRight] && right_across;
  end

  // Output arbitration
  // wins_q counts the competitions the stronger input has won since the
  // weaker one last won one. This is the reference paper's down-counter
  // read the other way, so a new load from the registers applies at once.
  for (genvar o = 0; o < NumPorts; o++) begin : g_out
    localparam int unsigned Strong = strong_input(o);
    localparam int unsigned Weak = weak_input(o);

    logic [CountWidth-1:0] wins_q;
    logic                  weak_turn;
    logic                  compete;

    assign weak_turn = wins_q >= count_load_i[o];
    assign compete   = want[o][Strong] && want[o][Weak];

    always_comb begin
      grant[o]         = '0;
      grant[o][Weak]   = want[o][Weak] && (!want[o][Strong] || weak_turn);
      grant[o][Strong] = want[o][Strong] && !grant[o][Weak];
    end

    assign out_valid[o] = want[o][Strong] || want[o][Weak];
    assign out_flit[o]  = grant[o][Weak] ? buf_flit_q[Weak] : buf_flit_q[Strong];
    assign sent[o]      = grant[o] & {NumPorts{out_ready[o]}};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wins_q <= '0;
      end else if (compete && out_ready[o]) begin
        if (grant[o][Weak]) wins_q <= '0;
        else wins_q <= wins_q + 1'b1;
      end
    end
  end

  // Buffer release
  // The parent buffer frees once both copies of a broadcast are out. One
  // copy may leave before the other, and copy_*_q remembers it.
  assign left_done  = copy_left_q || !down_to_left || sent[PortLeft][PortParent];
  assign right_done = copy_right_q || !down_to_right || sent[PortRight][PortParent];

  assign buf_free[PortParent] = buf_full_q[PortParent] && left_done && right_done;
  assign buf_free[PortLeft]   = sent[PortParent][PortLeft] || sent[PortRight][PortLeft];
  assign buf_free[PortRight]  = sent[PortParent][PortRight] || sent[PortLeft][PortRight];

  for (genvar i = 0; i < NumPorts; i++) begin : g_in
    assign in_ready[i] = active_q && (!buf_full_q[i] || buf_free[i]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buf_full_q[i] <= 1'b0;
      end else if (in_ready[i]) begin
        buf_full_q[i] <= in_valid[i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (in_valid[i] && in_ready[i]) buf_flit_q[i] <= in_flit[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_left_q  <= 1'b0;
      copy_right_q <= 1'b0;
    end else if (buf_free[PortParent]) begin
      copy_left_q  <= 1'b0;
      copy_right_q <= 1'b0;
    end else begin
      if (sent[PortLeft][PortParent]) copy_left_q <= 1'b1;
      if (sent[PortRight][PortParent]) copy_right_q <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Competitions lost in a row by each output's weaker input, and by its
  // stronger one, counted apart from the design's own counter
  logic [NumPorts-1:0][CountWidth:0] weak_lost_q;
  logic [NumPorts-1:0][CountWidth:0] strong_lost_q;

  for (genvar o = 0; o < NumPorts; o++) begin : g_check
    localparam int unsigned Strong = strong_input(o);
    localparam int unsigned Weak = weak_input(o);

    logic contest;
    assign contest = want[o][Strong] && want[o][Weak] && out_ready[o];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        weak_lost_q[o]   <= '0;
        strong_lost_q[o] <= '0;
      end else if (contest) begin
        weak_lost_q[o]   <= sent[o][Strong] ? weak_lost_q[o] + 1'b1 : '0;
        strong_lost_q[o] <= sent[o][Weak] ? strong_lost_q[o] + 1'b1 : '0;
      end
    end

    // A load lowered by the registers applies at once, so each loss is
    // checked against the load of its own cycle
    a_weak_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      contest && sent[o][Strong] |-> weak_lost_q[o] < (CountWidth + 1)'(count_load_i[o]));
    a_strong_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      contest && sent[o][Weak] |-> strong_lost_q[o] == '0);
    a_load_nonzero :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_load_i[o] != '0);
    a_grant_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant[o]));
    a_grant_wanted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (grant[o] & ~want[o]) == '0);
    a_work_conserving :
    assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid[o] |-> grant[o] != '0);
    a_valid_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid[o] && !out_ready[o] |=> out_valid[o]);
  end

  // Nothing lost: a full buffer takes a new flit only as its own leaves
  a_no_overwrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (buf_full_q & ~buf_free & in_ready) == '0);

  // Nothing duplicated: a copy leaves once, and a buffer frees only after
  // every copy it owes has left
  a_copy_left_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    copy_left_q |-> !want[PortLeft][PortParent]);
  a_copy_right_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    copy_right_q |-> !want[PortRight][PortParent]);
  a_child_one_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(sent[PortParent][PortLeft] && sent[PortRight][PortLeft]) &&
    !(sent[PortParent][PortRight] && sent[PortLeft][PortRight]));
  a_child_free_on_send :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    buf_free[PortLeft] |-> buf_full_q[PortLeft]);

  // Traffic rules: scopes and frames come down, acks and frames go up, and
  // a frame from the parent belongs to exactly one subtree
  a_down_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    down_valid_i |-> down_flit_i.kind inside {FlitScope, FlitFrame});
  a_down_frame_routed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    down_valid_i && down_flit_i.kind == FlitFrame |->
      in_mask(
    LeftLeaves, down_flit_i.leaf
  ) != in_mask(
    RightLeaves, down_flit_i.leaf
  ));
  a_left_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    left_valid_i |-> left_flit_i.kind != FlitScope);
  a_right_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    right_valid_i |-> right_flit_i.kind != FlitScope);
  a_masks_disjoint :
  assert property (@(posedge clk_i) (LeftLeaves & RightLeaves) == '0);

  // Senders hold valid until ready. A switch output may change its flit
  // while not ready, so only valid is checked here.
  a_down_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    down_valid_i && !down_ready_o |=> down_valid_i);
  a_left_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    left_valid_i && !left_ready_o |=> left_valid_i);
  a_right_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    right_valid_i && !right_ready_o |=> right_valid_i);
`endif

endmodule
