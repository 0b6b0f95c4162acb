// Shootdown engine with the tree, the fabric port and leaf models, checked
// against a reference model of groups, epochs and answers
module tb_engine;
  import gdt_pkg::*;

  parameter bit Formal      = 1'b0;
  parameter bit FabricModel = 1'b0;   // a leaf model stands in for the fabric port

  localparam gdt_cfg_t Cfg          = Formal ? FormalCfg : ReleaseCfg;
  localparam int unsigned NumCores  = Cfg.NumCores;
  localparam int unsigned NumLeaves = Cfg.NumLeaves;
  localparam int unsigned FabricLeaf = NumLeaves - 1;
  localparam int unsigned NumModels  = FabricModel ? NumLeaves : NumLeaves - 1;
  localparam int unsigned DoneDelay = 2;     // answer at most this long after the last ack
  localparam int unsigned Watchdog  = 400;

  // The core's own request and answer stages take two cycles each out of
  // the 24-cycle address-scoped bound, and one group ahead doubles it
  localparam int unsigned IdleBound   = 24 - 2 - 2;
  localparam int unsigned BehindBound = 2 * (IdleBound + NumCores - 1);

  logic clk;
  logic rst_n;

  logic       [NumCores-1:0]  fence_valid;
  logic       [NumCores-1:0]  fence_ready;
  fence_req_t [NumCores-1:0]  fence;
  logic       [NumCores-1:0]  fence_done;
  logic                       down_valid;
  logic                       down_ready;
  inv_flit_t                  down_flit;
  logic                       up_valid;
  logic                       up_ready;
  inv_flit_t                  up_flit;
  logic                       fence_event;
  ctrl_t                      ctrl;
  logic      [NumLeaves-1:0]  leaf_valid;
  inv_flit_t [NumLeaves-1:0]  leaf_flit;
  logic      [NumLeaves-1:0]  ack_valid;
  logic      [NumLeaves-1:0]  ack_ready;
  inv_flit_t [NumLeaves-1:0]  ack_flit;
  logic                       model_ack_valid [NumLeaves];
  inv_flit_t                  model_ack_flit [NumLeaves];
  logic                       fabric_tx_valid;
  logic [FabricWidth-1:0]     fabric_tx_data;
  logic                       fabric_rx_ready;
  logic                       fabric_err;
  logic                       bcast_room;
  logic      [NumCores-1:0]   bcast_pending;
  logic      [NumClusters-1:0] fabric_synced;
  logic      [TagWidth:0]     fabric_outstanding;

  gdt_shootdown_engine #(
    .Cfg(Cfg)
  ) u_engine (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .fence_valid_i(fence_valid),
    .fence_ready_o(fence_ready),
    .fence_i      (fence),
    .fence_done_o (fence_done),
    .bcast_room_i (bcast_room),
    .bcast_pending_i(bcast_pending),
    .down_valid_o (down_valid),
    .down_ready_i (down_ready),
    .down_flit_o  (down_flit),
    .up_valid_i   (up_valid),
    .up_ready_o   (up_ready),
    .up_flit_i    (up_flit),
    .fence_event_o(fence_event)
  );

  gdt_inv_tree #(
    .Cfg(Cfg)
  ) u_tree (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .ctrl_i           (ctrl),
    .root_down_valid_i(down_valid),
    .root_down_ready_o(down_ready),
    .root_down_flit_i (down_flit),
    .root_up_valid_o  (up_valid),
    .root_up_ready_i  (up_ready),
    .root_up_flit_o   (up_flit),
    .leaf_valid_o     (leaf_valid),
    .leaf_flit_o      (leaf_flit),
    .leaf_ack_valid_i (ack_valid),
    .leaf_ack_ready_o (ack_ready),
    .leaf_ack_flit_i  (ack_flit)
  );

  if (!FabricModel) begin : g_fabric
    gdt_fabric_port #(
      .Cfg(Cfg)
    ) u_fabric (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cluster_id_i   (ClusterIdWidth'(3)),
      .ctrl_i         (ctrl),
      .inv_valid_i    (leaf_valid[FabricLeaf]),
      .inv_flit_i     (leaf_flit[FabricLeaf]),
      .ack_valid_o    (ack_valid[FabricLeaf]),
      .ack_ready_i    (ack_ready[FabricLeaf]),
      .ack_flit_o     (ack_flit[FabricLeaf]),
      .bcast_room_o   (bcast_room),
      .bcast_pending_o(bcast_pending),
      .tx_valid_o     (fabric_tx_valid),
      .tx_ready_i     (1'b1),
      .tx_data_o      (fabric_tx_data),
      .rx_valid_i     (1'b0),
      .rx_ready_o     (fabric_rx_ready),
      .rx_data_i      ('0),
      .synced_o       (fabric_synced),
      .outstanding_o  (fabric_outstanding),
      .err_malformed_o(fabric_err)
    );
  end else begin : g_no_fabric
    assign bcast_room    = 1'b1;
    assign bcast_pending = '0;
  end

  for (genvar l = 0; l < NumModels; l++) begin : g_leaf_model
    assign ack_valid[l] = model_ack_valid[l];
    assign ack_flit[l]  = model_ack_flit[l];
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  // Settings of the running test
  int unsigned fence_pct;        // chance an idle core starts a fence
  int unsigned ack_delay_max;    // leaf model delay before its ack
  bit          leaf_frames;      // leaf models also send frames to the engine
  bit          hold_cores;       // cores start fences only when told

  // ---------------------------------------------------------------------------
  // Core models
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned core;
    fence_req_t  req;
    int unsigned accepted;      // cycle of the handshake
    int unsigned presented;     // first cycle valid was high
    bit          launched;
  } fence_rec_t;

  int unsigned cycle;
  int unsigned serial;
  bit          outstanding [NumCores];
  fence_rec_t  current [NumCores];
  logic [NumCores-1:0] fence_taken;
  logic [NumCores-1:0] start_now;          // directed starts
  int unsigned latency_q [$];
  int unsigned max_latency;
  int unsigned fences_done;

  function automatic fence_req_t make_fence(int unsigned core);
    fence_req_t req;
    req             = '0;
    req.core        = core_id_t'(core);
    req.rob         = rob_idx_t'($urandom);
    req.access      = AccSfenceVma;
    req.scope.kind  = scope_kind_e'($urandom_range(0, 3));
    req.scope.asid  = asid_t'($urandom);
    req.scope.vpn   = {4'(core), 32'(serial)};
    serial++;
    return req;
  endfunction

  always @(posedge clk) fence_taken <= fence_valid & fence_ready;

  always @(negedge clk) begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (!rst_n) begin
        fence_valid[c] = 1'b0;
      end else if (fence_valid[c] && fence_taken[c]) begin
        fence_valid[c] = 1'b0;
      end else if (!fence_valid[c] && !outstanding[c]) begin
        if (hold_cores ? start_now[c] : ($urandom_range(0, 99) < fence_pct)) begin
          fence_valid[c]       = 1'b1;
          fence[c]             = make_fence(c);
          current[c].core      = c;
          current[c].req       = fence[c];
          current[c].presented = cycle + 1;
          current[c].launched  = 0;
          outstanding[c]       = 1;
        end
      end
    end
    start_now = '0;
  end

  // ---------------------------------------------------------------------------
  // Leaf models (every leaf but the fabric port)
  // ---------------------------------------------------------------------------
  epoch_t      leaf_epoch [NumLeaves];
  int unsigned ack_wait [NumLeaves];     // cycles left before the ack, -1 when none
  bit          ack_owed [NumLeaves];
  logic [NumLeaves-1:0] ack_taken;
  bit          credit;               // the fabric model may send a remote request
  int unsigned remote_sent;
  int unsigned remote_answered;

  always @(posedge clk) ack_taken <= ack_valid & ack_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned l = 0; l < NumLeaves; l++) begin
        leaf_epoch[l] = '0;
        ack_owed[l]   = 0;
      end
      credit = 1;
    end else begin
      for (int unsigned l = 0; l < NumLeaves; l++) begin
        if (leaf_valid[l] && leaf_flit[l].kind == FlitFrame && l == FabricLeaf && FabricModel) begin
          if (credit) fail("answer frame while the fabric model holds its credit");
          credit = 1;
          remote_answered++;
        end else if (leaf_valid[l]) begin
          if (leaf_flit[l].kind != FlitScope) begin
            fail($sformatf("leaf %0d received a %s", l, leaf_flit[l].kind.name()));
          end else if (leaf_flit[l].epoch !== epoch_t'(leaf_epoch[l] + 1'b1)) begin
            fail($sformatf("leaf %0d: epoch %0d after %0d", l, leaf_flit[l].epoch, leaf_epoch[l]));
          end
          leaf_epoch[l] = leaf_flit[l].epoch;
          if (leaf_flit[l].last && l < NumModels) begin
            if (ack_owed[l]) fail($sformatf("leaf %0d: a second group ended before its ack", l));
            ack_owed[l] = 1;
            ack_wait[l] = $urandom_range(0, ack_delay_max);
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int unsigned l = 0; l < NumModels; l++) begin
      if (!rst_n) begin
        model_ack_valid[l] = 1'b0;
      end else if (!model_ack_valid[l] || ack_taken[l]) begin
        model_ack_valid[l] = 1'b0;
        if (ack_owed[l] && ack_wait[l] == 0) begin
          model_ack_valid[l]      = 1'b1;
          model_ack_flit[l]       = '0;
          model_ack_flit[l].kind  = FlitAck;
          model_ack_flit[l].leaf  = leaf_id_t'(l);
          model_ack_flit[l].epoch = leaf_epoch[l];
          ack_owed[l]       = 0;
        end else if (leaf_frames && l == FabricLeaf && credit && $urandom_range(0, 99) < 30) begin
          model_ack_valid[l]           = 1'b1;
          model_ack_flit[l]            = '0;
          model_ack_flit[l].kind       = FlitFrame;
          model_ack_flit[l].leaf       = leaf_id_t'(FabricLeaf);
          model_ack_flit[l].scope.kind = ScopeAddr;
          model_ack_flit[l].scope.vpn  = {4'hf, 34'(remote_sent)};
          credit = 0;
          remote_sent++;
        end
        if (ack_owed[l] && ack_wait[l] != 0) ack_wait[l]--;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model of groups and answers
  // ---------------------------------------------------------------------------
  bit                  in_flight;
  int unsigned         launch_cycle;
  fence_rec_t          members [$];
  int unsigned         flits_sent;
  logic [NumLeaves-1:0] acked;
  int unsigned         all_acked_cycle;
  epoch_t              model_epoch;
  int unsigned         groups;
  int unsigned         events;
  int unsigned         idle_cycles;
  int unsigned         group_sizes [5];

  int unsigned reset_cycle;
  bit          remote_waiting;      // the engine holds a remote request not yet in a group
  fence_rec_t  remote_rec;
  bit          frame_due;           // the group's remote request is answered by a frame
  int unsigned remote_done;

  function automatic bit group_has_remote();
    foreach (members[i]) if (members[i].core == NumCores) return 1;
    return 0;
  endfunction

  task automatic clear_model();
    reset_cycle = cycle;
    in_flight   = 0;
    members.delete();
    flits_sent  = 0;
    acked       = '0;
    model_epoch = '0;
    remote_waiting = 0;
    frame_due   = 0;
    for (int unsigned c = 0; c < NumCores; c++) outstanding[c] = 0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_model();
    end else begin
      cycle++;
      idle_cycles++;
      if (!up_ready && cycle > reset_cycle + 1) fail("engine refused the up channel");
      if (fence_event) events++;
      if (!FabricModel && (fabric_tx_valid || fabric_err)) begin
        fail("the fabric side is not idle");
      end

      // answers
      if (fence_done != '0) begin
        logic [NumCores-1:0] expect_done;
        expect_done = '0;
        foreach (members[i]) if (members[i].core < NumCores) expect_done[members[i].core] = 1'b1;
        if (!in_flight || acked != '1) begin
          fail($sformatf("fence_done %b before every leaf acknowledged", fence_done));
        end else if (fence_done != expect_done) begin
          fail($sformatf("fence_done %b, group holds %b", fence_done, expect_done));
        end else begin
          if (group_has_remote()) begin
            frame_due = 1;
            remote_done++;
          end
          foreach (members[i]) begin
            int unsigned latency;
            if (members[i].core == NumCores) continue;
            latency = cycle - members[i].presented;
            latency_q.push_back(latency);
            if (latency > max_latency) max_latency = latency;
            outstanding[members[i].core] = 0;
          end
          fences_done += members.size() - int'(group_has_remote());
          if (members.size() <= NumCores) group_sizes[members.size()]++;
          in_flight   = 0;
          idle_cycles = 0;
          members.delete();
        end
      end
      if (in_flight && acked == '1 && cycle > all_acked_cycle + DoneDelay) begin
        fail("no answer after every leaf acknowledged");
        in_flight = 0;
      end

      // answer frames of remote requests
      if (down_valid && down_ready && down_flit.kind == FlitFrame) begin
        if (frame_due) begin
          frame_due = 0;
        end else if (in_flight && acked == '1 && members.size() == 1 && group_has_remote()) begin
          remote_done++;
          in_flight   = 0;
          idle_cycles = 0;
          members.delete();
        end else begin
          fail("answer frame with no remote request answered");
        end
        if (int'(down_flit.leaf) != FabricLeaf) fail("answer frame not addressed to the fabric leaf");
      end

      // launch: every fence accepted before this cycle joins the group
      if (down_valid && down_flit.kind == FlitScope && !in_flight) begin
        in_flight    = 1;
        launch_cycle = cycle;
        flits_sent   = 0;
        acked        = '0;
        groups++;
        for (int unsigned c = 0; c < NumCores; c++) begin
          if (outstanding[c] && !current[c].launched && current[c].accepted < cycle &&
              !fence_valid[c]) begin
            current[c].launched = 1;
            members.push_back(current[c]);
          end
        end
        if (remote_waiting && remote_rec.accepted < cycle) begin
          remote_waiting = 0;
          members.push_back(remote_rec);
        end
        if (members.size() == 0) fail("a group launched with no fence waiting");
      end else if (!in_flight && !frame_due && !(down_valid && down_flit.kind == FlitFrame)) begin
        for (int unsigned c = 0; c < NumCores; c++) begin
          if (outstanding[c] && !fence_valid[c] && !current[c].launched &&
              current[c].accepted < cycle) begin
            fail($sformatf("core %0d fence waits while the tree is idle", c));
          end
        end
      end

      // scope flits: every member once, consecutive epochs, last marked
      if (down_valid && down_ready && down_flit.kind == FlitScope) begin
        int found;
        found = -1;
        foreach (members[i]) begin
          if (members[i].req.scope == down_flit.scope) found = i;
        end
        if (found >= 0 && members[found].core < NumCores &&
            int'(down_flit.leaf) != members[found].core) begin
          fail("scope flit does not name its core");
        end
        if (found >= 0 && members[found].core == NumCores && int'(down_flit.leaf) != FabricLeaf) begin
          fail("remote scope flit does not name the fabric leaf");
        end
        if (found < 0) fail($sformatf("scope flit %h is no member of the group", down_flit));
        flits_sent++;
        model_epoch++;
        if (down_flit.epoch !== model_epoch) begin
          fail($sformatf("flit epoch %0d, expected %0d", down_flit.epoch, model_epoch));
        end
        if (down_flit.last != (flits_sent == members.size())) begin
          fail($sformatf("flit %0d of %0d has last=%b", flits_sent, members.size(), down_flit.last));
        end
        if (flits_sent > members.size()) fail("more flits than fences in the group");
      end

      // acks at the root
      if (up_valid && up_ready && up_flit.kind == FlitAck) begin
        int unsigned l;
        l = int'(up_flit.leaf);
        if (!in_flight || flits_sent != members.size()) fail("ack before the group was sent");
        if (l >= NumLeaves) fail($sformatf("ack from leaf %0d", l));
        else if (acked[l]) fail($sformatf("second ack from leaf %0d in one group", l));
        else acked[l] = 1'b1;
        if (acked == '1) all_acked_cycle = cycle;
      end

      // remote requests at the root
      if (up_valid && up_ready && up_flit.kind == FlitFrame) begin
        if (remote_waiting || group_has_remote() || frame_due) fail("remote request beyond the credit");
        remote_waiting        = 1;
        remote_rec            = '{default: 0};
        remote_rec.core       = NumCores;
        remote_rec.req.scope  = up_flit.scope;
        remote_rec.accepted   = cycle;
      end

      // accepted fences
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (fence_valid[c] && fence_ready[c]) begin
          current[c].accepted = cycle;
          if (fence[c] != current[c].req) fail("core model changed its fence");
        end
      end

      if (idle_cycles > Watchdog) $fatal(1, "watchdog: no answer for %0d cycles", idle_cycles);
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic reset_all();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  task automatic wait_idle();
    int unsigned guard;
    guard = 0;
    while ((in_flight || fence_valid != '0 || outstanding.or() != 0 || remote_waiting ||
            frame_due || (FabricModel && !credit)) && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    repeat (4) @(posedge clk);
  endtask

  // Fences from the given cores in one cycle into an idle engine. Returns
  // the latency of each from valid to done.
  task automatic directed(logic [NumCores-1:0] cores, output int unsigned result [$]);
    hold_cores = 1;
    wait_idle();
    latency_q.delete();
    @(negedge clk);
    start_now = cores;
    repeat (2) @(negedge clk);
    wait_idle();
    result = latency_q;
  endtask

  task automatic measure();
    int unsigned one [$];
    int unsigned four [$];
    ack_delay_max = 0;
    leaf_frames   = 0;
    directed(NumCores'(1), one);
    directed('1, four);
    $display("idle engine, one fence: %0d cycles from request to answer (bound %0d)",
             one[0], IdleBound);
    $write("idle engine, %0d fences in one cycle:", NumCores);
    foreach (four[i]) $write(" %0d", four[i]);
    $display(" cycles");
    if (one.size() != 1 || four.size() != NumCores) fail("directed fences were not all answered");
    if (one[0] > IdleBound) fail("single fence over its bound");
    // each further fence in a group costs one more down-link cycle
    foreach (four[i]) begin
      if (four[i] > IdleBound + NumCores - 1) fail("simultaneous fences over the bound");
    end
  endtask

  task automatic set_loads();
    ctrl = '0;
    for (int unsigned s = 0; s < MaxSwitches; s++) begin
      ctrl.count_load[s][0] = Cfg.Tree.load_parent_out[s];
      ctrl.count_load[s][1] = Cfg.Tree.load_left_out[s];
      ctrl.count_load[s][2] = Cfg.Tree.load_right_out[s];
    end
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    set_loads();
    errors        = 0;
    cycle         = 0;
    serial        = 0;
    events        = 0;
    groups        = 0;
    fences_done   = 0;
    max_latency   = 0;
    idle_cycles   = 0;
    fence_pct     = 0;
    ack_delay_max = 0;
    leaf_frames   = 0;
    hold_cores    = 0;
    start_now     = '0;
    fence_valid   = '0;
    fence         = '0;
    for (int unsigned l = 0; l < NumLeaves; l++) begin
      model_ack_valid[l] = 1'b0;
      model_ack_flit[l]  = '0;
    end
    for (int unsigned g = 0; g < 5; g++) group_sizes[g] = 0;
    for (int unsigned l = 0; l < NumLeaves; l++) ack_wait[l] = 0;
    rst_n = 1'b1;
    #1 reset_all();

    case (test)
      // DR-11 figures with leaves that acknowledge at once
      "latency": measure();

      // DR-12: every core keeps a fence waiting while acks and frames come up
      "full_queue": begin
        // Core 0 goes first and the rest a little later, so from then on
        // each group finds the other cores' fences waiting behind it
        ack_delay_max = 0;
        hold_cores    = 1;
        @(negedge clk);
        start_now = NumCores'(1);
        repeat (3) @(negedge clk);
        fence_pct  = 100;
        hold_cores = 0;
        repeat (1500) @(posedge clk);
        $display("full queue: longest answer %0d cycles (bound %0d)", max_latency, BehindBound);
        if (max_latency > BehindBound) fail("a fence behind a full group over its bound");
        max_latency = 0;
        leaf_frames = 1;
        repeat (1500) @(posedge clk);
        $display("full queue with frames climbing beside the acks: longest answer %0d cycles",
                 max_latency);
        fence_pct   = 0;
        leaf_frames = 0;
        wait_idle();
      end

      // random arrivals, slow leaves, resets in mid-traffic
      default: begin
        for (int unsigned phase = 0; phase < 12; phase++) begin
          fence_pct     = $urandom_range(2, 60);
          ack_delay_max = $urandom_range(0, 12);
          leaf_frames   = phase % 2;
          repeat (800) @(posedge clk);
          if ($test$plusargs("RESET") && phase % 4 == 1) begin
            #2 reset_all();
          end
        end
        fence_pct = 0;
        wait_idle();
        measure();
      end
    endcase

    $display("%0d groups, %0d fences answered, %0d fence events, longest answer %0d cycles",
             groups, fences_done, events, max_latency);
    $write("group sizes:");
    for (int unsigned g = 1; g <= NumCores; g++) $write(" %0d:%0d", g, group_sizes[g]);
    $display("");
    if (in_flight || outstanding.or() != 0) fail("fences left unanswered");
    if (FabricModel && !$test$plusargs("RESET") && remote_answered != remote_sent) begin
      fail($sformatf("%0d remote requests sent, %0d answered", remote_sent, remote_answered));
    end
    $display("%0d remote requests applied", remote_done);
    if (!$test$plusargs("RESET") && events != fences_done + remote_done) begin
      fail($sformatf("%0d fence events for %0d fences and %0d remote requests", events,
                     fences_done, remote_done));
    end
    if (fences_done <= NumCores) fail("too few fences");
    if (test == "random" && group_sizes[NumCores] == 0) fail("no group held a fence from every core");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
