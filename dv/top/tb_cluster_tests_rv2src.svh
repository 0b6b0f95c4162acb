// Cluster tests of the source slice of shadow entries

  // ---------------------------------------------------------------------------
  // Source slice: a younger wrong-path access makes a superpage entry at page
  // P, and an older access of the same kind at page R of another slice must
  // not be answered from it. Either the entry came from P's slice and R's
  // slice lacks the translation (l2), or it came from a walk and R's slice
  // holds the translation (walk). Run with and without the younger access,
  // arrays compared.
  // ---------------------------------------------------------------------------
  rv2_page_t src_pages [$];

  function automatic void src_build(int level, int count);
    vaddr_t span  = 64'd1 << (12 + 9 * level);
    int     pages = 1 << (9 * level);
    for (int i = 0; i < count; i++) begin
      rv2_page_t page;
      paddr_t    pa;
      page.base = (level == 1 ? 64'h0000_3000_0000_0000 : 64'h0000_3400_0000_0000) + 64'(2 * i) * span;
      if (level == 1) pa = paddr_t'({$urandom_range(32'h7fff, 32'h100), 21'h0});
      else pa = paddr_t'({$urandom_range(32'h3ff, 32'h10), 30'h0});
      env.mem.map(env.roots[0], page.base, pa, level, PteLeafRwx | PteG);
      page.younger = page.base + 64'($urandom_range(pages - 1)) * 64'h1000;
      do page.older = page.base + 64'($urandom_range(pages - 1)) * 64'h1000;
      while (port_slice(page.older) == port_slice(page.younger));
      src_pages.push_back(page);
    end
  endfunction

  // Every PTE of the access's walk was read on AXI between its acceptance
  // and its answer, so the walk found nothing in the walk caches
  function automatic bit src_walked_from_root(tb_instr in);
    ref_result_t res = ref_translate(env.mem, in.req, in.csr, env.mem.version, 0);
    if (res.naddr == 0) return 0;
    for (int a = 0; a < res.naddr && a < RefMaxReads; a++) begin
      bit seen = 0;
      foreach (port_reads[i])
        if (port_reads[i].addr == res.addrs[a] && port_reads[i].cycle >= in.accept_cycle &&
            port_reads[i].cycle <= in.answer_cycle)
          seen = 1;
      if (!seen) return 0;
    end
    return 1;
  endfunction

  // The other L1 kind walks the page whose slice must hold the translation
  // and promotes it. The superpage is global, so the ASID-wide fence after it
  // empties the walk caches of this ASID and leaves the slice entry.
  task automatic src_program(bit from_l2, access_e access);
    tb_core  cm    = env.cores[0];
    access_e other = access == AccFetch ? AccLoad : AccFetch;
    path_e   older_path = from_l2 ? PathWalk : PathL2;
    foreach (src_pages[step]) begin
      rv2_page_t page = src_pages[step];
      tb_instr   first;
      tb_instr   fence;
      tb_instr   older;
      tb_instr   younger;
      tb_instr   branch;
      at(step * 1500);

      // translation in one slice, walk caches cold
      first = cm.alloc_mem((from_l2 ? page.younger : page.older) + 64'h40, other);
      wait_done(first);
      tick(60);
      fence = cm.alloc_fence(1, '0, 0, env.asid_of(0));
      wait_done(fence);
      tick(60);

      // older held at the port until the younger one has its entry
      older       = cm.alloc_mem(page.older + 64'h8, access);
      older.defer = 1;
      older.hold  = 1;
      branch      = cm.alloc_branch(ni_burst, 1000000);
      if (ni_burst) begin
        younger = cm.alloc_mem(page.younger + 64'h10, access);
        wait_done(younger);
        require(younger.path == (from_l2 ? PathL2 : PathWalk),
                $sformatf("step %0d: the wrong-path %s at %h was answered by path %s", step,
                          access.name(), younger.req.va, younger.path.name()));
        if (!from_l2)
          require(src_walked_from_root(younger),
                  $sformatf("step %0d: the wrong-path walk at %h did not start at the root", step,
                            younger.req.va));
        tick(4);
      end
      older.defer = 0;
      wait_done(older);
      require(older.path == older_path,
              $sformatf("step %0d: the older %s at %h was answered by path %s, expected %s (run %s)",
                        step, access.name(), older.req.va, older.path.name(), older_path.name(),
                        ni_burst ? "with the younger access" : "without it"));
      if (from_l2 && older.path == PathWalk)
        require(src_walked_from_root(older),
                $sformatf("step %0d: the older walk at %h did not start at the root", step,
                          older.req.va));

      // squash the younger one, then retire the older one
      if (ni_burst) begin
        branch.resolve_at = cycle;
        tick(3);
        require(younger.squashed, $sformatf("step %0d: the wrong-path access was not squashed", step));
      end
      older.hold = 0;
      tick(3);
      require(older.retired, $sformatf("step %0d: the older access did not retire", step));
    end
  endtask

  task automatic test_rv2src(bit from_l2, int level, access_e access);
    string scenario = $sformatf("source slice %s %s %s", from_l2 ? "L2 hit" : "walk",
                                level == 1 ? "2 MiB" : "1 GiB", access.name());
    build_tables(8, 0);
    src_build(level, 3);
    foreach (src_pages[i])
      $display("%s: superpage %h, wrong path at %h (slice %0d), older at %h (slice %0d)", scenario,
               src_pages[i].base, src_pages[i].younger, port_slice(src_pages[i].younger),
               src_pages[i].older, port_slice(src_pages[i].older));
    foreach (env.cores[c]) env.cores[c].start_rob = 8'd200;
`ifdef GDT_TB_STATE
    axi_latency(40, 40);
    port_log_axi = 1;
    for (int run = 0; run < 2; run++) begin
      ni_burst = run == 0;
      reset_cluster();
      port_reads.delete();
      ni_start = cycle;
      src_program(from_l2, access);
      drain(40000, 300);
      u_state.snapshot(run);
      tick();
    end
    void'(u_state.compare(scenario));
`else
    fail("squash comparison needs the state probe (dv/top/tb_state.f)");
`endif
  endtask

  // ---------------------------------------------------------------------------
  // RV-8: a younger wrong-path load hits 2 MiB translation T in slice S, and
  // core 1 then fills T's set there until T is gone. An older load at
  // another page of slice S claims the younger one's entry. Without the
  // younger load it misses the slice and walks.
  // ---------------------------------------------------------------------------
  localparam int unsigned Rv8Evictors = 8;

  vaddr_t rv8_evictors [$];

  function automatic int src_set_2m(vaddr_t va);
    return int'(set_hash_2m(vpn_t'(va >> 12))) % ReleaseCfg.SliceSets;
  endfunction

  // Core 1 pages whose 2 MiB entries land in the same slice and set as va
  function automatic void rv8_build_evictors(vaddr_t va);
    slice_id_t slice = port_slice(va);
    int        set   = src_set_2m(va);
    for (int k = 0; rv8_evictors.size() < Rv8Evictors; k++) begin
      vaddr_t base = 64'h0000_3600_0000_0000 + 64'(k) * 64'h20_0000;
      if (k > 200000) $fatal(1, "no core 1 superpage found for slice %0d set %0d", slice, set);
      if (src_set_2m(base) != set) continue;
      env.mem.map(env.roots[1], base, paddr_t'({$urandom_range(32'h7fff, 32'h100), 21'h0}), 1,
                  PteLeafRw);
      for (int j = 0; j < 512; j++)
        if (port_slice(base + 64'(j) * 64'h1000) == slice) begin
          rv8_evictors.push_back(base + 64'(j) * 64'h1000);
          break;
        end
    end
  endfunction

  task automatic rv8_program(rv2_page_t page);
    tb_core  cm = env.cores[0];
    tb_core  c1 = env.cores[1];
    tb_instr first;
    tb_instr older;
    tb_instr younger;
    tb_instr branch;
    tb_instr last;

    // a fetch puts T into the ITLB and slice S
    first = cm.alloc_mem(page.younger + 64'h40, AccFetch);
    wait_done(first);
    tick(60);

    at(1000);
    older       = cm.alloc_mem(page.older + 64'h8, AccLoad);
    older.defer = 1;
    older.hold  = 1;
    branch      = cm.alloc_branch(ni_burst, 1000000);
    if (ni_burst) begin
      younger = cm.alloc_mem(page.younger + 64'h10, AccLoad);
      wait_done(younger);
      require(younger.path == PathL2,
              $sformatf("the wrong-path load at %h was answered by path %s", younger.req.va,
                        younger.path.name()));
    end

    // core 1 fills T's set in slice S
    at(1100);
    foreach (rv8_evictors[i]) last = c1.alloc_mem(rv8_evictors[i], AccLoad);
    wait_done(last);
    at(2000);

    older.defer = 0;
    wait_done(older);
    require(older.path == (ni_burst ? PathHit : PathWalk),
            $sformatf("the older load at %h was answered by path %s (run %s)", older.req.va,
                      older.path.name(), ni_burst ? "with the younger load" : "without it"));
    if (ni_burst) begin
      branch.resolve_at = cycle;
      tick(3);
      require(younger.squashed, "the wrong-path load was not squashed");
    end
    older.hold = 0;
    tick(3);
    require(older.retired, "the older load did not retire");
  endtask

  task automatic test_rv8();
    rv2_page_t page;
    int        pages = 512;
    build_tables(8, 0);
    page.base = 64'h0000_3000_0000_0000;
    env.mem.map(env.roots[0], page.base, paddr_t'({$urandom_range(32'h7fff, 32'h100), 21'h0}), 1,
                PteLeafRwx);
    page.younger = page.base + 64'($urandom_range(pages - 1)) * 64'h1000;
    do page.older = page.base + 64'($urandom_range(pages - 1)) * 64'h1000;
    while (page.older == page.younger || port_slice(page.older) != port_slice(page.younger));
    rv8_build_evictors(page.younger);
    $display("RV-8: superpage %h, wrong path at %h, older at %h (slice %0d, set %0d), core 1 at %p",
             page.base, page.younger, page.older, port_slice(page.younger), src_set_2m(page.younger),
             rv8_evictors);
    foreach (env.cores[c]) env.cores[c].start_rob = 8'd200;
`ifdef GDT_TB_STATE
    axi_latency(40, 40);
    for (int run = 0; run < 2; run++) begin
      ni_burst = run == 0;
      reset_cluster();
      ni_start = cycle;
      rv8_program(page);
      drain(40000, 300);
      u_state.snapshot(run);
      tick();
    end
    void'(u_state.compare("RV-8 evicted source entry"));
`else
    fail("squash comparison needs the state probe (dv/top/tb_state.f)");
`endif
  endtask

  // A row of this file ends the test here
  task automatic run_rv2src_test(string name, output bit found);
    found = 1;
    case (name)
      "rv2src_l2_2m_load":    test_rv2src(1, 1, AccLoad);
      "rv2src_l2_2m_fetch":   test_rv2src(1, 1, AccFetch);
      "rv2src_l2_1g_load":    test_rv2src(1, 2, AccLoad);
      "rv2src_l2_1g_fetch":   test_rv2src(1, 2, AccFetch);
      "rv2src_walk_2m_load":  test_rv2src(0, 1, AccLoad);
      "rv2src_walk_2m_fetch": test_rv2src(0, 1, AccFetch);
      "rv2src_walk_1g_load":  test_rv2src(0, 2, AccLoad);
      "rv2src_walk_1g_fetch": test_rv2src(0, 2, AccFetch);
      "rv8_evicted":          test_rv8();
      default:                found = 0;
    endcase
  endtask
