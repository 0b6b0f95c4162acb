// Cluster tests for the core tag, withdrawal, the sweep bound and fence epochs

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  int unsigned spare_vas;

  // A VA that no table maps yet. They are 4 MiB apart, so a 4 KiB and a
  // 2 MiB page never share a level-1 slot.
  function automatic vaddr_t spare_va();
    vaddr_t va = 64'h0000_3000_0000_0000 + 64'(spare_vas) * 64'h0040_0000;
    spare_vas++;
    return va;
  endfunction

  function automatic paddr_t random_pa(int level);
    paddr_t pa = paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000});
    if (level > 0) pa[20:0] = '0;
    return pa;
  endfunction

  function automatic paddr_t page_pa(paddr_t base, vaddr_t va, int level);
    paddr_t mask = (56'd1 << (12 + 9 * level)) - 1;
    return (base & ~mask) | (paddr_t'(va[55:0]) & mask);
  endfunction

  function automatic void expect_pa(int core, tb_instr in, paddr_t base, int level, string what);
    paddr_t want = page_pa(base, in.req.va, level);
    if (in.rsp.cause != CauseNone || in.rsp.pa != want)
      fail($sformatf("%s: core %0d ROB %0d %s va %h answered %s pa %h, expected pa %h", what,
                     core, in.rob, in.req.access.name(), in.req.va, in.rsp.cause.name(),
                     in.rsp.pa, want));
  endfunction

  // ---------------------------------------------------------------------------
  // Core tag (review case R2-3)
  // ---------------------------------------------------------------------------
  int core_tag_l2;

  // Cores 0 and 1 use one ASID. The first core translates the VA and retires,
  // then the second one asks for it, after the promotion (delay below zero)
  // or while the first walk is still in flight.
  task automatic core_tag_round(int level, int first, int delay, bit shared);
    int      second = 1 - first;
    vaddr_t  va     = spare_va();
    vaddr_t  offset = level > 0 ? 64'h0001_5a38 : 64'h0000_05a8;
    paddr_t  pa [2];
    tb_instr a;
    tb_instr b;
    string   what;
    pa[0] = random_pa(level);
    do pa[1] = random_pa(level); while (pa[1][55:21] == pa[0][55:21]);
    if (shared) pa[1] = pa[0];
    for (int c = 0; c < 2; c++) env.mem.map(env.roots[c], va, pa[c], level, PteLeafRwx);
    what = $sformatf("%s IDs, %s page, core %0d first, delay %0d", shared ? "shared" : "per-core",
                     level > 0 ? "2 MiB" : "4 KiB", first, delay);

    a = env.cores[first].alloc_mem(va + offset, AccLoad);
    if (delay < 0) begin
      wait_done(a);
      drain(20000, 40);
    end else begin
      wait_accepted(a);
      tick(delay);
    end
    b = env.cores[second].alloc_mem(va + offset + 64'h8, AccLoad);
    wait_done(a);
    wait_done(b);
    expect_pa(first, a, pa[first], level, what);
    expect_pa(second, b, pa[second], level, what);
    if (shared && delay < 0 && b.path == PathL2) core_tag_l2++;
    drain(20000, 40);

    // Both translations are now in the slices and the DTLBs. The ITLBs miss,
    // so each fetch looks the VA up in the slice, which holds it twice.
    for (int k = 0; k < 4; k++) begin
      int      c  = k % 2 == 0 ? second : first;
      tb_instr in = env.cores[c].alloc_mem(va + offset + 64'(16 * (k + 2)), k < 2 ? AccFetch : AccLoad);
      wait_done(in);
      expect_pa(c, in, pa[c], level, what);
      if (shared && k == 0 && in.path == PathL2) core_tag_l2++;
      drain(20000, 20);
    end
  endtask

  task automatic test_core_tag();
    int delays [4] = '{-1, 0, 3, 30};
    build_tables(8, 0);
    env.asids[1]                = env.asids[0];
    env.cores[1].csr.satp_asid  = env.cores[0].csr.satp_asid;
    reset_cluster();
    axi_latency(40, 40);
    tick(4);
    for (int level = 0; level < 2; level++)
      for (int first = 1; first >= 0; first--)
        foreach (delays[d]) core_tag_round(level, first, delays[d], 0);

    // Clean everything, declare the IDs cluster-wide and give both cores one
    // table. With two tables that only agree, a merged walk reads a path the
    // testbench cannot tie to the second core, which would then count the
    // answer as an L2 hit.
    env.roots[1]               = env.roots[0];
    env.cores[1].csr.satp_ppn  = env.cores[0].csr.satp_ppn;
    begin
      tb_instr fence = env.cores[0].alloc_fence(1, 0, 1, 0);
      wait_done(fence);
      drain(20000, 20);
    end
    apb_write(RegCtrl, 32'h1, 4'h1);
    tick(2);
    core_tag_l2 = 0;
    for (int level = 0; level < 2; level++)
      for (int first = 1; first >= 0; first--)
        foreach (delays[d]) core_tag_round(level, first, delays[d], 1);
    $display("shared IDs: %0d second-core accesses answered from the slice", core_tag_l2);
    require(core_tag_l2 > 0, "with shared IDs no core used a translation another core promoted");
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Withdrawal of a refused request (review case R2-4)
  // ---------------------------------------------------------------------------
  // Every active core holds its oldest instruction back while younger misses
  // on slow memory fill its miss handler: distinct pages fill the entries
  // (merge_pages zero), a few pages with many merged requests fill the waiter
  // slots. Once a younger request is refused, the core withdraws it and
  // presents the oldest, which must get in through the reserve.
  vaddr_t withdraw_hit_va [Cores];

  task automatic withdraw_round(int active, int younger, int merge_pages, int oldest_kind,
                                int delay);
    tb_instr oldest [Cores];
    tb_instr later [Cores][$];
    int      held [Cores];
    longint  start;
    longint  shown;
    for (int c = 0; c < active; c++) begin
      tb_core cm = env.cores[c];
      vaddr_t pages [$];
      case (oldest_kind)
        0: oldest[c] = cm.alloc_mem(new_page(c, PteLeafRw), AccLoad, PrivS, "oldest");
        1: oldest[c] = cm.alloc_mem(new_page(c, PteLeafRwx), AccFetch, PrivS, "oldest");
        default: oldest[c] = cm.alloc_mem(withdraw_hit_va[c] + 64'h28, AccLoad, PrivS, "oldest");
      endcase
      oldest[c].defer = 1;
      if (merge_pages == 0) begin
        for (int i = 0; i < younger; i++) void'(cm.alloc_mem(new_page(c, PteLeafRw), AccLoad));
      end else begin
        for (int p = 0; p < merge_pages; p++) begin
          pages.push_back(new_page(c, PteLeafRw));
          void'(cm.alloc_mem(pages[p], AccLoad));
        end
        // these join walks already in flight
        for (int i = 0; i < younger; i++) begin
          tb_instr in = cm.alloc_mem(pages[i % merge_pages] + 64'(8 * (i + 1)), AccLoad);
          in.defer = 1;
          later[c].push_back(in);
        end
      end
    end
    if (merge_pages > 0) begin
      tick(40);
      for (int c = 0; c < active; c++)
        for (int i = 0; i < later[c].size(); i++) later[c][i].defer = 0;
    end

    // wait for a refused younger request on every active core
    start = cycle;
    for (int c = 0; c < active; c++) begin
      tb_core cm = env.cores[c];
      while (!(cm.prev_refused && cm.present != null && cm.present != oldest[c])) begin
        if (cycle - start > 300)
          $fatal(1, "withdraw: core %0d never had a younger request refused", c);
        tick();
      end
    end
    tick(delay);
    for (int c = 0; c < active; c++) begin
      tb_core cm = env.cores[c];
      held[c] = 0;
      foreach (cm.rob_q[i])
        if (cm.rob_q[i] != oldest[c] && cm.rob_q[i].kind == KindMem && cm.rob_q[i].accepted &&
            !cm.rob_q[i].answered)
          held[c]++;
      if (merge_pages == 0)
        require(held[c] >= MissEntries - 1,
                $sformatf("core %0d: only %0d younger misses held when the oldest was presented",
                          c, held[c]));
      else
        require(held[c] >= WaiterSlots - 1,
                $sformatf("core %0d: only %0d younger waiters held when the oldest was presented",
                          c, held[c]));
    end

    // withdraw and present the oldest
    shown = cycle;
    for (int c = 0; c < active; c++) oldest[c].defer = 0;
    for (int c = 0; c < active; c++) begin
      wait_accepted(oldest[c], 200);
      $display("withdraw: %0d core(s), %0d younger held, %s, oldest %s accepted %0d cycles after it was presented",
               active, held[c], merge_pages > 0 ? "waiter slots full" : "miss entries full",
               oldest_kind == 0 ? "load miss" : (oldest_kind == 1 ? "fetch miss" : "load hit"),
               oldest[c].accept_cycle - shown - 1);
      require(oldest[c].accept_cycle - shown - 1 <= HeadWaitLimit,
              $sformatf("core %0d: oldest request waited %0d cycles at the port", c,
                        oldest[c].accept_cycle - shown - 1));
    end
    for (int c = 0; c < active; c++) wait_done(oldest[c], 3500);
    drain(30000, 10);
  endtask

  task automatic test_withdraw();
    build_tables(8, 0);
    reset_cluster();
    // warm the page that the hit variant uses
    for (int c = 0; c < Cores; c++) begin
      withdraw_hit_va[c] = new_page(c, PteLeafRw);
      void'(env.cores[c].alloc_mem(withdraw_hit_va[c], AccLoad));
    end
    drain(20000, 20);

    axi_latency(150, 250);
    for (int kind = 0; kind < 3; kind++) begin
      withdraw_round(1, 10, 0, kind, kind * 3);
      withdraw_round(1, 24, 3, kind, 1);
    end
    withdraw_round(1, 8, 0, 0, 40);
    axi_latency(100, 150);
    for (int kind = 0; kind < 2; kind++) begin
      withdraw_round(4, 9, 0, kind, 0);
      withdraw_round(4, 20, 2, kind, 5);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Lookups to sweeping slices
  // ---------------------------------------------------------------------------
  // Core 0 fences its own ASID while cores 1 to 3 (other ASIDs) hit their
  // pages in the slices. Back to back, the fences keep both filter slots busy
  // and the widened scopes wipe the other ASIDs too, which is legal but
  // leaves few L2 hits, so we also space the fences and warm the slices again
  // before each spacing. Every L2 answer is checked against its own bound
  // T + 8 + 20 * (1 + 4 * (n + 1)) once the phase has drained.
  task automatic sweep_warm();
    for (int c = 1; c < Cores; c++) env.cores[c].random_on = 0;
    drain(20000, 20);
    for (int i = 0; i < 200; i += 8) begin
      tb_instr last [Cores];
      for (int c = 1; c < Cores; c++)
        for (int j = 0; j < 8; j++) last[c] = env.cores[c].alloc_mem(env.cores[c].pages[i + j].va, AccLoad);
      for (int c = 1; c < Cores; c++) wait_done(last[c]);
    end
    drain();
  endtask

  // Every L2 answer so far is checked against its own n by the bench's
  // bound check, and the lookup of its page must have been seen
  task automatic sweep_check();
    for (int c = 1; c < Cores; c++) env.l2_bound.check_core(c, cycle);
    for (int c = 1; c < Cores; c++) env.cores[c].mem_log.delete();
    for (int c = 1; c < Cores; c++) env.slice_answers[c].delete();
  endtask

  // Lookups already waiting when a sweep starts: the loads of cores 1 to 3
  // and core 0's fence are issued at every offset between -12 and 6 cycles
  // of each other, on pages that only the slices still hold
  task automatic sweep_waiting_lookups();
    int     earlier = env.l2_bound.at_sweep_start;
    sweep_warm();
    drain(20000, 100);
    for (int offset = -12; offset <= 6; offset++) begin
      int      pick = 3 * (offset + 12);
      tb_instr loads [$];
      tb_instr fence;
      if (offset < 0) begin
        fence = env.cores[0].alloc_fence(1, 0, 0, env.asids[0]);
        tick(-offset);
      end
      for (int c = 1; c < Cores; c++)
        for (int j = 0; j < 3; j++) loads.push_back(env.cores[c].alloc_mem(env.cores[c].pages[pick + j].va + 8, AccLoad));
      if (offset >= 0) begin
        tick(offset);
        fence = env.cores[0].alloc_fence(1, 0, 0, env.asids[0]);
      end
      foreach (loads[i]) wait_done(loads[i]);
      wait_done(fence);
      drain(20000, 100);
    end
    sweep_check();
    $display("sweep bound: %0d directed lookups were waiting when a sweep of their slice started",
             env.l2_bound.at_sweep_start - earlier);
    require(env.l2_bound.at_sweep_start > earlier, "no directed lookup was waiting when a sweep started");
  endtask

  task automatic test_sweep_bound();
    tb_core c0    = env.cores[0];
    int     gaps [3] = '{120, 60, 0};
    int     k_max = -1;
    longint stop;
    env.setup_contexts();
    for (int c = 1; c < Cores; c++) begin
      tb_core cm = env.cores[c];
      cm.csr.mstatus_sum = 1;
      for (int i = 0; i < 200; i++) cm.pages.push_back('{new_page(c, PteLeafRw), 0});
      cm.store_pct   = 0;
      cm.fetch_pct   = 0;
      cm.machine_pct = 0;
      cm.user_pct    = 0;
      cm.odd_va_pct  = 0;
      cm.branch_pct  = 2;
      cm.nop_pct     = 5;
      cm.trap_pct    = 0;
      cm.page_window = 200;
      cm.keep_log    = 1;
    end
    env.keep_slice_answers = 1;
    env.l2_bound.strict = 1;
    reset_cluster();
    axi_latency(30, 50);
    // The largest bound of the interface (n = 7) holds for every L2 answer
    // at once; each answer's own n is checked after the phase.
    env.l2_k_limit = 330;
    sweep_waiting_lookups();
    // first one request in flight per core, then up to 24
    for (int phase = 0; phase < 6; phase++) begin
      int     g         = phase % 3;
      int     in_flight = phase < 3 ? 1 : 24;
      int     l2_before;
      int     fences = 0;
      for (int c = 1; c < Cores; c++) env.cores[c].max_in_flight = in_flight;
      sweep_warm();
      for (int c = 1; c < Cores; c++) env.cores[c].random_on = 1;
      l2_before    = env.hist.count(PathL2);
      env.l2_k_max = -1;
      stop = cycle + 1500;
      while (cycle < stop) begin
        tb_instr fence = c0.alloc_fence(1, 0, 0, env.asids[0]);
        wait_done(fence);
        fences++;
        tick(gaps[g]);
      end
      drain();
      sweep_check();
      $display("sweep bound: %0d in flight per core, fences %0d cycles apart (%0d fences), %0d L2 answers, largest k %0d",
               in_flight, gaps[g], fences, env.hist.count(PathL2) - l2_before, env.l2_k_max);
      if (env.l2_k_max > k_max) k_max = env.l2_k_max;
    end
    drain();
    env.l2_bound.check_all();
    $display("sweep bound: largest k %0d over %0d L2 answers", k_max, env.hist.count(PathL2));
    require(env.hist.count(PathL2) > 200, "too few L2 answers during the sweeps");
    require(env.l2_bound.checked == env.hist.count(PathL2),
            $sformatf("%0d L2 answers but %0d checked against their own n", env.hist.count(PathL2),
                      env.l2_bound.checked));
  endtask

  // ---------------------------------------------------------------------------
  // Fence epochs around walk results and promotions
  // ---------------------------------------------------------------------------
  // Cores 1 and 2 miss one page and retire as soon as they are answered.
  // Core 3 remaps the page and fences it at an offset from the cycle the walk
  // result is expected, so the fence meets the walk, its result or its
  // promotion in transit. Every access accepted after the acknowledgment must
  // see the new mapping, on every core and through every structure.
  // Point the level-1 PTE of va at a new level-0 table. A walk that read the
  // old pointer before the fence then finds the old leaf after it.
  function automatic void remap_table(int core, vaddr_t va, paddr_t pa);
    paddr_t slot  = env.mem.pte_addr(env.roots[core], va, 1);
    paddr_t leaves = env.mem.alloc_table();
    env.mem.write(leaves + 56'(va[20:12]) * 8, {10'b0, 44'(pa >> 12), 2'b0, PteLeafRwx});
    env.mem.write(slot, {10'b0, 44'(leaves >> 12), 2'b0, PteV});
  endfunction

  task automatic epoch_run(int offset, bit shared, bit table_move, int walk_cycles);
    vaddr_t  va = spare_va();
    paddr_t  pa_old [Cores];
    paddr_t  pa_new [Cores];
    tb_instr first;
    tb_instr merged;
    tb_instr fence;
    longint  target;
    string   what;
    for (int c = 0; c < Cores; c++) begin
      pa_old[c] = shared && c > 0 ? pa_old[0] : random_pa(0);
      pa_new[c] = shared && c > 0 ? pa_new[0] : random_pa(0);
      if (!shared || c == 0) env.mem.map(env.roots[c], va, pa_old[c], 0, PteLeafRwx);
    end
    what = $sformatf("%s IDs, %s, fence at offset %0d", shared ? "shared" : "per-core",
                     table_move ? "table moved" : "leaf changed", offset);

    first = env.cores[1].alloc_mem(va, AccLoad);
    wait_accepted(first);
    tick(2);
    merged = env.cores[2].alloc_mem(va + 64'h8, AccLoad);
    target = first.accept_cycle + walk_cycles + offset - 1;
    while (cycle < target) tick();
    for (int c = 0; c < Cores; c++)
      if (!shared || c == 0) begin
        if (table_move) remap_table(c, va, pa_new[c]);
        else change_pte(c, va, 0, pa_new[c], PteLeafRwx);
      end
    fence = env.cores[3].alloc_fence(0, va, !shared || offset % 2 == 0, env.asids[1]);
    wait_done(fence);
    wait_done(first);
    $display("epoch window: %s, fence accepted %0d cycles from the walk answer, first load %s",
             what, fence.accept_cycle - first.answer_cycle,
             first.rsp.pa == page_pa(pa_old[1], va, 0) ? "old" : "new");

    // after the acknowledgment, right away and then a little later
    for (int round = 0; round < 4; round++) begin
      tb_instr after [Cores];
      for (int c = 0; c < Cores; c++)
        after[c] = env.cores[c].alloc_mem(va + 64'(16 * (round * Cores + c + 1)),
                                          round == 2 ? AccFetch : AccLoad);
      for (int c = 0; c < Cores; c++) begin
        wait_done(after[c]);
        expect_pa(c, after[c], pa_new[c], 0, what);
      end
      tick(round * 6);
    end
    wait_done(merged);
    drain(20000, 20);
  endtask

  task automatic test_epoch_window();
    int walk_cycles = 0;
    build_tables(8, 0);
    reset_cluster();
    axi_latency(8, 8);
    tick(4);
    for (int shared = 0; shared < 2; shared++) begin
      if (shared) begin
        tb_instr fence = env.cores[0].alloc_fence(1, 0, 1, 0);
        wait_done(fence);
        drain(20000, 20);
        for (int c = 1; c < Cores; c++) begin
          env.cores[c].csr.satp_asid = env.cores[0].csr.satp_asid;
          env.cores[c].csr.satp_ppn  = env.cores[0].csr.satp_ppn;
          env.roots[c]               = env.roots[0];
          env.asids[c]               = env.asids[0];
        end
        apb_write(RegCtrl, 32'h1, 4'h1);
        tick(2);
      end

      // the walk time of a lone miss, with the second core's request beside it
      for (int i = 0; i < 3; i++) begin
        vaddr_t  va    = spare_va();
        tb_instr first;
        tb_instr other;
        env.mem.map(env.roots[1], va, random_pa(0), 0, PteLeafRwx);
        if (!shared) env.mem.map(env.roots[2], va, random_pa(0), 0, PteLeafRwx);
        first = env.cores[1].alloc_mem(va, AccLoad);
        wait_accepted(first);
        tick(2);
        other = env.cores[2].alloc_mem(va + 64'h8, AccLoad);
        wait_done(first);
        wait_done(other);
        walk_cycles = first.answer_cycle - first.accept_cycle;
        drain(20000, 20);
      end
      $display("epoch window: %s IDs, a walk answers %0d cycles after acceptance",
               shared ? "shared" : "per-core", walk_cycles);
      require(env.cores[1].rob_q.size() == 0 && walk_cycles > 20, "no walk time measured");

      for (int offset = -10; offset <= 10; offset++) epoch_run(offset, shared, 0, walk_cycles);
      // a new leaf table catches walks that read the old level-1 pointer
      // before the fence, from that read to the answer
      for (int offset = 4 - walk_cycles; offset <= 4; offset += offset < -12 ? 4 : 1)
        epoch_run(offset, shared, 1, walk_cycles);
    end
    drain();
  endtask
