// Switch harness: one gdt_inv_switch with free traffic, checked against a
// model of the copies each input still owes to each output. The harness
// writes the source port into epoch[1:0] of every flit it offers and can
// mark one flit at a time with epoch[2], whose contents are then compared on
// every copy that leaves. The switch never routes on the epoch, so these
// labels change nothing in its behaviour.
module gdt_inv_switch_fv
  import gdt_pkg::*;
#(
  parameter bit          Release  = 1'b0,   // switch of the release tree, else the formal one
  parameter int unsigned Switch   = 0,
  parameter bit          Override = 1'b1,   // loads free in 1 .. clamp, else the table's
  parameter int unsigned LoadLimit = 0      // nonzero: loads free in 1 .. LoadLimit instead
) (
  input logic                       clk_i,
  input logic      [2:0]            in_valid_i,
  input inv_flit_t [2:0]            in_flit_i,
  input logic      [2:0]            out_ready_i,
  input logic      [2:0][CountWidth-1:0] count_load_i,
  input logic      [1:0]            mark_port_i
);

  localparam int unsigned NumPorts   = 3;
  localparam int unsigned PortParent = 0;
  localparam int unsigned PortLeft   = 1;
  localparam int unsigned PortRight  = 2;
  localparam int unsigned TagBits    = 2;
  localparam int unsigned MarkBit    = 2;

  localparam tree_table_t Tree = Release ? ReleaseTree : FormalTree;

  localparam logic [MaxLeaves-1:0] LeftLeaves  = Tree.left_leaves[Switch];
  localparam logic [MaxLeaves-1:0] RightLeaves = Tree.right_leaves[Switch];
  localparam int unsigned RatioParent = int'(Tree.ratio_parent[Switch]);
  localparam int unsigned RatioLeft   = int'(Tree.ratio_left[Switch]);
  localparam int unsigned RatioRight  = int'(Tree.ratio_right[Switch]);
  localparam int unsigned Ratio [NumPorts] = '{RatioParent, RatioLeft, RatioRight};

  // Counter load range per output, as the register block clamps it
  function automatic int unsigned table_load(int unsigned o);
    case (o)
      PortParent: return int'(Tree.load_parent_out[Switch]);
      PortLeft:   return int'(Tree.load_left_out[Switch]);
      default:    return int'(Tree.load_right_out[Switch]);
    endcase
  endfunction

  function automatic int unsigned load_high(int unsigned o);
    int unsigned limit;
    if (LoadLimit != 0) return LoadLimit;
    if (!Override) return table_load(o);
    limit = 2 * table_load(o);
    if (limit > (1 << CountWidth) - 1) limit = (1 << CountWidth) - 1;
    if (limit < 1) limit = 1;
    return limit;
  endfunction

  function automatic int unsigned load_low(int unsigned o);
    return (Override || LoadLimit != 0) ? 1 : table_load(o);
  endfunction

  // The two inputs of each output and their roles, from the ratios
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

  // Outputs a flit from input src must reach
  function automatic logic [NumPorts-1:0] route(int unsigned src, inv_flit_t flit);
    logic [NumPorts-1:0] dests;
    dests = '0;
    case (src)
      PortParent: begin
        if (flit.kind == FlitScope)                dests = 3'b110;
        else if (in_mask(LeftLeaves, flit.leaf))  dests[PortLeft] = 1'b1;
        else                                       dests[PortRight] = 1'b1;
      end
      PortLeft: begin
        if (flit.kind == FlitFrame && in_mask(RightLeaves, flit.leaf)) dests[PortRight] = 1'b1;
        else                                                            dests[PortParent] = 1'b1;
      end
      default: begin
        if (flit.kind == FlitFrame && in_mask(LeftLeaves, flit.leaf)) dests[PortLeft] = 1'b1;
        else                                                           dests[PortParent] = 1'b1;
      end
    endcase
    return dests;
  endfunction

  logic active_q;

  logic      [NumPorts-1:0]        in_valid;
  logic      [NumPorts-1:0]        in_ready;
  inv_flit_t [NumPorts-1:0]        in_flit;
  logic      [NumPorts-1:0]        out_valid;
  logic      [NumPorts-1:0]        out_ready;
  inv_flit_t [NumPorts-1:0]        out_flit;
  logic      [2:0][CountWidth-1:0] count_load;

  // Reset for the first cycles, ready expected from the next
  `include "gdt_fv_reset.svh"

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else         active_q <= 1'b1;
  end

  // Legal traffic
  // Valid is held until ready, as every sender in the tree does. The flit may
  // change meanwhile, because a switch output re-arbitrates every cycle.
  logic [NumPorts-1:0] held_q;
  logic                tracking_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= '0;
    else         held_q <= in_valid & ~in_ready;
  end

  for (genvar i = 0; i < NumPorts; i++) begin : g_offer
    inv_flit_t flit;

    always_comb begin
      flit = in_flit_i[i];

      // Scopes and frames go down, acks and frames go up
      if (i == PortParent) flit.kind = flit.kind[0] ? FlitFrame : FlitScope;
      else                 flit.kind = flit.kind[0] ? FlitFrame : FlitAck;

      // A frame from above belongs to exactly one subtree
      if (i == PortParent && flit.kind == FlitFrame &&
          in_mask(LeftLeaves, flit.leaf) == in_mask(RightLeaves, flit.leaf)) begin
        flit.kind = FlitScope;
      end

      flit.epoch[TagBits-1:0] = TagBits'(i);
      flit.epoch[MarkBit]     = !tracking_q && (int'(mark_port_i) == i);
    end

    assign in_flit[i]  = flit;
    assign in_valid[i] = in_valid_i[i] || held_q[i];
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_load
    localparam int unsigned Low  = load_low(o);
    localparam int unsigned High = load_high(o);

    always_comb begin
      if (int'(count_load_i[o]) < Low)       count_load[o] = CountWidth'(Low);
      else if (int'(count_load_i[o]) > High) count_load[o] = CountWidth'(High);
      else                                      count_load[o] = count_load_i[o];
    end
  end

  assign out_ready = out_ready_i;

  gdt_inv_switch #(
    .LeftLeaves (LeftLeaves),
    .RightLeaves(RightLeaves),
    .RatioParent(RatioParent),
    .RatioLeft  (RatioLeft),
    .RatioRight (RatioRight)
  ) u_switch (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .count_load_i (count_load),
    .down_valid_i (in_valid[PortParent]),
    .down_ready_o (in_ready[PortParent]),
    .down_flit_i  (in_flit[PortParent]),
    .up_valid_o   (out_valid[PortParent]),
    .up_ready_i   (out_ready[PortParent]),
    .up_flit_o    (out_flit[PortParent]),
    .left_valid_o (out_valid[PortLeft]),
    .left_ready_i (out_ready[PortLeft]),
    .left_flit_o  (out_flit[PortLeft]),
    .left_valid_i (in_valid[PortLeft]),
    .left_ready_o (in_ready[PortLeft]),
    .left_flit_i  (in_flit[PortLeft]),
    .right_valid_o(out_valid[PortRight]),
    .right_ready_i(out_ready[PortRight]),
    .right_flit_o (out_flit[PortRight]),
    .right_valid_i(in_valid[PortRight]),
    .right_ready_o(in_ready[PortRight]),
    .right_flit_i (in_flit[PortRight])
  );

  // Owed copies
  // owed_q[i][o] is set while the flit accepted at input i still has to
  // leave through output o. A copy leaving output o names its input in its
  // tag, so leaves[i][o] needs no view inside the switch.
  logic [NumPorts-1:0]                accept;
  logic [NumPorts-1:0][NumPorts-1:0]  owed_q;
  logic [NumPorts-1:0][NumPorts-1:0]  leaves;
  logic [NumPorts-1:0][NumPorts-1:0]  owed_after;
  logic [NumPorts-1:0]                out_fire;
  logic [NumPorts-1:0][TagBits-1:0]   out_tag;

  assign accept   = in_valid & in_ready;
  assign out_fire = out_valid & out_ready;

  always_comb begin
    leaves = '0;
    for (int o = 0; o < NumPorts; o++) begin
      out_tag[o] = out_flit[o].epoch[TagBits-1:0];
      for (int i = 0; i < NumPorts; i++) begin
        leaves[i][o] = out_fire[o] && (int'(out_tag[o]) == i);
      end
    end
    owed_after = owed_q & ~leaves;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      for (int i = 0; i < NumPorts; i++) begin
        owed_q[i] <= accept[i] ? route(i, in_flit[i]) : owed_after[i];
      end
    end
  end

  // Marked flit
  logic                tracked_pending;
  logic [NumPorts-1:0] mark_accept;
  logic [NumPorts-1:0] mark_leaves;
  inv_flit_t           tracked_q;
  logic [NumPorts-1:0] tracked_owed_q;

  always_comb begin
    for (int i = 0; i < NumPorts; i++) begin
      mark_accept[i] = accept[i] && in_flit[i].epoch[MarkBit];
      mark_leaves[i] = out_fire[i] && out_flit[i].epoch[MarkBit];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q     <= 1'b0;
      tracked_owed_q <= '0;
      tracked_q      <= '0;
    end else if (mark_accept != '0) begin
      tracking_q <= 1'b1;
      for (int i = 0; i < NumPorts; i++) begin
        if (mark_accept[i]) begin
          tracked_q      <= in_flit[i];
          tracked_owed_q <= route(i, in_flit[i]);
        end
      end
    end else if (tracking_q) begin
      tracked_owed_q <= tracked_owed_q & ~mark_leaves;
      tracking_q     <= (tracked_owed_q & ~mark_leaves) != '0;
    end
  end

  assign tracked_pending = tracking_q && (tracked_owed_q != '0);

  // Arbitration record
  // weak_lost_q counts competitions lost in a row by an output's weaker
  // input, strong_lost_q the same for its stronger input.
  logic [NumPorts-1:0]               contest;
  logic [NumPorts-1:0]               strong_wins;
  logic [NumPorts-1:0]               weak_wins;
  logic [NumPorts-1:0][CountWidth:0] weak_lost_q;
  logic [NumPorts-1:0][CountWidth:0] strong_lost_q;

  for (genvar o = 0; o < NumPorts; o++) begin : g_record
    localparam int unsigned Strong = strong_input(o);
    localparam int unsigned Weak   = weak_input(o);

    assign contest[o]     = owed_q[Strong][o] && owed_q[Weak][o] && out_ready[o];
    assign strong_wins[o] = contest[o] && leaves[Strong][o];
    assign weak_wins[o]   = contest[o] && leaves[Weak][o];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        weak_lost_q[o]   <= '0;
        strong_lost_q[o] <= '0;
      end else if (contest[o]) begin
        weak_lost_q[o]   <= strong_wins[o] ? weak_lost_q[o] + 1'b1 : '0;
        strong_lost_q[o] <= weak_wins[o] ? strong_lost_q[o] + 1'b1 : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Each is written once as a single expression, which the proof takes, and
  // where it reads more naturally also as an implication for the simulator.
  for (genvar o = 0; o < NumPorts; o++) begin : g_output_checks
    localparam int unsigned Strong = strong_input(o);
    localparam int unsigned Weak   = weak_input(o);

    // Every copy leaving was owed, by one input only
    f_copy_owed : assert property (@(posedge clk_i)
      !rst_ni || !out_fire[o] || (out_tag[o] < TagBits'(NumPorts) && owed_q[out_tag[o]][o]));

    // An output is valid exactly while some input owes it a copy
    f_valid_iff_owed : assert property (@(posedge clk_i)
      !rst_ni || (out_valid[o] == (owed_q[Strong][o] || owed_q[Weak][o])));

    // The marked flit leaves unchanged, once per owed output
    f_mark_intact : assert property (@(posedge clk_i)
      !rst_ni || !mark_leaves[o] || (tracked_pending && tracked_owed_q[o] && out_flit[o] == tracked_q));

    // The weaker input loses at most the count of competitions in a row
    f_weak_bound : assert property (@(posedge clk_i)
      !rst_ni || !strong_wins[o] || weak_lost_q[o] < (CountWidth + 1)'(count_load[o]));
    f_strong_bound : assert property (@(posedge clk_i)
      !rst_ni || !weak_wins[o] || strong_lost_q[o] == '0);
    f_weak_ceiling : assert property (@(posedge clk_i)
      !rst_ni || weak_lost_q[o] <= (CountWidth + 1)'(load_high(o)));

`ifndef FORMAL
    a_copy_owed : assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire[o] |-> owed_q[out_tag[o]][o]);
    a_owed_shown : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (owed_q[Strong][o] || owed_q[Weak][o]) |-> out_valid[o]);
    a_weak_served : assert property (@(posedge clk_i) disable iff (!rst_ni)
      strong_wins[o] |-> weak_lost_q[o] < (CountWidth + 1)'(count_load[o]));
    a_strong_served : assert property (@(posedge clk_i) disable iff (!rst_ni)
      weak_wins[o] |-> strong_lost_q[o] == '0);
`endif
  end

  for (genvar i = 0; i < NumPorts; i++) begin : g_input_checks
    // A buffer takes a new flit only once its last copy leaves, and it
    // always takes one then
    f_ready_iff_free : assert property (@(posedge clk_i)
      !rst_ni || (in_ready[i] == (active_q && owed_after[i] == '0)));

`ifndef FORMAL
    a_no_overwrite : assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept[i] |-> owed_after[i] == '0);
    a_mark_leaves : assert property (@(posedge clk_i) disable iff (!rst_ni)
      mark_accept[i] |=> tracked_owed_q == $past(route(i, in_flit[i])));
`endif
  end

  f_one_mark : assert property (@(posedge clk_i)
    !rst_ni || (mark_accept & (mark_accept - 1)) == '0);

  // Reachability
  for (genvar o = 0; o < NumPorts; o++) begin : g_cover
    c_weak_full_wait : cover property (@(posedge clk_i)
      rst_ni && weak_wins[o] && weak_lost_q[o] == (CountWidth + 1)'(load_high(o)));
    c_mark_leaves : cover property (@(posedge clk_i)
      rst_ni && mark_leaves[o]);
  end

endmodule

`ifndef FORMAL
// Random driver for the switch harness in the simulator
module tb_inv_switch_fv
  import gdt_pkg::*;
#(
  parameter bit          Release   = 1'b0,
  parameter int unsigned Switch    = 0,
  parameter bit          Override  = 1'b1,
  parameter int unsigned LoadLimit = 0
);

  localparam int unsigned NumPorts  = 3;
  localparam int unsigned SimCycles = 20000;

  logic                       clk;
  logic      [2:0]            in_valid;
  inv_flit_t [2:0]            in_flit;
  logic      [2:0]            out_ready;
  logic      [2:0][CountWidth-1:0] count_load;
  logic      [1:0]            mark_port;

  gdt_inv_switch_fv #(
    .Release  (Release),
    .Switch   (Switch),
    .Override (Override),
    .LoadLimit(LoadLimit)
  ) u_harness (
    .clk_i       (clk),
    .in_valid_i  (in_valid),
    .in_flit_i   (in_flit),
    .out_ready_i (out_ready),
    .count_load_i(count_load),
    .mark_port_i (mark_port)
  );

  // Valid and ready are drawn with a bias that changes every 500 cycles, so
  // there are long stretches of contention as well as idle ones
  int unsigned cycle;
  int unsigned valid_pct;
  int unsigned ready_pct;
  int unsigned contests [NumPorts];
  int unsigned weak_full [NumPorts];
  int unsigned marked;

  `include "gdt_fv_driver.svh"

  always @(negedge clk) begin
    if (cycle % 500 == 0) begin
      valid_pct = $urandom_range(90, 20);
      ready_pct = $urandom_range(90, 20);
    end
    for (int i = 0; i < NumPorts; i++) begin
      in_valid[i]      = chance(valid_pct);
      in_flit[i]       = inv_flit_t'({$urandom, $urandom, $urandom});
      in_flit[i].leaf  = leaf_id_t'($urandom_range(MaxLeaves - 1));
      out_ready[i]     = chance(ready_pct);
      if (cycle % 97 == 0) count_load[i] = CountWidth'($urandom);
    end
    mark_port = 2'($urandom_range(3));
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int o = 0; o < NumPorts; o++) begin
      if (u_harness.contest[o]) contests[o] <= contests[o] + 1;
      if (u_harness.weak_wins[o] &&
          u_harness.weak_lost_q[o] == (CountWidth + 1)'(u_harness.count_load[o])) begin
        weak_full[o] <= weak_full[o] + 1;
      end
    end
    if (u_harness.mark_leaves != '0) marked <= marked + 1;
  end

  initial begin
    cycle      = 0;
    marked     = 0;
    in_valid   = '0;
    in_flit    = '0;
    out_ready  = '0;
    count_load = '0;
    mark_port  = '0;
    for (int o = 0; o < NumPorts; o++) begin
      contests[o]  = 0;
      weak_full[o] = 0;
    end
    wait (cycle == SimCycles);
    for (int o = 0; o < NumPorts; o++) begin
      $display("output %0d: %0d competitions, %0d won by the weaker input after a full wait",
               o, contests[o], weak_full[o]);
      if (contests[o] == 0) $error("output %0d never saw a competition", o);
      if (weak_full[o] == 0) $error("output %0d never made its weaker input wait the full count", o);
    end
    if (marked == 0) $error("no marked flit left the switch");
    $display("TEST PASSED");
    $finish;
  end

endmodule
`endif
