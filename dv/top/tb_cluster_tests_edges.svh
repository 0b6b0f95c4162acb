// Cluster tests at cycle and clock-edge boundaries

  // ---------------------------------------------------------------------------
  // AXI transfers by bench cycle
  // ---------------------------------------------------------------------------
  // Sampled at the edge and logged once the cycle loop has counted it, so
  // the cycle numbers match the core models'
  bit     edges_log_on;
  longint edges_aw [$];
  longint edges_w [$];
  longint edges_ar [$];
  bit     edges_aw_seen;
  bit     edges_w_seen;
  bit     edges_ar_taken;

  always @(posedge clk) begin
    edges_aw_seen  = rst_ni === 1'b1 && axi_if.aw_valid === 1'b1;
    edges_w_seen   = rst_ni === 1'b1 && axi_if.w_valid === 1'b1;
    edges_ar_taken = rst_ni === 1'b1 && axi_if.ar_valid === 1'b1 && axi_if.ar_ready === 1'b1;
    #1;
    if (edges_log_on) begin
      if (edges_aw_seen) edges_aw.push_back(cycle);
      if (edges_w_seen) edges_w.push_back(cycle);
      if (edges_ar_taken) edges_ar.push_back(cycle);
    end
  end

  function automatic void edges_clear_log();
    edges_aw.delete();
    edges_w.delete();
    edges_ar.delete();
  endfunction

  // First cycle with AW or a W beat valid, -1 for none
  function automatic longint edges_first_write();
    longint first = -1;
    foreach (edges_aw[i]) if (first < 0 || edges_aw[i] < first) first = edges_aw[i];
    foreach (edges_w[i]) if (first < 0 || edges_w[i] < first) first = edges_w[i];
    return first;
  endfunction

  function automatic string edges_cycles(longint cycles [$], longint base);
    string line = "";
    foreach (cycles[i]) line = {line, $sformatf(" %0d", cycles[i] - base)};
    return line.len() > 0 ? line : " none";
  endfunction

  // ---------------------------------------------------------------------------
  // Squash of the ROB head around the hand-over of an AtomicCompare
  // ---------------------------------------------------------------------------
  // A store at the retire pointer walks a clean leaf, takes its commit walk
  // and sends an AtomicCompare whose AW or first W beat is valid in cycle N.
  // Each round starts from reset with the same input, and every read and
  // AtomicCompare is answered 6 cycles later, in order, so the rounds repeat
  // cycle for cycle until the squash. A squash of the head presented in N-2
  // or N-1 must leave no AW or W beat of the AtomicCompare after its cycle
  // and the PTE clean. One presented in N may let it complete, and the write
  // then stands.
  localparam int unsigned SquashAtomicStartRob = 37;

  vaddr_t    squash_atomic_va;
  paddr_t    squash_atomic_leaf;
  bit [63:0] squash_atomic_clean;
  longint    squash_atomic_rise;   // acceptance, from the cycle rst_ni rose
  longint    squash_atomic_n;      // N, from the acceptance
  longint    squash_atomic_ar [$];  // AR transfers of the first round, from the acceptance

  task automatic squash_atomic_setup();
    tb_core cm = env.cores[0];
    build_tables(4, 0);
    squash_atomic_va    = 64'h0000_3a00_0000_5000;
    squash_atomic_leaf  = atomic_page(0, squash_atomic_va, 0, PteV | PteR | PteW, 0);
    squash_atomic_clean = pte_of(squash_atomic_leaf);
    cm.csr.mstatus_sum  = 0;
    cm.start_rob        = SquashAtomicStartRob;
    axi_latency(6, 6);
    env.axi.in_order           = 1;
    env.axi.aw_ready_pct       = 100;
    env.axi.w_ready_pct        = 100;
    env.axi.atomic_latency_min = 6;
    env.axi.atomic_latency_max = 6;
    env.axi.atomic_order       = 1;
  endtask

  // offset: cycle of the squash from N, or no squash when none is set
  task automatic squash_atomic_round(bit squash, int offset);
    tb_core    cm = env.cores[0];
    tb_instr   store;
    tb_instr   later;
    longint    accept;
    longint    squash_cycle;
    longint    first_write;
    longint    later_start;
    int        atomics_before;
    bit        sent;
    string     what = squash ? $sformatf("squash of the head in N%s%0d", offset < 0 ? "" : "+", offset) :
                               "no squash";

    env.mem.write(squash_atomic_leaf, squash_atomic_clean);
    reset_cluster();
    tick(4);
    write_ctrl(0, 1);
    edges_clear_log();
    edges_log_on = 1;
    store = cm.alloc_mem(squash_atomic_va + 64'h18, AccStore, PrivS, what);
    require(store.rob == cm.retire_ptr, $sformatf("%s: store not at the retire pointer", what));
    wait_accepted(store, 200);
    accept = store.accept_cycle;

    if (!squash) begin
      wait_done(store, 2000);
      first_write = edges_first_write();
      squash_atomic_rise = accept - rise_cycle;
      squash_atomic_n    = first_write - accept;
      foreach (edges_ar[i]) squash_atomic_ar.push_back(edges_ar[i] - accept);
      $display("%s: accepted %0d cycles after reset rose, AW at%s, W at%s, AR at%s (cycles from acceptance), answered %s after %0d",
               what, squash_atomic_rise, edges_cycles(edges_aw, accept), edges_cycles(edges_w, accept),
               edges_cycles(edges_ar, accept), store.rsp.cause.name(), store.answer_cycle - accept);
      require(first_write > accept, $sformatf("%s: no AtomicCompare was sent", what));
      require(store.rsp.cause == CauseNone, $sformatf("%s: the store answered %s", what,
                                                      store.rsp.cause.name()));
      require(pte_of(squash_atomic_leaf) == with_flags(squash_atomic_clean, PteA | PteD),
              $sformatf("%s: PTE %h, expected %h", what, pte_of(squash_atomic_leaf),
                        with_flags(squash_atomic_clean, PteA | PteD)));
      drain(5000, 20);
      edges_log_on = 0;
      return;
    end

    // the same input up to the squash
    require(accept - rise_cycle == squash_atomic_rise,
            $sformatf("%s: accepted %0d cycles after reset rose, the first round %0d", what,
                      accept - rise_cycle, squash_atomic_rise));
    squash_cycle = accept + squash_atomic_n + offset;
    while (cycle < squash_cycle - 1) tick();
    atomics_before = env.axi.atomic_log.size();
    cm.squash_all();
    tick();
    require(store.squashed && cm.squashed_at[store.rob] == squash_cycle,
            $sformatf("%s: squash presented in cycle %0d, expected %0d", what,
                      store.squashed ? cm.squashed_at[store.rob] - accept : -1,
                      squash_cycle - accept));
    begin
      longint seen [$];
      foreach (edges_ar[i]) if (edges_ar[i] <= squash_cycle) seen.push_back(edges_ar[i] - accept);
      foreach (squash_atomic_ar[i])
        if (accept + squash_atomic_ar[i] <= squash_cycle &&
            (i >= seen.size() || seen[i] != squash_atomic_ar[i])) begin
          fail($sformatf("%s: AR transfers before the squash differ from the first round", what));
          break;
        end
    end

    // nothing after the squash cycle, unless it was already sent in it
    tick(300);
    first_write = edges_first_write();
    sent = first_write >= 0 && first_write <= squash_cycle;
    $display("%s: squash in cycle %0d from acceptance, AW at%s, W at%s, PTE %h", what,
             squash_cycle - accept, edges_cycles(edges_aw, accept), edges_cycles(edges_w, accept),
             pte_of(squash_atomic_leaf));
    if (!sent) begin
      foreach (edges_aw[i])
        fail($sformatf("%s: AW valid in cycle S+%0d after the squash in cycle S = %0d", what,
                       edges_aw[i] - squash_cycle, squash_cycle - accept));
      foreach (edges_w[i])
        fail($sformatf("%s: W valid in cycle S+%0d after the squash in cycle S = %0d", what,
                       edges_w[i] - squash_cycle, squash_cycle - accept));
      require(pte_of(squash_atomic_leaf) == squash_atomic_clean,
              $sformatf("%s: PTE %h, expected %h unchanged", what, pte_of(squash_atomic_leaf),
                        squash_atomic_clean));
    end else begin
      require(offset >= 0, $sformatf("%s: AtomicCompare sent before N", what));
      require(env.axi.atomic_log.size() - atomics_before == 1,
              $sformatf("%s: %0d AtomicCompares for one store", what,
                        env.axi.atomic_log.size() - atomics_before));
      require(pte_of(squash_atomic_leaf) == with_flags(squash_atomic_clean, PteA | PteD),
              $sformatf("%s: the AtomicCompare was sent, but the PTE is %h", what,
                        pte_of(squash_atomic_leaf)));
    end
    require(!store.answered, $sformatf("%s: the squashed store was answered", what));

    // a later store at the retire pointer makes the update itself, or finds it made
    atomics_before = env.axi.atomic_log.size();
    edges_clear_log();
    later = cm.alloc_mem(squash_atomic_va + 64'h20, AccStore, PrivS, {what, ", later store"});
    require(later.rob == cm.retire_ptr, $sformatf("%s: later store not at the retire pointer", what));
    later_start = cycle;
    wait_done(later, 2000);
    require(later.rsp.cause == CauseNone,
            $sformatf("%s: the later store answered %s", what, later.rsp.cause.name()));
    require(pte_of(squash_atomic_leaf) == with_flags(squash_atomic_clean, PteA | PteD),
            $sformatf("%s: PTE %h after the later store", what, pte_of(squash_atomic_leaf)));
    require(env.axi.atomic_log.size() - atomics_before == (sent ? 0 : 1),
            $sformatf("%s: the later store made %0d AtomicCompares", what,
                      env.axi.atomic_log.size() - atomics_before));
    $display("%s: later store answered after %0d cycles, AtomicCompares %0d", what,
             later.answer_cycle - later_start, env.axi.atomic_log.size() - atomics_before);
    drain(5000, 20);
    edges_log_on = 0;
  endtask

  task automatic test_squash_atomic_head();
    squash_atomic_setup();
    squash_atomic_round(0, 0);
    squash_atomic_round(1, -2);
    squash_atomic_round(1, -1);
    squash_atomic_round(1, 0);
    env.ad_check_end();
  endtask

  // ---------------------------------------------------------------------------
  // Outputs toward the APB requester and the fabric when rst_ni falls
  // ---------------------------------------------------------------------------
  // rst_ni falls between two edges, with a broadcast flit of the cluster
  // waiting at fabric_tx and remote fences on their way in. The fall comes
  // either in the access phase of an APB transfer, which then completes at
  // the first edge after it (E1), or in its setup phase, so that it
  // completes at E2. A read that completes returns the value the earlier
  // writes left, and a write that completes is gone after the reset. The
  // outputs change only at rising edges, PREADY and the fabric valid and
  // ready go low at E2, and they are sampled low from E3 until the ports
  // start. A flit waiting at the fall must still be offered at E2, which
  // tells E2 from E1. The models sit out E1 and E2 and are reset after them.
  localparam int unsigned ClockPeriod = 10;
  localparam int unsigned ClockRise = 5;

  bit     fall_watch;
  longint fall_changes [$];
  longint fall_pready_changes [$];

  always @(apb_if.prdata or apb_if.pslverr or fabric_tx_valid or fabric_tx_data or fabric_rx_ready)
    if (fall_watch) fall_changes.push_back(longint'($time));

  always @(apb_if.pready) if (fall_watch) fall_pready_changes.push_back(longint'($time));

  function automatic bit at_rising_edge(longint t);
    return t % ClockPeriod == ClockRise;
  endfunction

  function automatic string fall_outputs();
    return $sformatf("pready %b prdata %h pslverr %b tx_valid %b tx_data %h rx_ready %b",
                     apb_if.pready, apb_if.prdata, apb_if.pslverr, fabric_tx_valid, fabric_tx_data,
                     fabric_rx_ready);
  endfunction

  function automatic bit fall_outputs_low();
    return apb_if.pready === 1'b0 && fabric_tx_valid === 1'b0 && fabric_rx_ready === 1'b0;
  endfunction

  int unsigned fall_tx_valid;   // rounds with a flit waiting at the fall
  int unsigned fall_rx_ready;   // rounds with rx ready high at the fall
  int unsigned fall_completed;  // transfers completed at E1 or E2

  // delay: time units from the edge that starts the phase to the fall
  // setup: the fall comes in the setup phase, not the access phase
  task automatic fall_round(int round, int delay, bit setup, bit write,
                            logic [ApbAddrWidth-1:0] addr, logic [31:0] wdata, logic [31:0] prior,
                            logic [31:0] reset_value, string name);
    int                     complete_edge = setup ? 2 : 1;
    longint                 fall_time;
    longint                 first_edge;
    logic [31:0]            value;
    bit                     completed;
    logic [31:0]            edge_data;
    logic                   edge_err;
    bit                     tx_at_fall;
    logic [FabricWidth-1:0] tx_data_at_fall;
    bit                     rx_at_fall;
    string                  at_fall;
    string                  what = $sformatf("%s of %s with rst_ni falling %0d/%0d into the %s phase",
                                             write ? "write" : "read", name, delay, ClockPeriod,
                                             setup ? "setup" : "access");

    // traffic both ways, then a broadcast flit held at the port
    fabric_traffic_on(6);
    tick($urandom_range(200, 120));
    for (int i = 0; i < 3; i++) peer_fence_random();
    void'(env.cores[Cores - 1].alloc_fence(1, 0, 1, 0));
    for (int wait_cycles = 0; wait_cycles < 200 && fabric_tx_valid !== 1'b1; wait_cycles++) tick();
    fabric.tx_ready_pct = 0;
    tick(2);

    // setup phase, and the access phase from the next edge unless the fall
    // comes first
    apb_if.psel    = 1'b1;
    apb_if.penable = 1'b0;
    apb_if.pwrite  = write;
    apb_if.paddr   = addr;
    apb_if.pwdata  = wdata;
    apb_if.pstrb   = write ? 4'hf : 4'h0;
    if (!setup) begin
      tick();
      apb_if.penable = 1'b1;
    end
    at_fall         = fall_outputs();
    tx_at_fall      = fabric_tx_valid === 1'b1;
    tx_data_at_fall = fabric_tx_data;
    rx_at_fall      = fabric_rx_ready === 1'b1;
    if (!setup && !write && apb_if.prdata !== prior)
      fail($sformatf("%s: PRDATA %h in the access phase before the fall, expected %h", what,
                     apb_if.prdata, prior));

    // The edge is one unit behind, so the fall comes delay - 1 units on. The
    // models sit out E1 and E2, so the inputs hold their values of this
    // cycle, except that the peers neither take nor offer a flit.
    loop_on         = 0;
    fabric_tx_ready = 1'b0;
    fabric_rx_valid = 1'b0;
    fall_changes.delete();
    fall_pready_changes.delete();
    #(delay - 1);
    fall_watch = 1;
    rst_ni     = 1'b0;
    fall_time  = $time;

    // E1 and E2, the transfer completing at one of them
    for (int edge_number = 1; edge_number <= 2; edge_number++) begin
      @(posedge clk);
      if (edge_number == 1) first_edge = $time;
      if (edge_number == complete_edge) begin
        completed = apb_if.pready === 1'b1;
        edge_data = apb_if.prdata;
        edge_err  = apb_if.pslverr;
      end
      if (edge_number == 2 && tx_at_fall &&
          (fabric_tx_valid !== 1'b1 || fabric_tx_data !== tx_data_at_fall))
        fail($sformatf("%s: the flit waiting at the fall (%h) is no longer offered at E2: %s", what,
                       tx_data_at_fall, fall_outputs()));
      #1;
      if (edge_number == complete_edge) apb_idle();
      else if (setup) apb_if.penable = 1'b1;
    end
    if (!completed) begin
      fail($sformatf("%s: PREADY low at E%0d, so the transfer did not complete", what,
                     complete_edge));
    end else begin
      fall_completed++;
      if (edge_err !== 1'b0) fail($sformatf("%s: PSLVERR at E%0d", what, complete_edge));
      if (!write && edge_data !== prior)
        fail($sformatf("%s: read completed at E%0d with %h, expected %h", what, complete_edge,
                       edge_data, prior));
    end
    if (tx_at_fall) fall_tx_valid++;
    if (rx_at_fall) fall_rx_ready++;

    // Low right after E2, then at every edge up to the start of the ports.
    // In simulation even a fall one unit ahead of E1 is seen there, so we
    // never allow the third edge that a fall that close may take in silicon.
    if (!fall_outputs_low()) fail($sformatf("%s: not low after E2: %s", what, fall_outputs()));
    env.reset_models();
    loop_on = 1;
    for (int edge_number = 3; edge_number <= 8; edge_number++) begin
      @(posedge clk);
      if (!fall_outputs_low()) fail($sformatf("%s: at E%0d: %s", what, edge_number, fall_outputs()));
      #1;
    end
    rst_ni     = 1'b1;
    rise_cycle = cycle;
    env.note_reset();
    for (int edge_number = 1; edge_number <= 2; edge_number++) begin
      @(posedge clk);
      if (!fall_outputs_low())
        fail($sformatf("%s: at edge %0d after rst_ni rose: %s", what, edge_number, fall_outputs()));
      #1;
    end
    fall_watch = 0;

    // Until E2 the port runs as before, so PREADY may answer the bus
    // going idle, or into its access phase, one unit after E1. Every other
    // change must come at an edge.
    begin
      longint between [$] = fall_changes.find(item) with (!at_rising_edge(item));
      between = {between, fall_pready_changes.find(item) with (!at_rising_edge(item) &&
                                                               item != first_edge + 1)};
      between.sort();
      if (between.size() > 0)
        fail($sformatf("%s: outputs changed %0d times between edges, first %0d units after rst_ni fell (at the fall: %s)",
                       what, between.size(), between[0] - fall_time, at_fall));
    end
    fabric.tx_ready_pct = 80;
    foreach (env.cores[c]) env.cores[c].random_on = 0;
    $display("%0d: reset %0d, %s: flit waiting %0d, rx ready %0d, %s at E%0d (%h), %0d output changes in reset",
             cycle, round, what, tx_at_fall, rx_at_fall, completed ? "completed" : "not completed",
             complete_edge, edge_data, fall_changes.size() + fall_pready_changes.size());

    // the register after the reset
    tick();
    apb_read(addr, value);
    if (value !== reset_value)
      fail($sformatf("%s: %s reads %h after the reset, expected %h", what, name, value, reset_value));
    fabric_enable();
  endtask

  // One register per round, in turn, so each is met at several fall
  // positions in both phases
  task automatic fall_register_round(int round, int delay, bit setup, int register_kind);
    case (register_kind)
      0: fall_round(round, delay, setup, 0, RegClusterMask, '0, 32'(fabric.mask_for(ClusterId)),
                    32'h0, "CLUSTER_MASK");
      1: begin
        apb_write(reg_load(2), 32'h0001_0101);
        fall_round(round, delay, setup, 0, reg_load(2), '0, 32'h0001_0101, load_reset_word(2),
                   "LOAD_2");
      end
      2: fall_round(round, delay, setup, 1, reg_load(5), 32'h0001_0101, '0, load_reset_word(5),
                    "LOAD_5");
      default: fall_round(round, delay, setup, 1, RegCtrl, 32'h0000_0003, '0, 32'h0, "CTRL");
    endcase
  endtask

  task automatic test_reset_fall_outputs();
    int round = 0;
    fabric.late_ack_pct = 10;
    fabric_setup(10);
    axi_latency(10, 80, 70, 20);
    for (int delay = 1; delay < ClockPeriod; delay++) begin
      fall_register_round(round++, delay, 0, (delay - 1) % 4);
      fall_register_round(round++, delay, 1, (delay + 1) % 4);
    end
    fabric_traffic_on(6);
    tick(300);
    drain(40000, 50);
    fabric_settle();
    $display("%0d resets: a broadcast flit waiting at %0d, rx ready at %0d, the transfer completed in %0d",
             round, fall_tx_valid, fall_rx_ready, fall_completed);
    require(fall_tx_valid * 2 > round, "too few resets fell with a flit waiting at fabric_tx");
    require(fall_rx_ready * 2 > round, "too few resets fell with fabric_rx_ready high");
  endtask

  task automatic run_edges_test(string name, output bit found);
    found = 1;
    case (name)
      "squash_atomic_head": test_squash_atomic_head();
      "reset_fall_outputs": begin
        port_start = 2;
        test_reset_fall_outputs();
      end
      default: found = 0;
    endcase
  endtask
