// Two fabric ports back to back over in-order links, each with a model of its
// tree side (local scopes, group acks, and an engine with one credit)
`timescale 1ns / 1ps
module tb_fabric;
  import gdt_pkg::*;

  localparam gdt_cfg_t    Cfg        = ReleaseCfg;
  localparam int unsigned NumCores   = Cfg.NumCores;
  localparam int unsigned FabricLeaf = leaf_fabric(Cfg);
  localparam int unsigned Entries    = 8;
  localparam int unsigned Watchdog   = 20000;

  localparam logic [ClusterIdWidth-1:0] Id [2] = '{4'd2, 4'd5};

  logic clk;
  logic rst_n [2];

  ctrl_t                     ctrl [2];
  logic                      inv_valid [2];
  inv_flit_t                 inv_flit [2];
  logic                      up_valid [2];
  logic                      up_ready [2];
  inv_flit_t                 up_flit [2];
  logic                      room [2];
  logic [NumCores-1:0]       pending [2];
  logic                      tx_valid [2];
  logic                      tx_ready [2];
  logic [FabricWidth-1:0]    tx_data [2];
  logic                      rx_valid [2];
  logic                      rx_ready [2];
  logic [FabricWidth-1:0]    rx_data [2];
  logic [NumClusters-1:0]    synced [2];
  logic [TagWidth:0]         outstanding [2];
  logic                      malformed [2];

  // Each port runs on the port reset that its shootdown unit builds from rst_n
  for (genvar i = 0; i < 2; i++) begin : g_port
    logic port_rst_n;

    gdt_rst_port u_port_rst (
      .clk_i (clk),
      .rst_ni(rst_n[i]),
      .rst_no(port_rst_n)
    );

    gdt_fabric_port #(
      .Cfg         (Cfg),
      .TableEntries(Entries)
    ) u_port (
      .clk_i          (clk),
      .rst_ni         (port_rst_n),
      .cluster_id_i   (Id[i]),
      .ctrl_i         (ctrl[i]),
      .inv_valid_i    (inv_valid[i]),
      .inv_flit_i     (inv_flit[i]),
      .ack_valid_o    (up_valid[i]),
      .ack_ready_i    (up_ready[i]),
      .ack_flit_o     (up_flit[i]),
      .bcast_room_o   (room[i]),
      .bcast_pending_o(pending[i]),
      .tx_valid_o     (tx_valid[i]),
      .tx_ready_i     (tx_ready[i]),
      .tx_data_o      (tx_data[i]),
      .rx_valid_i     (rx_valid[i]),
      .rx_ready_o     (rx_ready[i]),
      .rx_data_i      (rx_data[i]),
      .synced_o       (synced[i]),
      .outstanding_o  (outstanding[i]),
      .err_malformed_o(malformed[i])
    );
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors;
  longint      cycle;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // Knobs
  int unsigned scope_pct;       // chance per cycle of a local scope at each port
  int unsigned link_ready_pct;  // chance a link takes a flit
  int unsigned engine_delay;    // cycles the engine model takes to apply a remote request
  bit          quiet_links;     // hold both links (for injection)

  // ---------------------------------------------------------------------------
  // Links: tx of one port to rx of the other, in order, with random stalls
  // ---------------------------------------------------------------------------
  logic [FabricWidth-1:0] link [2][$];     // [destination]
  int unsigned            malformed_seen [2];

  always @(negedge clk) begin
    for (int i = 0; i < 2; i++) begin
      tx_ready[i] = !quiet_links && ($urandom_range(0, 99) < link_ready_pct);
      rx_valid[i] = link[i].size() != 0 && !quiet_links;
      rx_data[i]  = rx_valid[i] ? link[i][0] : '0;
    end
  end

  // A flit is taken whenever valid and ready meet at an edge, also at the
  // edges after the reset of its port fell
  always @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      if (tx_valid[i] && tx_ready[i]) link[1-i].push_back(tx_data[i]);
      if (rx_valid[i] && rx_ready[i]) void'(link[i].pop_front());
      if (malformed[i] && rst_n[i]) malformed_seen[i]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Tree side: local scopes, remote requests applied by an engine model
  // ---------------------------------------------------------------------------
  inv_flit_t   down_q [2][$];
  epoch_t      epoch [2];
  bit          credit_out [2];           // a remote request is with the engine model
  int unsigned apply_wait [2];
  scope_t      remote_scope [2];
  int unsigned serial;
  int unsigned group_acks [2];
  bit          ack_owed [2];             // the engine keeps one group in the tree
  int unsigned groups_sent [2];

  // applied[i][vpn] = cycle port i's engine applied the remote scope
  longint      applied [2][vpn_t];
  longint      broadcast_at [2][vpn_t];  // local scopes sent down at port i while broadcasting
  longint      reset_at [2];

  function automatic scope_t make_scope(int i, int core);
    scope_t scope;
    scope      = '0;
    scope.kind = scope_kind_e'($urandom_range(0, 6));
    scope.virt = scope.kind inside {ScopeVmid, ScopeVmidAddr, ScopeGpa};
    scope.asid = asid_t'($urandom);
    scope.vmid = vmid_t'($urandom);
    scope.vpn  = {2'(i), 4'(core), 32'(serial)};
    serial++;
    return scope;
  endfunction

  task automatic local_scope(int i, int core);
    inv_flit_t flit;
    flit       = '0;
    flit.kind  = FlitScope;
    flit.leaf  = leaf_id_t'(core);
    flit.last  = 1'b1;
    flit.scope = make_scope(i, core);
    down_q[i].push_back(flit);
  endtask

  always @(negedge clk) begin
    for (int i = 0; i < 2; i++) begin
      inv_valid[i] = 1'b0;
      inv_flit[i]  = '0;
      up_ready[i]  = rst_n[i] && ($urandom_range(0, 99) < 80);
      if (!rst_n[i]) continue;

      // the engine only launches local scopes with room in the table
      if (down_q[i].size() == 0 && room[i] && $urandom_range(0, 99) < scope_pct) begin
        local_scope(i, $urandom_range(0, NumCores - 1));
      end
      if (credit_out[i] && apply_wait[i] != 0) begin
        apply_wait[i]--;
        if (apply_wait[i] == 0) begin
          inv_flit_t flit;
          flit       = '0;
          flit.kind  = FlitScope;
          flit.leaf  = leaf_id_t'(FabricLeaf);
          flit.last  = 1'b1;
          flit.scope = remote_scope[i];
          down_q[i].push_back(flit);
          flit       = '0;
          flit.kind  = FlitFrame;
          flit.leaf  = leaf_id_t'(FabricLeaf);
          down_q[i].push_back(flit);
        end
      end
      if (down_q[i].size() != 0 && !ack_owed[i]) begin
        inv_valid[i] = 1'b1;
        inv_flit[i]  = down_q[i].pop_front();
        if (inv_flit[i].kind == FlitScope) begin
          epoch[i]           = epoch[i] + 1'b1;
          inv_flit[i].epoch  = epoch[i];
          groups_sent[i]++;
          ack_owed[i] = 1;
          if (int'(inv_flit[i].leaf) < NumCores && ctrl[i].broadcast) begin
            broadcast_at[i][inv_flit[i].scope.vpn] = cycle;
          end
        end else begin
          credit_out[i] = 0;
        end
      end
    end
  end

  always @(posedge clk) begin
    cycle++;
    for (int i = 0; i < 2; i++) begin
      if (!rst_n[i]) continue;
      if (up_valid[i] && up_ready[i]) begin
        if (up_flit[i].kind == FlitAck) begin
          if (!ack_owed[i]) fail($sformatf("port %0d acknowledged with no group", i));
          ack_owed[i] = 0;
          group_acks[i]++;
        end else if (up_flit[i].kind == FlitFrame) begin
          if (credit_out[i]) fail($sformatf("port %0d sent a remote request without the credit", i));
          credit_out[i]   = 1;
          apply_wait[i]   = 1 + $urandom_range(0, engine_delay);
          remote_scope[i] = up_flit[i].scope;
          applied[i][up_flit[i].scope.vpn] = cycle;
          if (!broadcast_at[1-i].exists(up_flit[i].scope.vpn)) begin
            fail($sformatf("port %0d applied a scope the other port never broadcast", i));
          end
        end else begin
          fail("scope flit up the tree");
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table checks: an entry frees only after the other cluster applied it
  // ---------------------------------------------------------------------------
  for (genvar i = 0; i < 2; i++) begin : g_check
    for (genvar e = 0; e < Entries; e++) begin : g_entry
      logic was_valid;
      vpn_t was_vpn;
      always @(posedge clk) begin
        if (rst_n[i] && was_valid && !g_port[i].u_port.u_table.entry_valid_q[e] &&
            ctrl[i].cluster_mask[Id[1-i]]) begin
          if (!applied[1-i].exists(was_vpn) || applied[1-i][was_vpn] < broadcast_at[i][was_vpn]) begin
            fail($sformatf("port %0d counted an acknowledgment for %h before the peer applied it",
                           i, was_vpn));
          end
        end
        was_valid <= rst_n[i] && g_port[i].u_port.u_table.entry_valid_q[e];
        was_vpn   <= g_port[i].u_port.u_table.entry_scope_q[e].vpn;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------
  // The tree side is reset with the port
  function automatic void reset_tree_side(int i);
    inv_valid[i]  = 1'b0;
    inv_flit[i]   = '0;
    up_ready[i]   = 1'b0;
    down_q[i].delete();
    credit_out[i] = 0;
    ack_owed[i]   = 0;
    epoch[i]      = '0;
    reset_at[i]   = cycle;
  endfunction

  // The reset falls between a falling and the next rising edge. The fabric
  // outputs must hold until that rising edge and be low from the third rising
  // edge after the fall until the reset ends. With `now` set the caller has
  // just passed a falling edge.
  realtime last_negedge;

  always @(negedge clk) last_negedge = $realtime;

  task automatic reset_port(int i, bit now = 0);
    realtime                edge_time;
    logic                   held_valid;
    logic                   held_ready;
    logic [FabricWidth-1:0] held_data;
    realtime                falling_edge;
    if (!now) @(negedge clk);
    falling_edge = now ? last_negedge : $realtime;
    edge_time = falling_edge + 5ns;
    #(falling_edge + 0.5ns * $urandom_range(9, 1) - $realtime);
    held_valid = tx_valid[i];
    held_ready = rx_ready[i];
    held_data  = tx_data[i];
    rst_n[i]   = 1'b0;
    reset_tree_side(i);

    fork
      @(posedge clk);
      forever begin
        #0.25ns;
        if ($realtime < edge_time && (tx_valid[i] !== held_valid || rx_ready[i] !== held_ready ||
                                      tx_data[i] !== held_data)) begin
          fail($sformatf("port %0d: fabric outputs changed after its reset fell, before the edge",
                         i));
          held_valid = tx_valid[i];
          held_ready = rx_ready[i];
          held_data  = tx_data[i];
        end
      end
    join_any
    disable fork;

    repeat (2) @(posedge clk);
    repeat (21) begin
      #1ns;
      if (tx_valid[i] !== 1'b0 || rx_ready[i] !== 1'b0) begin
        fail($sformatf("port %0d: tx valid %b rx ready %b from the third edge in reset", i,
                       tx_valid[i], rx_ready[i]));
        break;
      end
    end
    rst_n[i] = 1'b1;
  endtask

  // Reset of a port while it offers a flit and takes one
  task automatic reset_in_transfer(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int i;
      bit found;
      i              = round % 2;
      scope_pct      = 60;
      link_ready_pct = $urandom_range(30, 70);
      repeat ($urandom_range(50, 300)) @(posedge clk);
      found = 0;
      for (int n = 0; n < 2000 && !found; n++) begin
        @(negedge clk);
        #0.1ns;
        found = tx_valid[i] && rx_valid[i] && rx_ready[i];
      end
      if (!found) fail($sformatf("port %0d never offered a flit while taking one", i));
      else reset_port(i, 1);
      repeat ($urandom_range(0, 40)) @(posedge clk);
    end
    scope_pct      = 0;
    link_ready_pct = 90;
    settle();
  endtask

  task automatic wait_synced();
    for (int n = 0; n < 200; n++) begin
      if (synced[0] == (NumClusters'(1) << Id[1]) && synced[1] == (NumClusters'(1) << Id[0])) begin
        return;
      end
      @(posedge clk);
    end
    fail("the reset notices were not answered");
  endtask

  // A reset falling in mid-cycle while the port offers a flit that its link
  // holds back, with nothing on its receive lines. tx valid and rx ready must
  // stay high through the first edge after the fall and be low from the
  // second.
  localparam realtime MidCycle[6] = '{2ns, 3ns, 4ns, 6ns, 7ns, 8ns};

  task automatic reset_edge(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int      i;
      bit      found;
      realtime fall_delay;
      i          = round % 2;
      fall_delay = MidCycle[(round/2)%6];
      wait_synced();
      quiet_links = 1;
      @(negedge clk);
      local_scope(i, round % NumCores);
      found = 0;
      for (int n = 0; n < 50 && !found; n++) begin
        @(posedge clk);
        #0.5ns;
        found = tx_valid[i] === 1'b1 && rx_ready[i] === 1'b1;
      end
      if (!found) begin
        fail($sformatf("port %0d never offered its broadcast", i));
      end else begin
        #(fall_delay - 0.5ns);
        rst_n[i] = 1'b0;
        reset_tree_side(i);
        @(posedge clk);
        #1ns;
        if (tx_valid[i] !== 1'b1 || rx_ready[i] !== 1'b1) begin
          fail($sformatf({"port %0d: tx valid %b rx ready %b after the first edge after its reset ",
                          "fell %0.1f ns into the cycle, expected both high"}, i, tx_valid[i],
                         rx_ready[i], fall_delay / 1ns));
        end
        @(posedge clk);
        #1ns;
        if (tx_valid[i] !== 1'b0 || rx_ready[i] !== 1'b0) begin
          fail($sformatf({"port %0d: tx valid %b rx ready %b after the second edge after its ",
                          "reset fell, expected both low"}, i, tx_valid[i], rx_ready[i]));
        end
        @(posedge clk);
        #1ns;
        rst_n[i] = 1'b1;
      end
      quiet_links = 0;
    end

    // traffic after the resets
    scope_pct = 30;
    repeat (300) @(posedge clk);
    scope_pct = 0;
    settle();
  endtask

  // The reset of a port released just after an edge and asserted again
  // within the next cycle, at positions across it. The port has started, so
  // rx ready is high at the first edge after the fall. Both outputs are low
  // from the second edge after the fall, or the third for a fall in the last
  // nanosecond before the first.
  localparam realtime AfterStart[8] = '{0.2ns, 1ns, 2.5ns, 4ns, 6ns, 7.5ns, 9ns, 9.9ns};

  task automatic reset_after_start(int rounds);
    scope_pct      = 30;
    link_ready_pct = 70;
    for (int round = 0; round < rounds; round++) begin
      int      i;
      realtime fall_delay;
      bit      late;
      i          = round % 2;
      fall_delay = AfterStart[(round/2)%8];
      late       = fall_delay > 9ns;
      repeat ($urandom_range(20, 60)) @(posedge clk);

      // three edges in reset, so the port reset has acted
      @(negedge clk);
      #1ns;
      rst_n[i] = 1'b0;
      reset_tree_side(i);
      repeat (3) @(posedge clk);

      // The unit's reset is the cluster's synchronized reset, so it rises
      // just after an edge.
      @(posedge clk);
      #0.1ns;
      rst_n[i] = 1'b1;
      #(fall_delay - 0.1ns);
      rst_n[i] = 1'b0;
      reset_tree_side(i);

      @(posedge clk);
      #1ns;
      if (rx_ready[i] !== 1'b1) begin
        fail($sformatf("port %0d: rx ready low after the first edge after a fall %0.1f ns %s", i,
                       fall_delay / 1ns, "after the start"));
      end
      @(posedge clk);
      #1ns;
      if (!late && (tx_valid[i] !== 1'b0 || rx_ready[i] !== 1'b0)) begin
        fail($sformatf({"port %0d: tx valid %b rx ready %b after the second edge after a fall ",
                        "%0.1f ns after the start"}, i, tx_valid[i], rx_ready[i], fall_delay / 1ns));
      end
      @(posedge clk);
      #1ns;
      if (tx_valid[i] !== 1'b0 || rx_ready[i] !== 1'b0) begin
        fail($sformatf({"port %0d: tx valid %b rx ready %b after the third edge after a fall ",
                        "%0.1f ns after the start"}, i, tx_valid[i], rx_ready[i], fall_delay / 1ns));
      end
      repeat (2) @(posedge clk);
      #1ns;
      rst_n[i] = 1'b1;
    end
    scope_pct      = 0;
    link_ready_pct = 90;
    settle();
  endtask

  task automatic settle(int unsigned limit = Watchdog);
    int unsigned guard;
    guard = 0;
    while (guard < limit && (outstanding[0] != 0 || outstanding[1] != 0 || credit_out[0] ||
                             credit_out[1] || link[0].size() != 0 || link[1].size() != 0 ||
                             down_q[0].size() != 0 || down_q[1].size() != 0 ||
                             tx_valid[0] || tx_valid[1] ||
                             g_port[0].u_port.ring_count_q != 0 ||
                             g_port[1].u_port.ring_count_q != 0)) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= limit) fail("the ports did not settle");
    repeat (5) @(posedge clk);
  endtask

  task automatic check_settled();
    for (int i = 0; i < 2; i++) begin
      vpn_t vpn;
      if (pending[i] != '0) fail($sformatf("port %0d still reports pending broadcasts", i));
      if (synced[i] != (NumClusters'(1) << Id[1-i])) begin
        fail($sformatf("port %0d synced %h", i, synced[i]));
      end

      // fences of a cluster that was reset afterwards are gone with it
      if (broadcast_at[i].first(vpn)) begin
        do begin
          if (broadcast_at[i][vpn] > reset_at[i] + 1 &&
              (!applied[1-i].exists(vpn) || applied[1-i][vpn] < broadcast_at[i][vpn])) begin
            fail($sformatf("broadcast %h of port %0d never applied by the other port", vpn, i));
          end
        end while (broadcast_at[i].next(vpn));
      end
    end
  endtask

  // A flit that the receiver must drop with the error bit
  task automatic inject_malformed(int i);
    fabric_flit_t flits [$];
    fabric_flit_t flit;
    int unsigned  count_before;
    int           src;
    src = Id[1-i];

    flit = '0; flit.kind = fabric_kind_e'(4'd0); flit.destination = Id[i]; flit.source = src;
    flits.push_back(flit);
    flit = '0; flit.kind = fabric_kind_e'(4'd9); flit.destination = Id[i]; flit.source = src;
    flits.push_back(flit);
    flit = '0; flit.kind = FabNotice; flit.destination = Id[i] + 1; flit.source = src;
    flits.push_back(flit);
    flit = '0; flit.kind = FabAck; flit.destination = Id[i]; flit.source = src; flit.tag = 3;
    flits.push_back(flit);
    flit = '0; flit.kind = FabAddress; flit.destination = Id[i]; flit.source = src; flit.tag = 1;
    flits.push_back(flit);
    flit = '0; flit.kind = FabAnswer; flit.destination = Id[i]; flit.source = src;
    flits.push_back(flit);
    flit = '0; flit.kind = FabNotice; flit.destination = Id[i]; flit.source = src; flit.body = 1;
    flits.push_back(flit);
    flit = '0; flit.kind = FabAck; flit.destination = Id[i]; flit.source = Id[i];
    flits.push_back(flit);

    count_before = malformed_seen[i];
    foreach (flits[k]) link[i].push_back(flits[k]);
    repeat (4 * flits.size() + 20) @(posedge clk);
    if (malformed_seen[i] - count_before != flits.size()) begin
      fail($sformatf("port %0d flagged %0d of %0d malformed flits", i, malformed_seen[i] - count_before,
                     flits.size()));
    end
  endtask

  // A request whose two flits are split by a flit that names the same source
  // but another destination. That flit is malformed for its destination
  // alone, so the header keeps waiting, and the request is applied and
  // acknowledged. The acknowledgment is taken off the link before the other
  // port sees it, because that port never sent the request.
  task automatic inject_split_request(int i);
    fabric_flit_t    flit;
    fabric_header_t  head;
    fabric_address_t addr;
    scope_t          scope;
    int unsigned     count_before;
    bit              acked;
    int              src;
    src   = Id[1-i];
    scope = make_scope(1 - i, 0);

    head            = '0;
    head.scope_kind = scope.kind;
    head.virt       = scope.virt;
    head.vmid       = scope.vmid;
    head.asid       = scope.asid;
    addr            = '0;
    addr.vpn        = scope.vpn;
    broadcast_at[1-i][scope.vpn] = cycle;
    count_before = malformed_seen[i];

    flit = '0; flit.kind = FabHeader; flit.destination = Id[i]; flit.source = src; flit.tag = 2;
    flit.body = head;
    link[i].push_back(flit);
    flit = '0; flit.kind = FabAck; flit.destination = Id[i] + 1; flit.source = src; flit.tag = 5;
    link[i].push_back(flit);
    flit = '0; flit.kind = FabAddress; flit.destination = Id[i]; flit.source = src; flit.tag = 2;
    flit.body = addr;
    link[i].push_back(flit);

    acked = 0;
    for (int n = 0; n < 400 && !acked; n++) begin
      @(posedge clk);
      #1;
      for (int k = 0; k < link[1-i].size(); k++) begin
        flit = fabric_flit_t'(link[1-i][k]);
        if (flit.kind == FabAck && flit.source == Id[i] && flit.destination == src &&
            flit.tag == 2) begin
          link[1-i].delete(k);
          acked = 1;
          break;
        end
      end
    end
    if (!acked) fail($sformatf("port %0d never acknowledged the split request", i));
    if (!applied[i].exists(scope.vpn)) fail($sformatf("port %0d did not apply the split request", i));
    if (malformed_seen[i] - count_before != 1) begin
      fail($sformatf("port %0d flagged %0d flits of a split request, expected 1", i,
                     malformed_seen[i] - count_before));
    end
  endtask

  task automatic start_links();
    for (int i = 0; i < 2; i++) begin
      ctrl[i]              = '0;
      ctrl[i].broadcast    = 1'b1;
      ctrl[i].cluster_mask = (NumClusters'(1) << Id[0]) | (NumClusters'(1) << Id[1]);
    end
  endtask

  if (1) begin : g_trace
    always @(posedge clk) begin
      for (int i = 0; i < 2; i++) begin
        if ($test$plusargs("TRACE") && rx_valid[i] && rx_ready[i]) begin
          $display("%0d: port %0d rx k%0d %0d->%0d tag %0d body %h", cycle, i,
                   rx_data[i][63:60], rx_data[i][55:52], rx_data[i][59:56],
                   rx_data[i][51:48], rx_data[i][47:0]);
        end
        if ($test$plusargs("TRACE") && !rst_n[i]) $display("%0d: port %0d in reset", cycle, i);
        if ($test$plusargs("TRACE") && inv_valid[i]) begin
          $display("%0d: port %0d tree %s leaf %0d vpn %h", cycle, i, inv_flit[i].kind.name(),
                   inv_flit[i].leaf, inv_flit[i].scope.vpn);
        end
        if ($test$plusargs("TRACE") && tx_valid[i] && tx_ready[i]) begin
          $display("%0d: port %0d tx k%0d %0d->%0d tag %0d body %h", cycle, i,
                   tx_data[i][63:60], tx_data[i][55:52], tx_data[i][59:56],
                   tx_data[i][51:48], tx_data[i][47:0]);
        end
      end
    end
  end

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    errors         = 0;
    cycle          = 0;
    serial         = 0;
    scope_pct      = 0;
    link_ready_pct = 90;
    engine_delay   = 20;
    quiet_links    = 0;
    for (int i = 0; i < 2; i++) begin
      ctrl[i]           = '0;
      epoch[i]          = '0;
      credit_out[i]     = 0;
      ack_owed[i]       = 0;
      apply_wait[i]     = 0;
      malformed_seen[i] = 0;
      group_acks[i]     = 0;
      groups_sent[i]    = 0;
      reset_at[i]       = 0;
      rst_n[i]          = 1'b0;
    end

    // at power-up the outputs are low from the second edge
    repeat (2) @(posedge clk);
    #1;
    for (int i = 0; i < 2; i++) begin
      if (tx_valid[i] !== 1'b0 || rx_ready[i] !== 1'b0) begin
        fail($sformatf("port %0d: tx valid %b rx ready %b from the second edge after power-up", i,
                       tx_valid[i], rx_ready[i]));
      end
    end
    @(posedge clk);

    // The fabric is reset with the chip, so what the ports showed from their
    // power-up state is dropped
    link[0].delete();
    link[1].delete();
    #1 rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;
    start_links();
    repeat (40) @(posedge clk);
    if (synced[0] != (NumClusters'(1) << Id[1]) || synced[1] != (NumClusters'(1) << Id[0])) begin
      fail("the reset notices were not answered");
    end

    case (test)
      // both ports broadcast in the same cycle, then in every cycle
      "same_cycle": begin
        for (int k = 0; k < 20; k++) begin
          @(negedge clk);
          #1;
          if (room[0] && room[1] && down_q[0].size() == 0 && down_q[1].size() == 0) begin
            local_scope(0, k % NumCores);
            local_scope(1, (k + 1) % NumCores);
          end
          repeat (3) @(posedge clk);
        end
        scope_pct = 100;
        repeat (2000) @(posedge clk);
        scope_pct = 0;
        settle();
      end

      // reset one cluster with fences outstanding both ways
      "reset": begin
        for (int round = 0; round < 8; round++) begin
          scope_pct      = 60;
          link_ready_pct = $urandom_range(30, 95);
          repeat ($urandom_range(50, 400)) @(posedge clk);
          reset_port(round % 2);
          repeat ($urandom_range(0, 40)) @(posedge clk);
        end
        scope_pct      = 0;
        link_ready_pct = 90;
        settle();
      end

      "reset_transfer": reset_in_transfer(16);

      "reset_edge": reset_edge(12);

      "reset_after_start": reset_after_start(16);

      "malformed": begin
        scope_pct = 30;
        repeat (500) @(posedge clk);
        scope_pct = 0;
        settle();
        inject_malformed(1);
        inject_malformed(0);
        scope_pct = 30;
        repeat (500) @(posedge clk);
        scope_pct = 0;
        settle();
      end

      "split_request": begin
        scope_pct = 30;
        repeat (300) @(posedge clk);
        scope_pct = 0;
        settle();
        inject_split_request(1);
        inject_split_request(0);
        settle();
      end

      default: begin
        for (int phase = 0; phase < 10; phase++) begin
          scope_pct      = $urandom_range(1, 60);
          link_ready_pct = $urandom_range(20, 100);
          engine_delay   = $urandom_range(1, 40);
          repeat (1000) @(posedge clk);
        end
        scope_pct = 0;
        settle();
      end
    endcase

    check_settled();
    if (!(test inside {"malformed", "split_request"}) &&
        (malformed_seen[0] != 0 || malformed_seen[1] != 0)) begin
      fail("a well-formed flit was flagged as malformed");
    end
    $display("broadcasts: %0d from port 0, %0d from port 1; remote applications %0d and %0d",
             broadcast_at[0].size(), broadcast_at[1].size(), applied[0].size(), applied[1].size());
    if (broadcast_at[0].size() == 0 || broadcast_at[1].size() == 0) fail("too few broadcasts");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    #(64'd10 * Watchdog * 10);
    $fatal(1, "watchdog");
  end

endmodule
