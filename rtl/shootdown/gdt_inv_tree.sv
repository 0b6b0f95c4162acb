// Invalidation tree: Cfg.NumSwitches three-port switches joining the engine
// at the root to Cfg.NumLeaves leaves, placed from the package tree table.
// Every node has a down channel from its parent and an up channel to it,
// and each switch connects its own pair to its children's pairs by node
// number. Leaves always sink, so their down channels have no ready.
module gdt_inv_tree
  import gdt_pkg::*;
#(
  parameter gdt_cfg_t Cfg = ReleaseCfg
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the counter loads of the switches that exist are read here.
  input  ctrl_t                         ctrl_i,             // clamped counter loads
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                          root_down_valid_i,
  output logic                          root_down_ready_o,
  input  inv_flit_t                     root_down_flit_i,
  output logic                          root_up_valid_o,
  input  logic                          root_up_ready_i,
  output inv_flit_t                     root_up_flit_o,
  output logic      [Cfg.NumLeaves-1:0] leaf_valid_o,
  output inv_flit_t [Cfg.NumLeaves-1:0] leaf_flit_o,
  input  logic      [Cfg.NumLeaves-1:0] leaf_ack_valid_i,
  output logic      [Cfg.NumLeaves-1:0] leaf_ack_ready_o,
  input  inv_flit_t [Cfg.NumLeaves-1:0] leaf_ack_flit_i
);

  localparam int unsigned NumNodes = Cfg.NumLeaves + Cfg.NumSwitches;
  localparam int unsigned RootNode = Cfg.NumLeaves;

  // Table node numbers put switch s at MaxLeaves + s. Here the switches
  // follow the leaves directly, so no channel is left without a driver.
  function automatic int unsigned node_index(int unsigned node);
    return (node < MaxLeaves) ? node : Cfg.NumLeaves + node - MaxLeaves;
  endfunction

  logic      [NumNodes-1:0] down_valid;
  logic      [NumNodes-1:0] down_ready;
  inv_flit_t [NumNodes-1:0] down_flit;
  logic      [NumNodes-1:0] up_valid;
  logic      [NumNodes-1:0] up_ready;
  inv_flit_t [NumNodes-1:0] up_flit;

  // Root
  assign down_valid[RootNode] = root_down_valid_i;
  assign down_flit[RootNode]  = root_down_flit_i;
  assign root_down_ready_o    = down_ready[RootNode];
  assign root_up_valid_o      = up_valid[RootNode];
  assign root_up_flit_o       = up_flit[RootNode];
  assign up_ready[RootNode]   = root_up_ready_i;

  // Leaves
  for (genvar l = 0; l < Cfg.NumLeaves; l++) begin : g_leaf
    assign leaf_valid_o[l]     = down_valid[l];
    assign leaf_flit_o[l]      = down_flit[l];
    assign down_ready[l]       = 1'b1;
    assign up_valid[l]         = leaf_ack_valid_i[l];
    assign up_flit[l]          = leaf_ack_flit_i[l];
    assign leaf_ack_ready_o[l] = up_ready[l];
  end

  // Switches
  for (genvar s = 0; s < Cfg.NumSwitches; s++) begin : g_switch
    localparam int unsigned Self = Cfg.NumLeaves + s;
    localparam int unsigned Left = node_index(int'(Cfg.Tree.left_node[s]));
    localparam int unsigned Right = node_index(int'(Cfg.Tree.right_node[s]));

    gdt_inv_switch #(
      .LeftLeaves (Cfg.Tree.left_leaves[s]),
      .RightLeaves(Cfg.Tree.right_leaves[s]),
      .RatioParent(int'(Cfg.Tree.ratio_parent[s])),
      .RatioLeft  (int'(Cfg.Tree.ratio_left[s])),
      .RatioRight (int'(Cfg.Tree.ratio_right[s]))
    ) u_switch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .count_load_i (ctrl_i.count_load[s]),
      .down_valid_i (down_valid[Self]),
      .down_ready_o (down_ready[Self]),
      .down_flit_i  (down_flit[Self]),
      .up_valid_o   (up_valid[Self]),
      .up_ready_i   (up_ready[Self]),
      .up_flit_o    (up_flit[Self]),
      .left_valid_o (down_valid[Left]),
      .left_ready_i (down_ready[Left]),
      .left_flit_o  (down_flit[Left]),
      .left_valid_i (up_valid[Left]),
      .left_ready_o (up_ready[Left]),
      .left_flit_i  (up_flit[Left]),
      .right_valid_o(down_valid[Right]),
      .right_ready_i(down_ready[Right]),
      .right_flit_o (down_flit[Right]),
      .right_valid_i(up_valid[Right]),
      .right_ready_o(up_ready[Right]),
      .right_flit_i (up_flit[Right])
    );
  end

`ifndef SYNTHESIS
  // Table shape: the root reaches every leaf once, and a child list is the
  // union of its two subtrees
  logic [MaxLeaves-1:0] all_leaves;
  assign all_leaves = MaxLeaves'((1 << Cfg.NumLeaves) - 1);

  a_root_covers_leaves :
  assert property (@(posedge clk_i)
    (Cfg.Tree.left_leaves[0] | Cfg.Tree.right_leaves[0]) == all_leaves);

  for (genvar s = 0; s < Cfg.NumSwitches; s++) begin : g_table_check
    a_sides_disjoint :
    assert property (@(posedge clk_i) (Cfg.Tree.left_leaves[s] & Cfg.Tree.right_leaves[s]) == '0);
  end

  // Leaves never stall, and acks carry their own leaf number
  for (genvar l = 0; l < Cfg.NumLeaves; l++) begin : g_leaf_check
    a_ack_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      leaf_ack_valid_i[l] && leaf_ack_flit_i[l].kind == FlitAck |->
        int'(leaf_ack_flit_i[l].leaf) == l);
    a_ack_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      leaf_ack_valid_i[l] && !leaf_ack_ready_o[l] |=>
        leaf_ack_valid_i[l] && $stable(
      leaf_ack_flit_i[l]
    ));
  end

  a_root_down_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    root_down_valid_i && !root_down_ready_o |=>
      root_down_valid_i && $stable(
    root_down_flit_i
  ));
  a_reset_quiet :
  assert property (@(posedge clk_i)
    !rst_ni |-> !root_down_ready_o && !root_up_valid_o && leaf_valid_o == '0 &&
                leaf_ack_ready_o == '0);
`endif

endmodule
