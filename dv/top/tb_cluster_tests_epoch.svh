// Cluster tests for fence groups and epochs: scopes of one group on the
// walk result path, and epoch wrap under remapping

  // ---------------------------------------------------------------------------
  // Several scopes of one group around walk results
  // ---------------------------------------------------------------------------
  // Cores 0, 2 and 3 issue address fences in the same cycle, so they form one
  // group whose scopes reach the walker and core 1 in different cycles. Core
  // 1 has three walks in flight, and the fences are issued at an offset from
  // the cycle their results are expected. Either every fence covers one of
  // the three pages, or only one does and the others name pages nobody uses
  // (the epoch-path model's counterexample with one epoch per group), or the
  // covering one is alone in its group (its counterexample of an arrival
  // compared with the old epoch). Every covered page is remapped before the
  // fences, so after the acknowledgments only the new mapping is legal.
  int group_same_cycle;
  int group_old_answers;

  task automatic group_epoch_run(int offset, int covering, bit table_move, int walk_cycles);
    int      fencing [3] = '{0, 2, 3};
    vaddr_t  pages [3];
    paddr_t  pa_new [3];
    bit      covered [3];
    tb_instr loads [$];
    tb_instr fences [$];
    longint  target;
    string   what;
    for (int i = 0; i < 3; i++) begin
      pages[i] = spare_va();
      env.mem.map(env.roots[1], pages[i], random_pa(0), 0, PteLeafRwx);
      pa_new[i]  = random_pa(0);
      covered[i] = covering < 0 ? 1 : (covering < 3 ? i == covering : i == 1);
    end
    what = $sformatf("%s, %s, offset %0d",
                     covering < 0 ? "three covering scopes" :
                     (covering < 3 ? $sformatf("only scope %0d of three covers", covering) :
                                     "one covering scope alone"),
                     table_move ? "table moved" : "leaf changed", offset);

    for (int i = 0; i < 3; i++) loads.push_back(env.cores[1].alloc_mem(pages[i] + 64'(8 * i), AccLoad));
    wait_accepted(loads[0]);
    target = loads[0].accept_cycle + walk_cycles + offset - 1;
    while (cycle < target) tick();
    for (int i = 0; i < 3; i++)
      if (covered[i]) begin
        if (table_move) remap_table(1, pages[i], pa_new[i]);
        else change_pte(1, pages[i], 0, pa_new[i], PteLeafRwx);
      end
    for (int i = 0; i < 3; i++) begin
      if (covering == 3 && i != 1) continue;
      fences.push_back(env.cores[fencing[i]].alloc_fence(0, covered[i] ? pages[i] : spare_va(),
                                                          i != 2, env.asids[1]));
    end
    foreach (fences[i]) wait_done(fences[i]);
    foreach (loads[i]) wait_done(loads[i]);
    if (fences.size() > 1) begin
      bit same = 1;
      foreach (fences[i]) same &= fences[i].accept_cycle == fences[0].accept_cycle;
      group_same_cycle += same;
    end
    for (int i = 0; i < 3; i++)
      if (covered[i] && loads[i].rsp.cause == CauseNone && loads[i].rsp.pa != page_pa(pa_new[i], loads[i].req.va, 0))
        group_old_answers++;

    // after the acknowledgments, at once and a little later, as loads and
    // fetches
    for (int round = 0; round < 3; round++) begin
      tb_instr after [$];
      for (int i = 0; i < 3; i++)
        if (covered[i])
          after.push_back(env.cores[1].alloc_mem(pages[i] + 64'(16 * (round + 4)),
                                                 round == 1 ? AccFetch : AccLoad));
      foreach (after[i]) begin
        int page = 0;
        wait_done(after[i]);
        for (int p = 0; p < 3; p++) if (after[i].req.va[63:12] == pages[p][63:12]) page = p;
        expect_pa(1, after[i], pa_new[page], 0, what);
      end
      tick(round * 5);
    end
    drain(20000, 10);
  endtask

  task automatic test_group_epoch();
    int walk_cycles = 0;
    build_tables(8, 0);
    reset_cluster();
    axi_latency(8, 8);
    tick(4);

    // the walk time of three misses of core 1 issued together
    for (int i = 0; i < 3; i++) begin
      tb_instr loads [$];
      for (int j = 0; j < 3; j++) begin
        vaddr_t va = spare_va();
        env.mem.map(env.roots[1], va, random_pa(0), 0, PteLeafRwx);
        loads.push_back(env.cores[1].alloc_mem(va, AccLoad));
      end
      foreach (loads[j]) wait_done(loads[j]);
      walk_cycles = loads[0].answer_cycle - loads[0].accept_cycle;
      drain(20000, 20);
    end
    $display("group epoch: the first of three walks answers %0d cycles after acceptance", walk_cycles);
    require(walk_cycles > 20, "no walk time measured");

    // every offset for three covering scopes, the middle one alone in a
    // group and a fence alone, every third for the first or last alone
    for (int covering = -1; covering <= 3; covering++)
      for (int offset = -14; offset <= 10; offset += covering inside {0, 2} ? 3 : 1)
        group_epoch_run(offset, covering, 0, walk_cycles);
    for (int covering = -1; covering <= 1; covering += 2)
      for (int offset = 4 - walk_cycles; offset <= 4; offset += offset < -12 ? 4 : 1)
        group_epoch_run(offset, covering, 1, walk_cycles);
    $display("group epoch: %0d groups of three fences accepted in one cycle, %0d in-flight loads of covered pages answered with the old page",
             group_same_cycle, group_old_answers);
    require(group_same_cycle > 80, "the fences did not form groups");
    require(group_old_answers > 0, "no walk result from before the fences reached the core");
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Epoch wrap under traffic with remapping
  // ---------------------------------------------------------------------------
  // Epochs are eight bits and advance by one per scope flit. Random traffic
  // with wrong paths and fences of its own runs on every core while we remap
  // a page every few cycles, fence it from another core, and load it again
  // from its own core once the fence is acknowledged. The run goes on until
  // every core's epoch (a verification hook) has wrapped twice.
  //
  // Every fence record widens the set of page-table versions the model
  // tries for each answer, so a global fence every 400 cycles lets us drop
  // the records acknowledged before it, once no request accepted before it
  // is still waiting.
  function automatic int core_epoch(int core);
`ifdef GDT_GATE_LEVEL
    return 0;
`else
    case (core)
      0: return int'(u_dut.g_core[0].u_core_tlb.epoch_q);
      1: return int'(u_dut.g_core[1].u_core_tlb.epoch_q);
      2: return int'(u_dut.g_core[2].u_core_tlb.epoch_q);
      default: return int'(u_dut.g_core[3].u_core_tlb.epoch_q);
    endcase
`endif
  endfunction

  typedef struct {
    tb_instr fence;
    int      core;
    vaddr_t  va;
  } remap_fence_t;

  function automatic bit accepted_after(longint since);
    foreach (env.cores[c])
      foreach (env.cores[c].rob_q[i])
        if (env.cores[c].rob_q[i].accepted && !env.cores[c].rob_q[i].answered &&
            env.cores[c].rob_q[i].accept_cycle <= since) return 0;
    return 1;
  endfunction

  task automatic test_epoch_wrap();
    int           wraps [Cores];
    int           last [Cores];
    int           advanced = 0;
    int           remaps = 0;
    int           checked_after = 0;
    int           pruned = 0;
    int           fewest;
    remap_fence_t waiting [$];
    tb_instr      global_fence = null;
    longint       start;
    build_tables(24, 10);
    reset_cluster();
    axi_latency(10, 60, 80, 10);
    for (int c = 0; c < Cores; c++) begin
      tb_core cm = env.cores[c];
      cm.random_on     = 1;
      cm.page_window   = 12;
      cm.max_in_flight = 12;
      cm.fence_pct     = 20;
      cm.trap_pct      = 5;
      cm.interrupt_pct = 1;
      last[c]  = core_epoch(c);
      wraps[c] = 0;
    end
    start = cycle;
    do begin
      tick(1);
      for (int c = 0; c < Cores; c++) begin
        int now = core_epoch(c);
        if (now < last[c]) wraps[c]++;
        if (c == 0) advanced += (now - last[c] + 256) % 256;
        last[c] = now;
      end

      // a remap with its covering fence from another core
      // (skipped while the fencing core still has fences waiting)
      if ((cycle - start) % 12 == 0) begin
        int           c      = $urandom_range(Cores - 1);
        int           fencer = (c + 1 + $urandom_range(2)) % Cores;
        page_t        page   = env.cores[c].pages[$urandom_range(11)];
        remap_fence_t entry;
        if (page.level == 0 && !env.cores[fencer].fence_pending() && env.cores[fencer].rob_q.size() < 40) begin
          change_pte(c, page.va, 0, random_pa(0), env.random_flags(10));
          entry.core  = c;
          entry.va    = page.va;
          entry.fence = env.cores[fencer].alloc_fence(0, page.va, $urandom_range(1), env.asids[c]);
          waiting.push_back(entry);
          remaps++;
        end
      end

      // the remapped page again from its own core once its fence is answered
      for (int i = waiting.size() - 1; i >= 0; i--) begin
        if (waiting[i].fence.squashed) waiting.delete(i);
        else if (waiting[i].fence.answered) begin
          if (env.cores[waiting[i].core].rob_q.size() < 60) begin
            void'(env.cores[waiting[i].core].alloc_mem(waiting[i].va + 64'h38, AccLoad));
            checked_after++;
          end
          waiting.delete(i);
        end
      end

      // old fence records
      if (global_fence == null && (cycle - start) % 400 == 0) begin
        int fencer = $urandom_range(Cores - 1);
        if (env.cores[fencer].rob_q.size() < 60) global_fence = env.cores[fencer].alloc_fence(1, 0, 1, 0);
      end
      if (global_fence != null && global_fence.squashed) global_fence = null;
      if (global_fence != null && global_fence.answered && accepted_after(global_fence.answer_cycle)) begin
        for (int i = env.fences.size() - 1; i >= 0; i--)
          if (env.fences[i].ack_cycle < global_fence.answer_cycle) begin
            env.fences.delete(i);
            pruned++;
          end
        global_fence = null;
      end

      fewest = wraps[0];
      for (int c = 1; c < Cores; c++) if (wraps[c] < fewest) fewest = wraps[c];
      if (cycle - start > 100000) $fatal(1, "epoch wrap: %0d wraps after %0d cycles", fewest, cycle - start);
    end while (fewest < 2);
    drain(40000, 50);
    $display("epoch wrap: every core's epoch wrapped %0d times in %0d cycles (%0d scopes applied at core 0), %0d remaps with a fence from another core, %0d loads of a remapped page after its fence, %0d fence records dropped behind global fences",
             fewest, cycle - start, advanced, remaps, checked_after, pruned);
    require(advanced >= 2 * 256, "fewer scopes than two wraps");
    require(checked_after > 100, "too few loads after a remapping fence");
  endtask
