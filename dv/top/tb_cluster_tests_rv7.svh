// RV-7: an access whose own L1 hits must never claim a shadow entry

  localparam int Rv7Steps = 3;

  // One 2 MiB page T of core 0 per step, also mapped by core 1. Every page
  // the older and the younger access use selects one slice, so the source
  // slice rule never turns the older access away.
  typedef struct {
    vaddr_t    base;
    vaddr_t    first;    // puts T into an L1 and a slice
    vaddr_t    other;    // core 1's page of the same VA
    vaddr_t    younger;  // wrong-path access
    vaddr_t    older;    // older access that hits its L1
    slice_id_t slice;
  } rv7_page_t;

  rv7_page_t rv7_pages [$];

  function automatic vaddr_t rv7_page_in(vaddr_t base, slice_id_t slice, bit same, vaddr_t taken [$]);
    vaddr_t va;
    bit     used;
    do begin
      va   = base + 64'($urandom_range(511)) * 64'h1000;
      used = 0;
      foreach (taken[i]) used |= va == taken[i];
    end while ((port_slice(va) == slice) != same || used);
    return va;
  endfunction

  // For the second entry, T first goes to a slice other than the younger
  // access's, so a fill of the second entry would add a way
  function automatic void rv7_build(bit second_entry);
    for (int i = 0; i < Rv7Steps; i++) begin
      rv7_page_t page;
      page.base = 64'h0000_3600_0000_0000 + 64'(2 * i) * 64'h0020_0000;
      env.mem.map(env.roots[0], page.base, paddr_t'({$urandom_range(32'h7fff, 32'h100), 21'h0}), 1,
                  PteLeafRwx);
      env.mem.map(env.roots[1], page.base, paddr_t'({$urandom_range(32'h7fff, 32'h100), 21'h0}), 1,
                  PteLeafRwx);
      page.younger = page.base + 64'($urandom_range(511)) * 64'h1000;
      page.slice   = port_slice(page.younger);
      page.older   = rv7_page_in(page.base, page.slice, 1, '{page.younger});
      page.first   = rv7_page_in(page.base, page.slice, !second_entry, '{page.younger, page.older});
      page.other   = rv7_page_in(page.base, page.slice, 1, '{page.younger, page.older, page.first});
      rv7_pages.push_back(page);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // State probe, slot 2
  // ---------------------------------------------------------------------------
`ifdef GDT_TB_STATE
  function automatic bit rv7_is_page(tlb_entry_t entry, vaddr_t base, int core);
    return entry.vpn == vpn_t'(base >> 12) && entry.level == Level2M &&
           entry.asid == asid_t'(env.asids[core]) && entry.core == core_id_t'(core);
  endfunction

  function automatic int rv7_in_l1(bit fetch, vaddr_t base);
    int count = 0;
    if (fetch) begin
      for (int i = 0; i < ReleaseCfg.ItlbEntries; i++)
        count += u_state.itlb_valid[2][0][i] === 1'b1 && rv7_is_page(u_state.itlb_entry[2][0][i], base, 0);
    end else begin
      for (int i = 0; i < ReleaseCfg.DtlbEntries; i++)
        count += u_state.dtlb_valid[2][0][i] === 1'b1 && rv7_is_page(u_state.dtlb_entry[2][0][i], base, 0);
    end
    return count;
  endfunction

  // Set of a slice that holds the page for a core, -1 for none
  function automatic int rv7_slice_set(slice_id_t slice, vaddr_t base, int core);
    for (int set = 0; set < ReleaseCfg.SliceSets; set++)
      for (int w = 0; w < ReleaseCfg.SliceWays; w++)
        if (u_state.slice_valid[2][slice][set][w] === 1'b1 &&
            rv7_is_page(slice_unpack(slice_entry_t'(u_state.slice_way[2][slice][set][w])), base, core))
          return set;
    return -1;
  endfunction

  function automatic int rv7_slices_holding(vaddr_t base);
    int count = 0;
    for (int s = 0; s < ReleaseCfg.NumSlices; s++) count += rv7_slice_set(slice_id_t'(s), base, 0) >= 0;
    return count;
  endfunction
`endif

  // ---------------------------------------------------------------------------
  // Older access hits its L1, younger wrong-path access of the other L1 kind
  // makes the shadow entry from its slice
  // ---------------------------------------------------------------------------
  task automatic rv7_l1_step(rv7_page_t page, int step, access_e access);
    tb_core  cm      = env.cores[0];
    access_e wrong   = access == AccFetch ? AccLoad : AccFetch;
    string   what    = $sformatf("step %0d, run %0d", step, ni_burst ? 0 : 1);
    tb_instr first;
    tb_instr other;
    tb_instr older;
    tb_instr younger;
    tb_instr branch;

    // T into the older access's L1 and its slice, then core 1's translation
    // of the same VA into the same set, so T's way is not the most recent
    first = cm.alloc_mem(page.first + 64'h20, access);
    wait_done(first);
    require(first.path == PathWalk, $sformatf("%s: the first %s at %h was answered by path %s", what,
                                              access.name(), first.req.va, first.path.name()));
    drain(20000, 40);
    other = env.cores[1].alloc_mem(page.other + 64'h28, AccLoad);
    wait_done(other);
    require(other.path == PathWalk, $sformatf("%s: core 1's load at %h was answered by path %s", what,
                                              other.req.va, other.path.name()));
    drain(20000, 40);

    // wrong path
    older       = cm.alloc_mem(page.older + 64'h8, access);
    older.defer = 1;
    older.hold  = 1;
    branch      = cm.alloc_branch(ni_burst, 1000000);
    if (ni_burst) begin
      younger = cm.alloc_mem(page.younger + 64'h10, wrong);
      wait_done(younger);
      require(younger.path == PathL2,
              $sformatf("%s: the wrong-path %s at %h was answered by path %s", what, wrong.name(),
                        younger.req.va, younger.path.name()));
      tick(4);
    end

`ifdef GDT_TB_STATE
    u_state.snapshot(2);
    begin
      int set_t = rv7_slice_set(page.slice, page.base, 0);
      int set_other = rv7_slice_set(page.slice, page.base, 1);
      $display("%s: slice %0d holds T in set %0d and core 1's page in set %0d, %0d shadow entries",
               what, page.slice, set_t, set_other, u_state.shadow_count(2, 0));
      require(rv7_in_l1(access == AccFetch, page.base) == 1,
              $sformatf("%s: the %s L1 does not hold T once", what, access == AccFetch ? "I" : "D"));
      require(rv7_in_l1(access != AccFetch, page.base) == 0,
              $sformatf("%s: the other L1 holds T", what));
      require(set_t >= 0 && set_t == set_other,
              $sformatf("%s: T and core 1's page do not share a set of slice %0d", what, page.slice));
      require(u_state.shadow_count(2, 0) == (ni_burst ? 1 : 0),
              $sformatf("%s: %0d shadow entries before the older access", what,
                        u_state.shadow_count(2, 0)));
    end
`endif

    // the older access hits its L1 at T+2, the younger one is squashed
    older.defer = 0;
    wait_done(older);
    require(older.path == PathHit && older.answer_cycle == older.accept_cycle + 2,
            $sformatf("%s: the older %s at %h was answered by path %s after %0d cycles", what,
                      access.name(), older.req.va, older.path.name(),
                      older.answer_cycle - older.accept_cycle));
    if (ni_burst) begin
      branch.resolve_at = cycle;
      tick(3);
      require(younger.squashed && !younger.retired,
              $sformatf("%s: the wrong-path access was not squashed", what));
    end
    older.hold = 0;
    tick(3);
    require(older.retired, $sformatf("%s: the older access did not retire", what));
  endtask

  // ---------------------------------------------------------------------------
  // Second entry: load A walks T, a younger wrong-path load walks another
  // page of T and makes a second entry, A retires and promotes T into the
  // DTLB, and an older load hits the DTLB
  // ---------------------------------------------------------------------------
  task automatic rv7_second_step(rv7_page_t page, int step);
    tb_core  cm   = env.cores[0];
    string   what = $sformatf("step %0d, run %0d", step, ni_burst ? 0 : 1);
    tb_instr first;
    tb_instr older;
    tb_instr younger;
    tb_instr branch;

    first       = cm.alloc_mem(page.first + 64'h20, AccLoad);
    first.hold  = 1;
    older       = cm.alloc_mem(page.older + 64'h8, AccLoad);
    older.defer = 1;
    older.hold  = 1;
    branch      = cm.alloc_branch(ni_burst, 1000000);
    if (ni_burst) younger = cm.alloc_mem(page.younger + 64'h10, AccLoad);
    wait_done(first);
    require(first.path == PathWalk, $sformatf("%s: the first load at %h was answered by path %s",
                                              what, first.req.va, first.path.name()));
    if (ni_burst) begin
      wait_done(younger);
      require(younger.path == PathWalk,
              $sformatf("%s: the wrong-path load at %h was answered by path %s", what,
                        younger.req.va, younger.path.name()));
    end
    tick(4);
`ifdef GDT_TB_STATE
    u_state.snapshot(2);
    $display("%s: %0d shadow entries before the first load retires", what, u_state.shadow_count(2, 0));
    require(u_state.shadow_count(2, 0) == (ni_burst ? 2 : 1),
            $sformatf("%s: %0d shadow entries before the first load retires", what,
                      u_state.shadow_count(2, 0)));
`endif

    // promotion of the first entry
    first.hold = 0;
    tick(40);
    require(first.retired, $sformatf("%s: the first load did not retire", what));
`ifdef GDT_TB_STATE
    u_state.snapshot(2);
    $display("%s: T in the DTLB %0d times and in %0d slices, %0d shadow entries", what,
             rv7_in_l1(0, page.base), rv7_slices_holding(page.base), u_state.shadow_count(2, 0));
    require(rv7_in_l1(0, page.base) == 1, $sformatf("%s: the DTLB does not hold T once", what));
    require(rv7_slices_holding(page.base) == 1 &&
            rv7_slice_set(port_slice(page.first), page.base, 0) >= 0,
            $sformatf("%s: T is not in the first load's slice alone", what));
    require(u_state.shadow_count(2, 0) == (ni_burst ? 1 : 0),
            $sformatf("%s: %0d shadow entries after the promotion", what, u_state.shadow_count(2, 0)));
`endif

    older.defer = 0;
    wait_done(older);
    require(older.path == PathHit && older.answer_cycle == older.accept_cycle + 2,
            $sformatf("%s: the older load at %h was answered by path %s after %0d cycles", what,
                      older.req.va, older.path.name(), older.answer_cycle - older.accept_cycle));
    if (ni_burst) begin
      branch.resolve_at = cycle;
      tick(3);
      require(younger.squashed && !younger.retired,
              $sformatf("%s: the wrong-path load was not squashed", what));
    end
    older.hold = 0;
    tick(3);
    require(older.retired, $sformatf("%s: the older load did not retire", what));
  endtask

  task automatic test_rv7(string scenario);
    build_tables(8, 0);
    rv7_build(scenario == "second_entry");
    foreach (rv7_pages[i])
      $display("rv7 %s: T %h (slice %0d), first at %h (slice %0d), wrong path at %h, older at %h, core 1 at %h",
               scenario, rv7_pages[i].base, rv7_pages[i].slice, rv7_pages[i].first,
               port_slice(rv7_pages[i].first), rv7_pages[i].younger, rv7_pages[i].older,
               rv7_pages[i].other);
    foreach (env.cores[c]) env.cores[c].start_rob = 8'd200;
`ifdef GDT_TB_STATE
    axi_latency(40, 40);
    for (int run = 0; run < 2; run++) begin
      ni_burst = run == 0;
      reset_cluster();
      ni_start = cycle;
      foreach (rv7_pages[step]) begin
        at(step * 1200);
        case (scenario)
          "fetch_creates": rv7_l1_step(rv7_pages[step], step, AccLoad);
          "load_creates":  rv7_l1_step(rv7_pages[step], step, AccFetch);
          default:         rv7_second_step(rv7_pages[step], step);
        endcase
      end
      drain(40000, 300);
      u_state.snapshot(run);
      tick();
    end
    void'(u_state.compare($sformatf("rv7 %s", scenario)));
`else
    fail("squash comparison needs the state probe (dv/top/tb_state.f)");
`endif
  endtask

  task automatic run_rv7_test(string name, output bit found);
    found = 1;
    case (name)
      "rv7_fetch_creates": test_rv7("fetch_creates");
      "rv7_load_creates":  test_rv7("load_creates");
      "rv7_second_entry":  test_rv7("second_entry");
      default:             found = 0;
    endcase
  endtask
