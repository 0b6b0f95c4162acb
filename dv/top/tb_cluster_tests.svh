// Cluster tests, selected by +TEST=name

  // Register offsets
  localparam logic [ApbAddrWidth-1:0] RegId          = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegConfig      = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegCtrl        = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegClusterMask = 12'h00c;
  localparam logic [ApbAddrWidth-1:0] RegErrStatus   = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegFenceCount  = 12'h014;

  function automatic logic [ApbAddrWidth-1:0] reg_load(int s);
    return ApbAddrWidth'(12'h040 + 4 * s);
  endfunction

  function automatic logic [ApbAddrWidth-1:0] reg_event(int c, int e);
    return ApbAddrWidth'(12'h100 + 12'h020 * c + 4 * e);
  endfunction

  // ---------------------------------------------------------------------------
  // Basic traffic
  // ---------------------------------------------------------------------------
  task automatic test_smoke();
    tb_core  cm = env.cores[0];
    tb_instr first [$];
    tb_instr again [$];
    build_tables(16, 0);
    reset_cluster();
    tick(4);
    for (int i = 0; i < 8; i++) first.push_back(cm.alloc_mem(cm.pages[i].va + 64'h18, AccLoad));
    foreach (first[i]) wait_done(first[i]);
    tick(40);
    for (int i = 0; i < 8; i++) again.push_back(cm.alloc_mem(cm.pages[i].va + 64'h20, AccLoad));
    foreach (again[i]) wait_done(again[i]);
    void'(cm.alloc_mem(64'h0000_0000_1234_5678, AccLoad, PrivM));
    void'(cm.alloc_mem(64'h8000_0000_0000_1000, AccLoad));
    drain();
    require(env.hist.count(PathWalk) >= 8, "the first accesses did not walk");
    foreach (again[i])
      if (again[i].rsp.cause == CauseNone)
        require(again[i].path == PathHit, $sformatf("repeat access %0d did not hit at T+2", i));
  endtask

  // Random traffic on some cores: wrong paths, traps, interrupts, fences,
  // page-table changes, AXI reordering and backpressure
  task automatic test_random(int active, int cycles, bit with_fences, bit change_ptes,
                             int hot_pct = 80, bit shared = 0, bit stress = 0);
    build_tables(40, 10);
    // with cluster-wide ASIDs every core runs in core 0's address space
    if (shared)
      for (int c = 1; c < Cores; c++) begin
        env.cores[c].csr.satp_asid = env.cores[0].csr.satp_asid;
        env.cores[c].csr.satp_ppn  = env.cores[0].csr.satp_ppn;
        env.cores[c].pages         = env.cores[0].pages;
        env.roots[c]               = env.roots[0];
        env.asids[c]               = env.asids[0];
      end
    reset_cluster();
    if (shared) begin
      tick(3);
      apb_write(RegCtrl, 32'h1, 4'h1);
    end
    if (stress) axi_latency(5, 300, 40, 30);
    else axi_latency(20, 90, 70, 20);
    for (int c = 0; c < active; c++) begin
      tb_core cm = env.cores[c];
      cm.random_on      = 1;
      cm.fence_pct      = with_fences ? 4 : 0;
      cm.probe_fence_pct = with_fences ? 30 : 0;
      cm.interrupt_pct  = 1;
      cm.branch_pct     = 6;
      cm.trap_pct       = 5;
      cm.page_window    = stress ? 8 : 24;
      cm.hot_pct        = hot_pct;
      if (stress) begin
        cm.fence_pct  = 15;
        cm.branch_pct = 10;
      end
    end
    for (int t = 0; t < cycles; t += 50) begin
      tick(50);
      if (change_ptes && $urandom_range(stress ? 2 : 9) == 0) begin
        int     c    = $urandom_range(active - 1);
        page_t  page = env.cores[c].pages[$urandom_range(23)];
        paddr_t pa   = paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000});
        if (page.level == 0) change_pte(c, page.va, 0, pa, env.random_flags(10));
      end
    end
    drain();
    // the stress variant saturates AXI, so it answers far fewer requests
    require(env.answers_checked > (stress ? 50 : 200), "too few answers");
    require(env.hist.count(PathHit) > (stress ? 5 : 20), "too few hit-lane answers");
    require(env.hist.count(PathWalk) > 20, "too few walks");
  endtask

  // DR-07: four cores with more pages than their L1s hold, so most answers
  // come from the slices
  task automatic test_l2hit(int active, int cycles);
    tb_instr warm [$];
    env.setup_contexts();
    for (int c = 0; c < Cores; c++) begin
      env.build_core_tables(c, 200, 0, 0, 0, 64'h0000_1000_0000_0000 + 64'(c) * 64'h0000_0100_0000_0000);
      env.cores[c].csr.mstatus_sum = 1;
    end
    reset_cluster();
    axi_latency(30, 50);
    // warm the slices, one pass per core, retiring as we go
    for (int i = 0; i < 200; i += 8) begin
      tb_instr last [Cores];
      for (int c = 0; c < active; c++)
        for (int j = 0; j < 8; j++) last[c] = env.cores[c].alloc_mem(env.cores[c].pages[i + j].va, AccLoad);
      for (int c = 0; c < active; c++) wait_done(last[c]);
    end
    drain();
`ifdef GDT_TB_STATE
    u_state.snapshot(0);
    $display("after the warm pass:");
    u_state.print_counts(0);
`endif
    for (int c = 0; c < active; c++) begin
      tb_core cm = env.cores[c];
      cm.random_on      = 1;
      cm.store_pct      = 0;
      cm.fetch_pct      = 0;
      cm.machine_pct    = 0;
      cm.user_pct       = 0;
      cm.odd_va_pct     = 0;
      cm.branch_pct     = 2;
      cm.nop_pct        = 5;
      cm.trap_pct       = 0;
      cm.page_window    = 200;
    end
    tick(cycles);
    drain();
    require(env.hist.count(PathL2) > 100, "fewer than 100 answers came from the slices");
  endtask

  // ---------------------------------------------------------------------------
  // Fences
  // ---------------------------------------------------------------------------
  // A PTE changes and a fence of each form follows; after the acknowledgment
  // only the new translation is legal, on every core
  task automatic test_fence_stale();
    build_tables(16, 0);
    reset_cluster();
    for (int form = 0; form < 4; form++) begin
      for (int fencer = 0; fencer < 2; fencer++) begin
        tb_core  c0 = env.cores[0];
        tb_core  cf = env.cores[fencer];
        vaddr_t  va = new_page(0, PteLeafRw);
        tb_instr in;
        tb_instr fence;
        paddr_t  pa;
        in = c0.alloc_mem(va, AccLoad);
        wait_done(in);
        tick(20);
        in = c0.alloc_mem(va + 8, AccLoad);
        wait_done(in);
        pa = paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000});
        change_pte(0, va, 0, pa, PteLeafRw);
        fence = cf.alloc_fence(form[0], va + 64'h123, form[1], env.asids[0]);
        wait_done(fence);
        tick(2);
        in = c0.alloc_mem(va + 16, AccLoad);
        wait_done(in);
        require(in.rsp.pa == {pa[55:12], 12'h010},
                $sformatf("form %0d from core %0d: stale translation after the fence", form, fencer));
        drain(20000, 20);
      end
    end
    // a global page survives an ASID fence but not an address fence
    begin
      tb_core  c0 = env.cores[0];
      vaddr_t  va = new_page(0, PteLeafRw | PteG);
      tb_instr in = c0.alloc_mem(va, AccLoad);
      tb_instr fence;
      paddr_t  pa = paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000});
      wait_done(in);
      drain(20000, 20);
      change_pte(0, va, 0, pa, PteLeafRw | PteG);
      fence = c0.alloc_fence(1, 0, 0, env.asids[0]);
      wait_done(fence);
      in = c0.alloc_mem(va, AccLoad);
      wait_done(in);
      fence = c0.alloc_fence(0, va, 1, 0);
      wait_done(fence);
      in = c0.alloc_mem(va, AccLoad);
      wait_done(in);
      require(in.rsp.pa == {pa[55:12], 12'h000}, "global page stale after an address fence");
    end

    // SINVAL.VMA takes effect once the SFENCE.INVAL.IR behind it is
    // answered; the ordering forms and the guest forms are acknowledged and
    // leave these translations legal either way
    for (int k = 0; k < 7; k++) begin
      access_e kinds [7] = '{AccSinvalVma, AccSfenceWInval, AccSfenceInvalIr, AccHfenceVvma,
                             AccHfenceGvma, AccHinvalVvma, AccHinvalGvma};
      tb_core  c0 = env.cores[0];
      vaddr_t  va = new_page(0, PteLeafRw);
      tb_instr in = c0.alloc_mem(va, AccLoad);
      tb_instr fence;
      paddr_t  pa = paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000});
      wait_done(in);
      drain(20000, 20);
      change_pte(0, va, 0, pa, PteLeafRw);
      fence = c0.alloc_fence(0, va, 1, 0, kinds[k]);
      wait_done(fence);
      if (kinds[k] == AccSinvalVma) begin
        fence = c0.alloc_fence(0, va, 1, 0, AccSfenceInvalIr);
        wait_done(fence);
      end
      in = c0.alloc_mem(va + 8, AccLoad);
      wait_done(in);
      if (kinds[k] == AccSinvalVma)
        require(in.rsp.pa == {pa[55:12], 12'h008}, "stale translation after SINVAL.VMA");
      drain(20000, 5);
    end
    drain();
  endtask

  // Shootdown bounds with all eight walks in flight and shadow buffers full
  task automatic test_shootdown_bound();
    longint  bound_addr = 24;
    longint  bound_wide = 300;
    longint  bound_group = 48;
    tb_instr holds [Cores];
    tb_instr fence;
    int      page;
    build_tables(60, 0);
    for (int c = 0; c < Cores; c++) env.cores[c].csr.mstatus_sum = 1;
    reset_cluster();
    axi_latency(40, 40);

    // full shadow buffers on cores 1 to 3: sixteen answered loads each,
    // held behind an unretired instruction
    for (int c = 1; c < Cores; c++) begin
      holds[c] = env.cores[c].alloc_nop();
      holds[c].hold = 1;
      for (int i = 0; i < 16; i++) void'(env.cores[c].alloc_mem(env.cores[c].pages[i].va, AccLoad));
    end
    while (env.outstanding() > 0) tick();

    for (int round = 0; round < 3; round++) begin
      // eight walks in flight, held long in memory
      axi_latency(600, 600);
      page = 16 + round * 4;
      for (int c = 1; c < Cores; c++)
        for (int i = 0; i < 3; i++) void'(env.cores[c].alloc_mem(env.cores[c].pages[page + i].va, AccLoad));
      begin
        longint start = cycle;
        while (env.axi.outstanding() < 8) begin
          if (cycle - start > 200) $fatal(1, "only %0d walk reads in flight", env.axi.outstanding());
          tick();
        end
      end
      tick(5);
      case (round)
        0: fence = env.cores[0].alloc_fence(0, env.cores[1].pages[3].va, 1, 0);
        1: fence = env.cores[0].alloc_fence(1, 0, 0, env.asids[2]);
        default: fence = env.cores[0].alloc_fence(1, 0, 1, 0);
      endcase
      wait_done(fence);
      $display("fence form %0d with %0d reads in flight: %0d cycles (bound %0d)", round,
               env.axi.outstanding(), env.cores[0].fence_latency[$],
               round == 0 ? bound_addr : bound_wide);
      axi_latency(40, 40);
      while (env.outstanding() > 0) tick();
    end

    // four fences at once
    foreach (holds[c]) if (holds[c] != null) holds[c].hold = 0;
    drain(20000, 20);
    for (int c = 0; c < Cores; c++)
      for (int i = 0; i < 4; i++) void'(env.cores[c].alloc_mem(env.cores[c].pages[40 + i].va, AccLoad));
    while (env.outstanding() > 0) tick();
    drain(20000, 5);
    begin
      tb_instr four [Cores];
      for (int c = 0; c < Cores; c++) four[c] = env.cores[c].alloc_fence(0, env.cores[c].pages[c].va, 1, 0);
      for (int c = 0; c < Cores; c++) wait_done(four[c]);
      for (int c = 0; c < Cores; c++)
        $display("simultaneous fence from core %0d: %0d cycles (bound %0d)", c,
                 env.cores[c].fence_latency[$], bound_group);
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Review findings
  // ---------------------------------------------------------------------------
  // DR-04: eight D-clear stores ahead of an unresolved oldest load
  task automatic test_dr04(int active);
    tb_instr oldest [Cores];
    build_tables(16, 0);
    reset_cluster();
    axi_latency(100, 100);
    for (int c = 0; c < active; c++) begin
      tb_core cm = env.cores[c];
      oldest[c] = cm.alloc_mem(cm.pages[0].va, AccLoad);
      oldest[c].defer = 1;
      for (int i = 0; i < 8; i++) void'(cm.alloc_mem(new_page(c, PteLeafRw & ~PteD), AccStore));
    end
    tick(60);
    for (int c = 0; c < active; c++) oldest[c].defer = 0;
    begin
      longint start = cycle;
      for (int c = 0; c < active; c++) begin
        wait_accepted(oldest[c], 100);
        $display("core %0d: oldest load accepted %0d cycles after it was presented", c,
                 oldest[c].accept_cycle - start);
        require(oldest[c].accept_cycle - start <= 16,
                $sformatf("core %0d: oldest load waited %0d cycles at the port", c,
                          oldest[c].accept_cycle - start));
      end
    end
    for (int c = 0; c < active; c++) wait_done(oldest[c]);
    drain();
  endtask

  // DR-08: a squash of everything at the head with a miss in flight, then the
  // same ROB index reused for another page; and retire with squash in one cycle
  task automatic test_dr08();
    tb_core cm = env.cores[0];
    build_tables(16, 0);
    reset_cluster();
    axi_latency(60, 60);
    for (int delay = 2; delay < 200; delay += 23) begin
      tb_instr first = cm.alloc_mem(new_page(0), AccLoad);
      tb_instr second;
      rob_idx_t rob = first.rob;
      wait_accepted(first);
      tick(delay);
      if (first.answered) begin
        drain(20000, 5);
        continue;
      end
      cm.squash_all();
      tick();
      second = cm.alloc_mem(new_page(0), AccLoad);
      require(second.rob == rob, "ROB index not reused");
      wait_done(second);
      drain(20000, 5);
    end

    // the same with every miss entry busy, and each index reused
    for (int delay = 3; delay < 240; delay += 41) begin
      tb_instr first [$];
      tb_instr second [$];
      for (int i = 0; i < 8; i++) first.push_back(cm.alloc_mem(new_page(0), i % 3 == 0 ? AccStore : AccLoad));
      tick(delay);
      cm.squash_all();
      tick();
      for (int i = 0; i < 8; i++) second.push_back(cm.alloc_mem(new_page(0), AccLoad));
      foreach (second[i]) wait_done(second[i]);
      drain(20000, 5);
    end

    // the same while the other cores keep every walk context busy
    axi_latency(30, 120, 70, 10);
    for (int delay = 3; delay < 400; delay += 57) begin
      tb_instr first [$];
      tb_instr second [$];
      for (int c = 1; c < Cores; c++)
        for (int i = 0; i < 6; i++) void'(env.cores[c].alloc_mem(new_page(c), AccLoad));
      for (int i = 0; i < 8; i++)
        first.push_back(cm.alloc_mem(new_page(0), i % 4 == 0 ? AccFetch : (i % 3 == 0 ? AccStore : AccLoad)));
      tick(delay);
      cm.squash_all();
      tick();
      for (int i = 0; i < 8; i++) second.push_back(cm.alloc_mem(new_page(0), i % 2 ? AccFetch : AccLoad));
      foreach (second[i]) wait_done(second[i]);
      drain(20000, 5);
    end
    axi_latency(60, 60);

    // a squash of everything with misses in flight, then a fence at the head
    // and new requests on the indices of the squashed misses
    for (int delay = 5; delay < 200; delay += 13) begin
      tb_instr first [$];
      tb_instr second [$];
      tb_instr fence;
      for (int i = 0; i < 6; i++) first.push_back(cm.alloc_mem(new_page(0), i % 2 ? AccFetch : AccLoad));
      tick(delay);
      cm.squash_all();
      tick();
      fence = cm.alloc_fence(delay % 2, cm.pages[1].va, 1, 0);
      wait_done(fence);
      for (int i = 0; i < 6; i++) second.push_back(cm.alloc_mem(new_page(0), i % 2 ? AccFetch : AccLoad));
      foreach (second[i]) wait_done(second[i]);
      drain(20000, 5);
    end

    // a started fence squashed with everything else is not answered, and the
    // port works again afterwards
    for (int delay = 0; delay < 30; delay += 3) begin
      tb_instr fence = cm.alloc_fence(delay % 2, cm.pages[3].va, 1, 0);
      tb_instr after;
      wait_accepted(fence);
      tick(delay);
      if (fence.answered) continue;
      cm.squash_all();
      tick(40);
      after = cm.alloc_mem(cm.pages[4].va, AccLoad);
      wait_done(after);
      drain(20000, 5);
    end

    // retire and squash in the same cycle
    for (int delay = 0; delay < 6; delay++) begin
      tb_instr a = cm.alloc_mem(cm.pages[1].va, AccLoad);
      tb_instr b;
      tb_instr c;
      a.hold = 1;
      b = cm.alloc_mem(new_page(0), AccLoad);
      c = cm.alloc_mem(new_page(0), AccStore);
      b.hold = 1;
      c.hold = 1;
      wait_done(a);
      tick(delay);
      // a retires in the drive of this cycle, then the squash is judged
      // against the new pointer, which removes b and c
      a.hold = 0;
      cm.squash(a.rob);
      tick(2);
      require(cm.retired_count > 0 && cm.rob_q.size() == 0, "retire and squash left work behind");
      b = cm.alloc_mem(cm.pages[2].va, AccLoad);
      wait_done(b);
      drain(20000, 5);
    end
    drain();
  endtask

  // DR-09: squash, then the same load again on the correct path a few cycles
  // later, with a second core asking for the same page around the abandon
  task automatic test_dr09();
    tb_core c0 = env.cores[0];
    tb_core c1 = env.cores[1];
    build_tables(16, 0);
    reset_cluster();
    axi_latency(50, 50);
    for (int gap = 0; gap < 8; gap++) begin
      vaddr_t  va = new_page(0);
      tb_instr branch = c0.alloc_branch(1, 1000000);
      tb_instr wrong  = c0.alloc_mem(va, AccLoad);
      tb_instr again;
      tb_instr other;
      wait_accepted(wrong);
      tick(20 + gap);
      branch.resolve_at = cycle;
      if (gap >= 4) other = c1.alloc_mem(c1.pages[gap].va, AccLoad);
      tick(1 + gap % 4);
      again = c0.alloc_mem(va, AccLoad);
      wait_done(again);
      if (other != null) wait_done(other);
      drain(20000, 5);
    end

    // the same after a squash of everything, with the reissued fetch on the
    // page and ROB index of a squashed one and other misses in flight
    for (int gap = 0; gap < 40; gap += 3) begin
      tb_instr old_fetch;
      tb_instr again [$];
      vaddr_t  va = new_page(0, PteLeafRwx);
      old_fetch = c0.alloc_mem(va + 64'h10, AccFetch);
      for (int i = 0; i < 6; i++) void'(c0.alloc_mem(new_page(0), i % 2 ? AccStore : AccLoad));
      wait_accepted(old_fetch);
      tick(20 + gap * 5);
      c0.squash_all();
      tick();
      again.push_back(c0.alloc_mem(va + 64'h590, AccFetch));
      for (int i = 0; i < 6; i++) again.push_back(c0.alloc_mem(new_page(0), AccLoad));
      foreach (again[i]) wait_done(again[i]);
      drain(20000, 5);
    end

    // with cluster-wide ASIDs core 1 shares core 0's tables, so its miss on
    // the same page can merge into the walk that core 0's squash abandons
    apb_write(RegCtrl, 32'h1, 4'h1);
    c1.csr.satp_asid = c0.csr.satp_asid;
    c1.csr.satp_ppn  = c0.csr.satp_ppn;
    tick(2);
    for (int offset = -4; offset <= 4; offset++) begin
      vaddr_t  va = new_page(0);
      tb_instr branch = c0.alloc_branch(1, 1000000);
      tb_instr wrong  = c0.alloc_mem(va, AccLoad);
      tb_instr other;
      wait_accepted(wrong);
      tick(30);
      if (offset < 0) begin
        other = c1.alloc_mem(va + 8, AccLoad);
        tick(-offset);
        branch.resolve_at = cycle;
      end else begin
        branch.resolve_at = cycle;
        tick(offset);
        other = c1.alloc_mem(va + 8, AccLoad);
      end
      wait_done(other);
      drain(20000, 5);
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Errors and resets
  // ---------------------------------------------------------------------------
  task automatic test_axi_error();
    tb_core cm = env.cores[0];
    build_tables(16, 0);
    for (int i = 0; i < 4; i++) begin
      env.mem.error_at[env.mem.pte_addr(env.roots[0], cm.pages[i].va, 0)] = 1;
    end
    env.mem.error_at[env.mem.pte_addr(env.roots[1], env.cores[1].pages[0].va, 2)] = 1;
    reset_cluster();
    axi_latency(10, 60, 80, 10);
    env.axi.spurious_pct = 20;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 8; i++) void'(cm.alloc_mem(cm.pages[i].va, i % 2 ? AccStore : AccLoad));
      for (int i = 0; i < 4; i++) void'(env.cores[1].alloc_mem(env.cores[1].pages[i].va, AccFetch));
      drain(20000, 20);
    end
    require(env.hist.count(PathWalk) >= 12, "error walks not seen");
    require(env.axi.spurious_sent > 0, "no R beat with a stale ID was sent");
    begin
      logic [31:0] status;
      apb_read(RegErrStatus, status);
      require(status[1:0] == 2'b11, $sformatf("ERR_STATUS %h after error responses and stray R beats", status));
      apb_write(RegErrStatus, 32'h1);
      apb_read(RegErrStatus, status);
      require(status[1:0] == 2'b10, $sformatf("ERR_STATUS %h after clearing bit 0", status));
      apb_write(RegErrStatus, 32'h2);
      apb_expect(RegErrStatus, 32'h0, "ERR_STATUS after clearing");
    end
  endtask

  // Reset alone, with checks on every output while it is held
  task automatic test_reset_only();
    tb_instr in;
    build_tables(8, 0);
    reset_cluster(20);
    tick(30);
    reset_cluster(3);
    tick(2);
    in = env.cores[2].alloc_mem(env.cores[2].pages[0].va, AccLoad);
    wait_done(in);
    drain();
  endtask

  // A request presented from the first cycle after reset is accepted at the
  // first cycle the specification allows
  task automatic test_reset_first();
    build_tables(8, 0);
    for (int round = 0; round < 3; round++) begin
      tb_instr in [Cores];
      rst_ni = 1'b0;
      env.reset_models();
      for (int c = 0; c < Cores; c++) in[c] = env.cores[c].alloc_mem(env.cores[c].pages[round].va, AccLoad);
      tick(4 + round);
      rst_ni = 1'b1;
      rise_cycle = cycle;
      env.note_reset();
      for (int c = 0; c < Cores; c++) begin
        wait_accepted(in[c], 20);
        require(in[c].accept_cycle == rise_cycle + 3,
                $sformatf("core %0d: first request accepted %0d cycles after reset rose, expected 3",
                          c, in[c].accept_cycle - rise_cycle));
      end
      for (int c = 0; c < Cores; c++) wait_done(in[c]);
      tick(10);
    end
    drain();
  endtask

  function automatic int fences_outstanding();
    int n = 0;
    foreach (env.cores[c])
      foreach (env.cores[c].rob_q[i])
        n += env.cores[c].rob_q[i].kind == KindFence && env.cores[c].rob_q[i].accepted &&
             !env.cores[c].rob_q[i].answered;
    return n;
  endfunction

  // Resets in mid-traffic with misses, walks, fences and AXI reads outstanding
  task automatic test_reset_mid();
    build_tables(40, 10);
    reset_cluster();
    axi_latency(30, 120, 80, 10);
    for (int round = 0; round < 4; round++) begin
      for (int c = 0; c < Cores; c++) begin
        env.cores[c].random_on   = 1;
        env.cores[c].page_window = 24;
        env.cores[c].fence_pct   = 6;
      end
      tick($urandom_range(900, 300));
      $display("reset %0d with %0d AXI reads, %0d requests and %0d fences outstanding", round,
               env.axi.outstanding(), env.outstanding(), fences_outstanding());
      reset_cluster($urandom_range(6, 1));
    end
    for (int c = 0; c < Cores; c++) env.cores[c].random_on = 1;
    tick(800);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Squash non-interference: each scenario runs with its wrong-path bursts and
  // without, from reset, and the arrays must end bit for bit equal
  // ---------------------------------------------------------------------------
  bit     ni_burst;
  longint ni_start;
  vaddr_t ni_dclear [$];
  vaddr_t ni_rwx [$];

  task automatic at(longint offset);
    if (cycle > ni_start + offset) return;
    while (cycle < ni_start + offset) tick();
  endtask

  task automatic ni_compare(string scenario);
`ifdef GDT_TB_STATE
    axi_latency(40, 40);
    for (int run = 0; run < 2; run++) begin
      ni_burst = run == 0;
      reset_cluster();
      ni_start = cycle;
      ni_program(scenario);
      drain(40000, 300);
      u_state.snapshot(run);
      tick();
    end
    if (scenario == "selfcheck")
      require(u_state.compare(scenario, 1) > 0, "the comparison missed a correct-path difference");
    else
      void'(u_state.compare(scenario));
`else
    fail("squash comparison needs the state probe (dv/top/tb_state.f)");
`endif
  endtask

  task automatic ni_program(string scenario);
    tb_core cm = env.cores[0];
    case (scenario)
      // random bursts between correct-path accesses
      "random": begin
        for (int step = 0; step < 16; step++) begin
          at(step * 500);
          void'(cm.alloc_mem(cm.pages[(step * 7) % 24].va, step % 5 == 0 ? AccFetch :
                             (step % 3 == 0 ? AccStore : AccLoad)));
          if (ni_burst) begin
            tb_instr branch = cm.alloc_branch(1, 200);
            for (int i = 0; i < 6; i++) begin
              int     pick = $urandom_range(23);
              vaddr_t va   = cm.pages[pick].va;
              case ($urandom_range(2))
                0: void'(cm.alloc_mem(va, AccFetch));
                1: void'(cm.alloc_mem(va, AccStore));
                default: void'(cm.alloc_mem(va, AccLoad));
              endcase
            end
            branch.resolve_at = cycle + $urandom_range(180, 2);
          end
        end
      end
      // DR-02: an older load hits a shadow entry owned by a younger one that
      // is squashed in the cycle after acceptance (same) or one later (next)
      "dr02_same", "dr02_next": begin
        for (int step = 0; step < 6; step++) begin
          vaddr_t  va = cm.pages[step].va;
          tb_instr older;
          tb_instr branch;
          at(step * 600);
          older = cm.alloc_mem(va + 8, AccLoad);
          older.defer = 1;
          branch = cm.alloc_branch(ni_burst, 1000000);
          if (ni_burst) begin
            tb_instr younger = cm.alloc_mem(va, AccLoad);
            wait_done(younger);
          end
          at(step * 600 + 300);
          older.defer = 0;
          wait_accepted(older, 50);
          if (ni_burst) branch.resolve_at = cycle + (scenario == "dr02_next" ? 1 : 0);
          wait_done(older);
        end
      end
      // DR-05: load, mispredicted branch, store to the same D-clear page
      "dr05": begin
        for (int step = 0; step < 6; step++) begin
          vaddr_t  va = ni_dclear[step];
          tb_instr load;
          tb_instr branch;
          at(step * 600);
          load   = cm.alloc_mem(va, AccLoad);
          branch = cm.alloc_branch(ni_burst, 1000000);
          if (ni_burst) void'(cm.alloc_mem(va + 64'h40, AccStore));
          tick(step * 7);
          if (ni_burst) branch.resolve_at = cycle;
          wait_done(load);
        end
      end
      // DR-06: a wrong-path data access to a page a correct-path fetch is
      // walking (fetch_load), and the reverse (load_fetch)
      "dr06_fetch_load", "dr06_load_fetch": begin
        bit fetch_first = scenario == "dr06_fetch_load";
        for (int step = 0; step < 6; step++) begin
          vaddr_t  va = ni_rwx[step];
          tb_instr right;
          tb_instr branch;
          at(step * 600);
          right  = cm.alloc_mem(va, fetch_first ? AccFetch : AccLoad);
          branch = cm.alloc_branch(ni_burst, 1000000);
          tick(3 + step * 10);
          if (ni_burst) begin
            void'(cm.alloc_mem(va + 64'h80, fetch_first ? AccLoad : AccFetch));
            tick(step * 20);
            branch.resolve_at = cycle;
          end
          wait_done(right);
        end
      end
      // The comparison itself: the first run makes one more correct-path
      // access, which must show as a difference
      "selfcheck": begin
        for (int step = 0; step < 4; step++) begin
          at(step * 400);
          void'(cm.alloc_mem(cm.pages[step].va, AccLoad));
        end
        if (ni_burst) begin
          at(1600);
          void'(cm.alloc_mem(ni_rwx[0], AccLoad));
        end
      end
      "ad_park", "ad_dr05", "ad_head_squash": ad_ni_program(scenario);
      default: $fatal(1, "unknown squash scenario %s", scenario);
    endcase
  endtask

  // The tables must not change between the two runs, so every page the
  // programs use exists before the first one
  task automatic test_squash_ni(string scenario);
    build_tables(24, 0);
    for (int i = 0; i < 8; i++) begin
      ni_dclear.push_back(new_page(0, PteLeafRw & ~PteD));
      ni_rwx.push_back(new_page(0, PteLeafRwx));
    end
    foreach (env.cores[c]) env.cores[c].start_rob = 8'd200;
    ni_compare(scenario);
  endtask

  // An owner retires in the cycle a fence from another core cleans its
  // shadow entry; every retire offset around the fence is tried
  task automatic test_owner_retire_fence();
    tb_core c0 = env.cores[0];
    tb_core c1 = env.cores[1];
    build_tables(40, 0);
    reset_cluster();
    axi_latency(40, 40);
    for (int offset = 0; offset < 24; offset++) begin
      vaddr_t  va = c0.pages[offset].va;
      tb_instr owner = c0.alloc_mem(va, AccLoad);
      tb_instr fence;
      tb_instr after;
      owner.hold = 1;
      wait_done(owner);
      change_pte(0, va, 0, paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000}),
                 PteLeafRw | PteU);
      fence = c1.alloc_fence(0, va, 1, 0);
      wait_accepted(fence);
      tick(offset);
      owner.hold = 0;
      wait_done(fence);
      tick(2);
      after = c0.alloc_mem(va + 8, AccLoad);
      wait_done(after);
      drain(20000, 10);
    end
    drain();
  endtask

  // A fence from another core lands around the last PTE read of a walk; once
  // it is acknowledged, only the new translation is legal
  task automatic test_fence_race();
    tb_core c0 = env.cores[0];
    tb_core c1 = env.cores[1];
    build_tables(8, 0);
    reset_cluster();
    axi_latency(40, 40);
    for (int offset = 0; offset < 30; offset++) begin
      vaddr_t  va   = new_page(0, PteLeafRw);
      paddr_t  leaf = env.mem.pte_addr(env.roots[0], va, 0);
      tb_instr load = c0.alloc_mem(va, AccLoad);
      tb_instr fence;
      tb_instr after;
      load.hold = 1;
      wait_accepted(load);
      while (!(env.axi.last_ar.exists(leaf) && env.axi.last_ar[leaf] >= load.accept_cycle)) tick();
      tick(offset + 20);
      change_pte(0, va, 0, paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000}), PteLeafRw);
      fence = c1.alloc_fence(0, va, 1, 0);
      wait_done(fence);
      wait_done(load);
      load.hold = 0;
      after = c0.alloc_mem(va + 8, AccLoad);
      wait_done(after);
      tick(30);
      after = c0.alloc_mem(va + 16, AccLoad);
      wait_done(after);
      drain(20000, 5);
    end
    drain();
  endtask

  // A fence is accepted behind older requests of its own core that are still
  // waiting for their walks or their L2 answers
  task automatic test_fence_behind();
    tb_core cm = env.cores[0];
    build_tables(8, 0);
    reset_cluster();
    axi_latency(40, 40);
    for (int count = 1; count <= 8; count++) begin
      tb_instr older [$];
      tb_instr fence;
      for (int i = 0; i < count; i++) older.push_back(cm.alloc_mem(new_page(0), i % 2 ? AccFetch : AccLoad));
      fence = cm.alloc_fence(count % 2, cm.pages[0].va, 1, 0);
      foreach (older[i]) wait_done(older[i]);
      wait_done(fence);
      drain(20000, 5);
    end

    // younger requests are presented, and refused, while the fence is
    // pending; some of them are then squashed by an older branch
    cm.probe_fence_pct = 100;
    for (int round = 0; round < 16; round++) begin
      tb_instr older [$];
      tb_instr younger [$];
      tb_instr branch = null;
      tb_instr fence;
      for (int i = 0; i < 1 + round % 4; i++) older.push_back(cm.alloc_mem(new_page(0), AccLoad));
      fence = cm.alloc_fence(round % 2, cm.pages[0].va, 1, 0);
      if (round % 2) branch = cm.alloc_branch(1, 1000000);
      for (int i = 0; i < 4; i++) younger.push_back(cm.alloc_mem(new_page(0), i % 2 ? AccFetch : AccLoad));
      wait_accepted(fence);
      tick(5 + round * 7);
      if (branch != null) begin
        branch.resolve_at = cycle;
        tick(2);
        younger.delete();
        for (int i = 0; i < 3; i++) younger.push_back(cm.alloc_mem(new_page(0), AccLoad));
      end
      foreach (older[i]) wait_done(older[i]);
      wait_done(fence);
      foreach (younger[i]) wait_done(younger[i]);
      drain(20000, 5);
    end

    // a fence on a wrong path is accepted, younger requests are refused
    // behind it, and the branch squashes all of them before the fence starts
    for (int round = 0; round < 16; round++) begin
      tb_instr older [$];
      tb_instr again [$];
      tb_instr branch;
      tb_instr fence;
      for (int i = 0; i < 1 + round % 3; i++) older.push_back(cm.alloc_mem(new_page(0), AccLoad));
      branch = cm.alloc_branch(1, 1000000);
      fence = cm.alloc_fence(round % 2, cm.pages[0].va, 1, 0);
      for (int i = 0; i < 3; i++) void'(cm.alloc_mem(new_page(0), i % 2 ? AccFetch : AccLoad));
      wait_accepted(fence);
      tick(3 + round * 5);
      branch.resolve_at = cycle;
      tick(1 + round % 3);
      for (int i = 0; i < 4; i++) again.push_back(cm.alloc_mem(new_page(0), AccLoad));
      foreach (older[i]) wait_done(older[i]);
      foreach (again[i]) wait_done(again[i]);
      drain(20000, 5);
    end
    cm.probe_fence_pct = 0;
  endtask

  // A burst of promotions is in flight while another core's fence passes;
  // after the acknowledgment every page must translate with its new PTE
  task automatic test_promote_race();
    tb_core c0 = env.cores[0];
    tb_core c1 = env.cores[1];
    build_tables(8, 0);
    reset_cluster();
    axi_latency(40, 40);
    for (int offset = 0; offset < 24; offset++) begin
      vaddr_t  vas [$];
      tb_instr holder = c0.alloc_nop();
      tb_instr fence;
      tb_instr loads [$];
      holder.hold = 1;
      for (int i = 0; i < 12; i++) begin
        vas.push_back(new_page(0, PteLeafRw));
        loads.push_back(c0.alloc_mem(vas[i], AccLoad));
      end
      foreach (loads[i]) wait_done(loads[i]);
      foreach (vas[i])
        change_pte(0, vas[i], 0, paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000}),
                   PteLeafRw);
      fence = c1.alloc_fence(offset % 3 == 0, vas[offset % 12], offset % 3 != 2, env.asids[0]);
      wait_accepted(fence);
      tick(offset);
      holder.hold = 0;
      wait_done(fence);
      tick(3);
      loads.delete();
      foreach (vas[i]) loads.push_back(c0.alloc_mem(vas[i] + 8, AccLoad));
      foreach (loads[i]) wait_done(loads[i]);
      drain(20000, 5);
      // the same pages again once the L1 has been refilled from the slices
      loads.delete();
      foreach (vas[i]) loads.push_back(c0.alloc_mem(vas[i] + 16, AccLoad));
      foreach (loads[i]) wait_done(loads[i]);
      drain(20000, 5);
    end
  endtask

  // Every core misses in the same cycle, on its own pages and on pages whose
  // tables the cores share
  task automatic test_four_miss();
    build_tables(8, 0);
    reset_cluster();
    axi_latency(40, 40);
    for (int round = 0; round < 12; round++) begin
      tb_instr in [Cores][$];
      int      count = 1 + round % 4;
      for (int c = 0; c < Cores; c++)
        for (int i = 0; i < count; i++) in[c].push_back(env.cores[c].alloc_mem(new_page(c), AccLoad));
      for (int c = 0; c < Cores; c++)
        for (int i = 0; i < in[c].size(); i++) wait_done(in[c][i]);
      drain(20000, 5);
    end
  endtask

  // Registers: identification, control, clamped loads, unmapped words, sticky
  // errors and the event counters against the answers seen at the ports
  task automatic test_apb_regs();
    logic [31:0] data;
    tb_core      cm = env.cores[2];
    tb_instr     in;
    int          lookups_hit = 0;
    logic [ApbAddrWidth-1:0] unmapped [10] = '{12'h01c, 12'h03c, 12'h064, 12'h07c, 12'h080, 12'h0fc,
                                               12'h118, 12'h11c, 12'h180, 12'hffc};
    build_tables(16, 0);
    reset_cluster();
    tick(4);

    apb_expect(RegId, 32'h4754_0101, "ID");
    apb_expect(RegConfig, 32'h0009_4403, "CONFIG");
    apb_write(RegId, 32'hffff_ffff);
    apb_expect(RegId, 32'h4754_0101, "ID after a write");
    apb_expect(RegCtrl, 32'h0, "CTRL");
    apb_expect(RegClusterMask, 32'h0, "CLUSTER_MASK");
    apb_expect(RegErrStatus, 32'h0, "ERR_STATUS");
    apb_expect(RegFenceCount, 32'h0, "FENCE_COUNT");

    // control bits by byte lane, and CLEAR_EVENTS reads as zero
    apb_write(RegCtrl, 32'h0000_0107, 4'h2);
    apb_expect(RegCtrl, 32'h0, "CTRL after a lane 1 write");
    apb_write(RegCtrl, 32'h0000_0004, 4'h1);
    apb_expect(RegCtrl, 32'h4, "CTRL");
    apb_write(RegCtrl, 32'h0, 4'h1);
    apb_write(RegClusterMask, 32'hffff_ffff);
    apb_expect(RegClusterMask, 32'h0000_ffff, "CLUSTER_MASK");
    apb_write(RegClusterMask, 32'h1234_5678, 4'h1);
    apb_expect(RegClusterMask, 32'h0000_ff78, "CLUSTER_MASK after a lane 0 write");
    apb_write(RegClusterMask, 32'h0);

    // switch loads: reset values, clamping, readback
    for (int s = 0; s < 9; s++) begin
      logic [31:0] reset_word = (s inside {0, 1, 2, 4}) ? 32'h0003_0202 : 32'h0002_0201;
      logic [31:0] limit_word = (s inside {0, 1, 2, 4}) ? 32'h0006_0404 : 32'h0004_0402;
      apb_expect(reg_load(s), reset_word, $sformatf("LOAD_%0d", s));
      apb_write(reg_load(s), 32'hffff_ffff);
      apb_expect(reg_load(s), limit_word, $sformatf("LOAD_%0d after writing all ones", s));
      apb_write(reg_load(s), 32'h0);
      apb_expect(reg_load(s), 32'h0001_0101, $sformatf("LOAD_%0d after writing zero", s));
      apb_write(reg_load(s), reset_word);
      apb_expect(reg_load(s), reset_word, $sformatf("LOAD_%0d restored", s));
    end

    // unmapped words
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], data, 1);
      if (data !== '0) fail($sformatf("unmapped %h reads %h", unmapped[i], data));
      apb_write(unmapped[i], 32'hffff_ffff, 4'hf, 1);
    end
    apb_expect(RegCtrl, 32'h0, "CTRL after unmapped writes");

    // event counters of core 2 against what its port saw
    for (int i = 0; i < 8; i++) begin
      in = cm.alloc_mem(cm.pages[i].va, AccLoad);
      wait_done(in);
    end
    drain(20000, 50);
    for (int i = 0; i < 8; i++) begin
      in = cm.alloc_mem(cm.pages[i].va + 8, AccLoad);
      wait_done(in);
    end
    in = cm.alloc_fence(1, 0, 1, 0);
    wait_done(in);
    in = cm.alloc_fence(0, cm.pages[0].va, 1, 0);
    wait_done(in);
    drain(20000, 20);
    apb_read(reg_event(2, 0), data);
    lookups_hit = data;
    apb_read(reg_event(2, 1), data);
    lookups_hit += data;
    require(lookups_hit == 8, $sformatf("L1 and shadow hit counters of core 2 sum to %0d, expected 8", lookups_hit));
    apb_expect(reg_event(2, 2), 32'd0, "L2_HITS of core 2");
    apb_expect(reg_event(2, 4), 32'd8, "WALKS of core 2");
    apb_expect(reg_event(2, 5), 32'd2, "FENCES of core 2");
    apb_expect(reg_event(1, 4), 32'd0, "WALKS of core 1");
    apb_read(RegFenceCount, data);
    require(data >= 1 && data <= 2, $sformatf("FENCE_COUNT is %0d after two fences", data));
    apb_write(RegCtrl, 32'h0000_0100, 4'h2);
    for (int e = 0; e < 6; e++) apb_expect(reg_event(2, e), 32'd0, $sformatf("EVENT_2_%0d after clear", e));
    apb_expect(RegFenceCount, 32'h0, "FENCE_COUNT after clear");
  endtask

`include "tb_cluster_tests_review.svh"
`include "tb_cluster_tests_epoch.svh"
`include "tb_cluster_tests_held.svh"
`include "tb_cluster_tests_ad.svh"
`include "tb_cluster_tests_atomic.svh"
`include "tb_cluster_tests_port.svh"
`include "tb_cluster_tests_codes.svh"

  // ---------------------------------------------------------------------------
  task automatic run_test(string name);
    bit reset_test;
    bit port_test;
    run_reset_test(name, reset_test);
    if (reset_test) return;
    run_port_test(name, port_test);
    if (port_test) return;
    if (name inside {"reset_only", "reset_first"}) port_start = 2;
    case (name)
      "smoke":              test_smoke();
      "random_1core":       test_random(1, 3000, 0, 0);
      "random_4core":       test_random(4, 3000, 1, 1);
      "random_4core_nofence": test_random(4, 3000, 0, 0);
      "random_4core_hot":   test_random(4, 3000, 1, 1, 100);
      "random_4core_shared": test_random(4, 3000, 1, 1, 80, 1);
      "random_4core_stress": test_random(4, 8000, 1, 1, 80, 0, 1);
      "l2hit_4core":        test_l2hit(4, 2000);
      "l2hit_1core":        test_l2hit(1, 4000);
      "fence_stale":        test_fence_stale();
      "fence_race":         test_fence_race();
      "four_miss":          test_four_miss();
      "promote_race":       test_promote_race();
      "fence_behind":       test_fence_behind();
      "apb_regs":           test_apb_regs();
      "shootdown_bound":    test_shootdown_bound();
      "dr04_1core":         test_dr04(1);
      "dr04_4core":         test_dr04(4);
      "dr08":               test_dr08();
      "dr09":               test_dr09();
      "axi_error":          test_axi_error();
      "reset_only":         test_reset_only();
      "reset_first":        test_reset_first();
      "reset_mid":          test_reset_mid();
      "owner_retire_fence": test_owner_retire_fence();
      "squash_random":      test_squash_ni("random");
      "dr02_same":          test_squash_ni("dr02_same");
      "dr02_next":          test_squash_ni("dr02_next");
      "dr05":               test_squash_ni("dr05");
      "dr06_fetch_load":    test_squash_ni("dr06_fetch_load");
      "dr06_load_fetch":    test_squash_ni("dr06_load_fetch");
      "squash_selfcheck":   test_squash_ni("selfcheck");
      "core_tag":           test_core_tag();
      "withdraw":           test_withdraw();
      "sweep_bound":        test_sweep_bound();
      "epoch_window":       test_epoch_window();
      "group_epoch":        test_group_epoch();
      "epoch_wrap":         test_epoch_wrap();
      "squash_held_walk":   test_squash_held(0);
      "squash_held_commit": test_squash_held(1);
      "dr04_ad_1core":      test_dr04_ad(1);
      "dr04_ad_4core":      test_dr04_ad(4);
      "ad_random_1core":    test_ad_random(1, 12000);
      "ad_random_4core":    test_ad_random(4, 8000);
      "ad_off_faults":      test_ad_off_faults();
      "ad_hlv":             test_ad_hlv();
      "squash_ad_park":     test_squash_ad("ad_park");
      "squash_ad_dr05":     test_squash_ad("ad_dr05");
      "squash_ad_head":     test_squash_ad("ad_head_squash");
      "ad_single":          test_ad_single();
      "ad_compare_fail":    test_ad_compare_fail();
      "ad_error":           test_ad_error();
      "ad_reset_mid":       test_ad_reset_mid();
      "ad_nested":          test_ad_nested();
      "answer_codes":       test_answer_codes();
      default:              $fatal(1, "unknown test %s", name);
    endcase
  endtask
