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
    drain(20000, 20);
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

    for (int covering = -1; covering <= 3; covering++)
      for (int offset = -14; offset <= 10; offset++) group_epoch_run(offset, covering, 0, walk_cycles);
    for (int covering = -1; covering <= 1; covering++)
      for (int offset = 4 - walk_cycles; offset <= 4; offset += offset < -12 ? 4 : 1)
        group_epoch_run(offset, covering, 1, walk_cycles);
    $display("group epoch: %0d groups of three fences accepted in one cycle, %0d in-flight loads of covered pages answered with the old page",
             group_same_cycle, group_old_answers);
    require(group_same_cycle > 100, "the fences did not form groups");
    require(group_old_answers > 0, "no walk result from before the fences reached the core");
    drain();
  endtask
