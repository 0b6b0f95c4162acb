// Invalidation tree: broadcasts, frames and acks between the root and every
// leaf, checked per source and destination against a scoreboard
module tb_tree;
  import gdt_pkg::*;

  parameter bit Formal = 1'b0;

  localparam gdt_cfg_t Cfg       = Formal ? FormalCfg : ReleaseCfg;
  localparam int unsigned NumLeaves = Cfg.NumLeaves;
  localparam int unsigned RootTag   = 15;    // source tag of flits from the root
  localparam int unsigned EngineLeaf = 15;   // frames to this number climb to the root
  localparam int unsigned Watchdog  = 300;
  localparam int unsigned Phases    = 24;
  localparam int unsigned PhaseCycles = 500;

  logic clk;
  logic rst_n;

  ctrl_t     ctrl;
  logic      root_down_valid;
  logic      root_down_ready;
  inv_flit_t root_down_flit;
  logic      root_up_valid;
  logic      root_up_ready;
  inv_flit_t root_up_flit;
  logic      [NumLeaves-1:0] leaf_valid;
  inv_flit_t [NumLeaves-1:0] leaf_flit;
  logic      [NumLeaves-1:0] leaf_ack_valid;
  logic      [NumLeaves-1:0] leaf_ack_ready;
  inv_flit_t [NumLeaves-1:0] leaf_ack_flit;

  gdt_inv_tree #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .ctrl_i           (ctrl),
    .root_down_valid_i(root_down_valid),
    .root_down_ready_o(root_down_ready),
    .root_down_flit_i (root_down_flit),
    .root_up_valid_o  (root_up_valid),
    .root_up_ready_i  (root_up_ready),
    .root_up_flit_o   (root_up_flit),
    .leaf_valid_o     (leaf_valid),
    .leaf_flit_o      (leaf_flit),
    .leaf_ack_valid_i (leaf_ack_valid),
    .leaf_ack_ready_o (leaf_ack_ready),
    .leaf_ack_flit_i  (leaf_ack_flit)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // Leaf depths from the node table, walked from the root
  int unsigned depth [NumLeaves];

  function automatic void walk_table();
    int unsigned node_q [$];
    int unsigned level_q [$];
    node_q.push_back(MaxLeaves);
    level_q.push_back(0);
    while (node_q.size() != 0) begin
      int unsigned node;
      int unsigned level;
      int unsigned s;
      node  = node_q.pop_front();
      level = level_q.pop_front();
      if (node < MaxLeaves) begin
        depth[node] = level;
      end else begin
        s = node - MaxLeaves;
        node_q.push_back(int'(Cfg.Tree.left_node[s]));
        level_q.push_back(level + 1);
        node_q.push_back(int'(Cfg.Tree.right_node[s]));
        level_q.push_back(level + 1);
      end
    end
  endfunction

  // Stimulus
  int unsigned serial;
  int unsigned root_send_pct;
  int unsigned leaf_send_pct;
  int unsigned up_ready_pct;
  bit          drain;
  bit          quiet;
  logic                 root_taken;
  logic [NumLeaves-1:0] leaf_taken;

  function automatic inv_flit_t make_flit(int unsigned src, flit_kind_e kind, int unsigned leaf);
    inv_flit_t flit;
    flit            = '0;
    flit.kind       = kind;
    flit.leaf       = leaf_id_t'(leaf);
    flit.last       = 1'($urandom);
    flit.epoch      = epoch_t'($urandom);
    flit.scope.kind = scope_kind_e'($urandom_range(0, 6));
    flit.scope.asid = asid_t'($urandom);
    flit.scope.vpn  = {4'(src), 32'(serial)};
    serial++;
    return flit;
  endfunction

  always @(posedge clk) begin
    root_taken <= root_down_valid && root_down_ready;
    leaf_taken <= leaf_ack_valid & leaf_ack_ready;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      root_down_valid = 1'b0;
      leaf_ack_valid  = '0;
    end else if (!quiet) begin
      if (!root_down_valid || root_taken) begin
        root_down_valid = !drain && ($urandom_range(0, 99) < root_send_pct);
        if (root_down_valid) begin
          if ($urandom_range(0, 99) < 75) root_down_flit = make_flit(RootTag, FlitScope, 0);
          else root_down_flit = make_flit(RootTag, FlitFrame, $urandom_range(0, NumLeaves - 1));
        end
      end
      for (int unsigned l = 0; l < NumLeaves; l++) begin
        if (!leaf_ack_valid[l] || leaf_taken[l]) begin
          leaf_ack_valid[l] = !drain && ($urandom_range(0, 99) < leaf_send_pct);
          if (leaf_ack_valid[l]) begin
            case ($urandom_range(0, 3))
              0, 1: leaf_ack_flit[l] = make_flit(l, FlitAck, l);
              2:    leaf_ack_flit[l] = make_flit(l, FlitFrame, $urandom_range(0, NumLeaves - 1));
              default: leaf_ack_flit[l] = make_flit(l, FlitFrame, EngineLeaf);
            endcase
          end
        end
      end
    end
    root_up_ready = drain || quiet || ($urandom_range(0, 99) < up_ready_pct);
  end

  // Scoreboard
  // to_leaf[l][src] and to_root[src] hold what each source still owes there,
  // in order. Sources are leaves or RootTag.
  inv_flit_t   to_leaf [NumLeaves][16][$];
  inv_flit_t   to_root [16][$];
  int unsigned idle_cycles;
  int unsigned delivered;
  int unsigned scopes_seen;

  task automatic clear_model();
    for (int unsigned s = 0; s < 16; s++) begin
      to_root[s].delete();
      for (int unsigned l = 0; l < NumLeaves; l++) to_leaf[l][s].delete();
    end
  endtask

  function automatic void expect_at_leaf(int unsigned leaf, inv_flit_t flit);
    to_leaf[leaf][int'(flit.scope.vpn[35:32])].push_back(flit);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_model();
    end else begin
      idle_cycles++;

      // deliveries
      for (int unsigned l = 0; l < NumLeaves; l++) begin
        if (leaf_valid[l]) begin
          int unsigned src;
          src = int'(leaf_flit[l].scope.vpn[35:32]);
          if (to_leaf[l][src].size() == 0) begin
            fail($sformatf("leaf %0d: unexpected flit %h", l, leaf_flit[l]));
          end else begin
            inv_flit_t want;
            want = to_leaf[l][src].pop_front();
            if (leaf_flit[l] !== want) begin
              fail($sformatf("leaf %0d from %0d: got %h, expected %h", l, src, leaf_flit[l], want));
            end
          end
          if (leaf_flit[l].kind == FlitScope) scopes_seen++;
          delivered++;
          idle_cycles = 0;
        end
      end
      if (root_up_valid && root_up_ready) begin
        int unsigned src;
        src = int'(root_up_flit.scope.vpn[35:32]);
        if (to_root[src].size() == 0) begin
          fail($sformatf("root: unexpected flit %h", root_up_flit));
        end else begin
          inv_flit_t want;
          want = to_root[src].pop_front();
          if (root_up_flit !== want) begin
            fail($sformatf("root from %0d: got %h, expected %h", src, root_up_flit, want));
          end
        end
        delivered++;
        idle_cycles = 0;
      end

      // injections
      if (root_down_valid && root_down_ready) begin
        if (root_down_flit.kind == FlitScope) begin
          for (int unsigned l = 0; l < NumLeaves; l++) expect_at_leaf(l, root_down_flit);
        end else begin
          expect_at_leaf(int'(root_down_flit.leaf), root_down_flit);
        end
      end
      for (int unsigned l = 0; l < NumLeaves; l++) begin
        if (leaf_ack_valid[l] && leaf_ack_ready[l]) begin
          inv_flit_t flit;
          flit = leaf_ack_flit[l];
          if (flit.kind == FlitFrame && int'(flit.leaf) < NumLeaves && int'(flit.leaf) != l) begin
            expect_at_leaf(int'(flit.leaf), flit);
          end else begin
            to_root[l].push_back(flit);
          end
        end
      end

      if (idle_cycles > Watchdog && !drain && !quiet) begin
        $fatal(1, "watchdog: nothing delivered for %0d cycles", idle_cycles);
      end
    end
  end

  // Broadcast latency into an idle tree equals each leaf's depth
  task automatic check_depths();
    int unsigned seen [NumLeaves];
    int unsigned cycle;
    quiet = 1;
    repeat (Watchdog) @(posedge clk);
    @(negedge clk);
    root_down_valid = 1'b1;
    root_down_flit  = make_flit(RootTag, FlitScope, 0);
    @(negedge clk);
    if (!root_taken) fail("idle root refused a flit");
    root_down_valid = 1'b0;
    for (int unsigned l = 0; l < NumLeaves; l++) seen[l] = 0;
    for (cycle = 1; cycle <= 8; cycle++) begin
      for (int unsigned l = 0; l < NumLeaves; l++) begin
        if (leaf_valid[l]) seen[l] = cycle;
      end
      @(negedge clk);
    end
    for (int unsigned l = 0; l < NumLeaves; l++) begin
      $display("leaf %0d: depth %0d, broadcast after %0d cycles", l, depth[l], seen[l]);
      if (seen[l] != depth[l]) fail($sformatf("leaf %0d reached after %0d cycles, depth %0d",
                                              l, seen[l], depth[l]));
      if (int'(Cfg.Tree.leaf_depth[l]) != depth[l]) begin
        fail($sformatf("leaf %0d: table depth %0d, walked depth %0d", l,
                       Cfg.Tree.leaf_depth[l], depth[l]));
      end
    end
    quiet = 0;
  endtask

  function automatic void set_loads(bit override);
    ctrl = '0;
    for (int unsigned s = 0; s < MaxSwitches; s++) begin
      ctrl.count_load[s][0] = Cfg.Tree.load_parent_out[s];
      ctrl.count_load[s][1] = Cfg.Tree.load_left_out[s];
      ctrl.count_load[s][2] = Cfg.Tree.load_right_out[s];
      if (override) begin
        for (int unsigned o = 0; o < 3; o++) begin
          ctrl.count_load[s][o] = CountWidth'($urandom_range(1, 2 * ctrl.count_load[s][o] + 1));
        end
      end
    end
  endfunction

  initial begin
    bit mid_reset;
    mid_reset = $test$plusargs("RESET");
    walk_table();
    set_loads(0);
    errors          = 0;
    serial          = 0;
    delivered       = 0;
    scopes_seen     = 0;
    idle_cycles     = 0;
    drain           = 0;
    quiet           = 0;
    root_send_pct   = 0;
    leaf_send_pct   = 0;
    up_ready_pct    = 100;
    root_down_valid = 1'b0;
    root_down_flit  = '0;
    leaf_ack_valid  = '0;
    leaf_ack_flit   = '0;
    root_up_ready   = 1'b0;
    // a falling edge, so the asynchronous reset acts whatever the start state
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    check_depths();
    for (int unsigned p = 0; p < Phases; p++) begin
      @(negedge clk);
      set_loads(p % 3 == 2);
      root_send_pct = (p % 4 == 0) ? 100 : $urandom_range(10, 100);
      leaf_send_pct = (p % 4 == 1) ? 100 : $urandom_range(2, 60);
      up_ready_pct  = (p % 2 == 0) ? 100 : $urandom_range(30, 100);
      repeat (PhaseCycles) @(posedge clk);
      if (mid_reset && p % 6 == 3) begin
        #2 rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #1 rst_n = 1'b1;
      end
    end

    drain = 1;
    repeat (Watchdog) @(posedge clk);
    for (int unsigned s = 0; s < 16; s++) begin
      if (to_root[s].size() != 0) fail($sformatf("%0d flits from %0d never reached the root",
                                                 to_root[s].size(), s));
      for (int unsigned l = 0; l < NumLeaves; l++) begin
        if (to_leaf[l][s].size() != 0) begin
          fail($sformatf("%0d flits from %0d never reached leaf %0d", to_leaf[l][s].size(), s, l));
        end
      end
    end
    $display("%0d leaves, %0d flits delivered, %0d scope copies", NumLeaves, delivered, scopes_seen);
    if (scopes_seen < 1000 * NumLeaves) fail("too few broadcasts");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
