// Cluster tests of hardware A/D update: DR-04, random clean pages, squash comparison, HLV

  // ---------------------------------------------------------------------------
  // PTEs built clean, and what the accesses that reached the retire pointer
  // allow or require in them
  // ---------------------------------------------------------------------------
  typedef enum int {
    AdRoleLeaf,   // single-stage or VS-stage leaf
    AdRoleGLeaf,  // G-stage leaf of the final GPA
    AdRoleTable   // G-stage leaf of the VS-stage leaf's table page
  } ad_role_e;

  class ad_record;
    paddr_t    addr;
    bit [63:0] initial_pte;
    ad_role_e  role;
    string     space;
    vaddr_t    va;
    int        level;
    bit [7:0]  leaf_flags;  // the VS-stage leaf as built, for a table record
    string     what;
  endclass

  ad_record  ad_records [$];
  bit [63:0] ad_image [paddr_t];
  int        ad_must_checked;

  function automatic string ad_space_key(bit virt, csr_t csr);
    if (virt) return $sformatf("g %h %h", csr.vsatp_ppn, csr.hgatp_ppn);
    return $sformatf("h %h", csr.satp_ppn);
  endfunction

  function automatic void ad_record_pte(paddr_t addr, ad_role_e role, string space, vaddr_t va,
                                        int level, bit [7:0] leaf_flags, string what);
    ad_record r = new();
    if (addr == '0) $fatal(1, "A/D record %s has no PTE", what);
    r.addr        = addr;
    r.initial_pte = env.mem.read_now(addr);
    r.role        = role;
    r.space       = space;
    r.va          = va;
    r.level       = level;
    r.leaf_flags  = leaf_flags;
    r.what        = what;
    ad_records.push_back(r);
  endfunction

  function automatic bit ad_covers(ad_record r, vaddr_t va);
    vaddr_t mask = ~((64'd1 << (12 + 9 * r.level)) - 1);
    return (va & mask) == (r.va & mask);
  endfunction

  function automatic void ad_save_image();
    ad_image = env.mem.word;
  endfunction

  // Put back the words that differ from the saved image
  function automatic void ad_restore_image();
    paddr_t changed [$];
    foreach (env.mem.word[addr])
      if (!ad_image.exists(addr) || ad_image[addr] != env.mem.word[addr]) changed.push_back(addr);
    foreach (ad_image[addr]) if (!env.mem.word.exists(addr)) changed.push_back(addr);
    foreach (changed[i]) env.mem.write(changed[i], ad_image.exists(changed[i]) ? ad_image[changed[i]] : '0);
  endfunction

  function automatic bit ad_is_page_fault(cause_e cause);
    return cause inside {CauseFetchPage, CauseLoadPage, CauseStorePage, CauseFetchAccess,
                         CauseLoadAccess, CauseStoreAccess};
  endfunction

  // Bits of a record that one access at the retire pointer may set, and
  // those it must have left set once it retired with a translation
  function automatic void ad_access_bits(ad_record r, tb_instr in, output bit [7:0] may,
                                         output bit [7:0] must);
    bit write      = ref_is_write(in.req.access);
    bit translated = in.answered && in.rsp.cause == CauseNone;
    bit faulted    = in.answered && in.rsp.cause != CauseNone;
    bit [7:0] own  = PteA | (write ? PteD : 8'h00);
    may  = '0;
    must = '0;
    case (r.role)
      AdRoleLeaf:  may = (faulted && ad_is_page_fault(in.rsp.cause)) ? 8'h00 : own;
      AdRoleGLeaf: may = faulted ? 8'h00 : own;
      default:     may = faulted ? PteA : (PteA | PteD);
    endcase
    if (!(in.retired && translated)) return;
    if (r.role == AdRoleTable) begin
      must = PteA;
      if (!(r.leaf_flags & PteA) || (write && !(r.leaf_flags & PteD))) must |= PteD;
    end else begin
      must = own;
    end
  endfunction

  // Every clean PTE against the accesses that reached the retire pointer,
  // and every other word of memory unchanged
  function automatic void ad_check_image(string what);
    bit is_record [paddr_t];
    int updated = 0;
    ad_must_checked = 0;
    foreach (ad_records[k]) begin
      ad_record  r    = ad_records[k];
      bit [7:0]  may  = '0;
      bit [7:0]  must = '0;
      bit [63:0] now  = env.mem.read_now(r.addr);
      bit [63:0] diff = now ^ r.initial_pte;
      is_record[r.addr] = 1;
      foreach (env.cores[c])
        for (int i = 0; i < env.cores[c].head_log.size(); i++) begin
          tb_instr  in = env.cores[c].head_log[i];
          bit [7:0] access_may;
          bit [7:0] access_must;
          if (ad_space_key(in.req.virt, in.csr) != r.space || !ad_covers(r, in.req.va)) continue;
          if (in.req.priv == PrivM) continue;
          ad_access_bits(r, in, access_may, access_must);
          may  |= access_may;
          must |= access_must;
        end
      if (must != 0) ad_must_checked++;
      if (diff != 0) updated++;
      if ((diff & ~64'(PteA | PteD)) != 0 || (r.initial_pte & ~now) != 0)
        fail($sformatf("%s: %s PTE %h changed from %h to %h, beyond setting A or D", what, r.what,
                       r.addr, r.initial_pte, now));
      else if ((diff[7:0] & ~may) != 0)
        fail($sformatf("%s: %s PTE %h has %h set, which no access at the retire pointer allowed (may %h)",
                       what, r.what, r.addr, diff[7:0], may));
      if ((must & ~now[7:0]) != 0)
        fail($sformatf("%s: %s PTE %h is %h, but retired accesses need %h set", what, r.what,
                       r.addr, now, must));
    end
    foreach (env.mem.word[addr])
      if (!is_record.exists(addr) &&
          (!ad_image.exists(addr) || ad_image[addr] != env.mem.word[addr]))
        fail($sformatf("%s: memory word %h changed to %h, and no clean PTE is there", what, addr,
                       env.mem.word[addr]));
    $display("%s: %0d clean PTEs, %0d updated, %0d with bits required by retired accesses", what,
             ad_records.size(), updated, ad_must_checked);
  endfunction

  function automatic void ad_print_atomics(string what);
    $display("%s: AtomicCompares sent %0d, compare successes %0d, compare failures %0d", what,
             env.axi.atomics, env.axi.atomic_ok, env.axi.atomic_fail);
    env.ad_report();
    env.ad_check_end();
  endfunction

  // CTRL.AD_HARDWARE, and the reference model told the same
  task automatic ad_enable(bit on);
    logic [31:0] value;
    // the APB port starts two cycles after reset
    if (cycle < rise_cycle + 3) tick(rise_cycle + 3 - cycle);
    apb_read(RegCtrl, value);
    value[1] = on;
    apb_write(RegCtrl, value, 4'h1);
    env.note_ad(on);
  endtask

  // ---------------------------------------------------------------------------
  // Clean pages
  // ---------------------------------------------------------------------------
  function automatic bit [7:0] ad_clean(bit [7:0] flags, int variant);
    case (variant % 3)
      0:       return flags & ~PteA;
      1:       return flags & ~PteD;
      default: return flags & ~(PteA | PteD);
    endcase
  endfunction

  // Single-stage pages of one core at every level, each in its own 1 GiB
  // window, added to the front of its pool
  function automatic void ad_host_pages(int core, int variants = 3);
    tb_core cm   = env.cores[core];
    bit     sv39 = cm.csr.satp_mode == SatpSv39;
    vaddr_t base = sv39 ? 64'h0000_0022_0000_0000 + 64'(core) * 64'h0000_0008_0000_0000 :
                          64'h0000_0500_0000_0000 + 64'(core) * 64'h0000_0010_0000_0000;
    page_t  clean [$];
    string  key  = ad_space_key(0, cm.csr);
    // 4 KiB and 2 MiB pages share one 1 GiB window per level, 4 MiB apart
    for (int level = 0; level <= 2; level++)
      for (int v = 0; v < variants; v++) begin
        vaddr_t   va    = level == 2 ? base + 64'(2 + v) * 64'h4000_0000 :
                                       base + 64'(level) * 64'h4000_0000 + 64'(v) * 64'h40_0000;
        paddr_t   pa    = level == 0 ? paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000}) :
                          level == 1 ? paddr_t'({$urandom_range(32'h7fff, 32'h100), 21'h0}) :
                                       paddr_t'({$urandom_range(32'h3ff, 32'h10), 30'h0});
        bit [7:0] flags = ad_clean(v % 2 ? (PteLeafRwx | PteU) : PteLeafRwx, v);
        if (sv39) env.mem.map_sv39(env.roots[core], va, pa, level, flags);
        else      env.mem.map(env.roots[core], va, pa, level, flags);
        ad_record_pte(sv39 ? env.mem.pte_addr_sv39(env.roots[core], va, level) :
                             env.mem.pte_addr(env.roots[core], va, level),
                      AdRoleLeaf, key, va, level, flags,
                      $sformatf("core %0d %s leaf level %0d flags %h", core, sv39 ? "Sv39" : "Sv48",
                                level, flags));
        clean.push_back('{va, level});
      end
    // read-only and clean: a store is refused and writes nothing
    begin
      vaddr_t   va    = base + 64'h1000_0000;
      bit [7:0] flags = PteV | PteR | PteX;
      paddr_t   pa    = paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000});
      if (sv39) env.mem.map_sv39(env.roots[core], va, pa, 0, flags);
      else      env.mem.map(env.roots[core], va, pa, 0, flags);
      ad_record_pte(sv39 ? env.mem.pte_addr_sv39(env.roots[core], va, 0) :
                           env.mem.pte_addr(env.roots[core], va, 0),
                    AdRoleLeaf, key, va, 0, flags, $sformatf("core %0d read-only leaf", core));
      clean.push_back('{va, 0});
    end
    foreach (cm.pages[i]) clean.push_back(cm.pages[i]);
    cm.pages = clean;
  endfunction

  // A guest page in a region of its own with the VS-stage leaf, the final
  // G-stage leaf and the G-stage leaf of the VS leaf's table page built as
  // asked. Returns the page.
  function automatic page_t ad_guest_page(tb_guest_space sp, int level, bit [7:0] vs_flags,
                                          bit [7:0] g_flags, bit clean_table,
                                          output paddr_t gpa);
    vaddr_t va;
    bit     sv39 = sp.vs_mode == SatpSv39;
    int     top  = sv39 ? 2 : 3;
    string  key;
    csr_t   csr  = sp.with_csr('0);
    sp.new_region(va, gpa);
    env.mem.map_vs(sp.vs_root_gpa, sp.g_root, va, gpa, level, vs_flags, sv39);
    env.mem.map_g(sp.g_root, gpa, sp.random_hpa(level), level, g_flags);
    key = ad_space_key(1, csr);
    if ((vs_flags & (PteA | PteD)) != (PteA | PteD))
      ad_record_pte(env.mem.vs_pte_addr(sp.vs_root_gpa, sp.g_root, va, level, sv39), AdRoleLeaf,
                    key, va, level, vs_flags,
                    $sformatf("%s VS leaf level %0d flags %h", sp.name, level, vs_flags));
    if ((g_flags & (PteA | PteD)) != (PteA | PteD))
      ad_record_pte(env.mem.g_pte_addr(sp.g_root, gpa, level), AdRoleGLeaf, key, va, level,
                    vs_flags, $sformatf("%s final G leaf level %0d flags %h", sp.name, level, g_flags));
    // the table page of a level-0 or level-1 leaf belongs to this region only
    if (clean_table && level < top - 1) begin
      paddr_t    upper     = env.mem.vs_pte_addr(sp.vs_root_gpa, sp.g_root, va, level + 1, sv39);
      paddr_t    table_gpa = paddr_t'({env.mem.read_now(upper)[53:10], 12'b0});
      paddr_t    g_leaf    = env.mem.g_pte_addr(sp.g_root, table_gpa, 0);
      env.mem.write(g_leaf, env.mem.read_now(g_leaf) & ~64'(PteA | PteD));
      ad_record_pte(g_leaf, AdRoleTable, key, va, level, vs_flags,
                    $sformatf("%s G leaf of the VS table page at level %0d", sp.name, level));
    end
    return '{va, level};
  endfunction

  tb_guest_space ad_spaces [$];

  function automatic void ad_add_spaces();
    tb_guest_space sv39_space;
    tb_guest_space sv48_space;
    sv39_space = new(env.mem, "Sv39 over Sv48x4", SatpSv39, 1, 16'h31, 14'd11,
                     64'h0000_0010_0000_0000, 56'h0000_0100_0000_0000);
    sv48_space = new(env.mem, "Sv48 over Sv48x4", SatpSv48, 1, 16'h32, 14'd12,
                     64'h0000_0040_0000_0000, 56'h0000_0200_0000_0000);
    ad_spaces.push_back(sv39_space);
    ad_spaces.push_back(sv48_space);
  endfunction

  // Two guest spaces over Sv48x4, with clean pages at every level mixed
  // into pages of every size pair
  function automatic void ad_guest_spaces();
    ad_spaces.delete();
    ad_add_spaces();
    foreach (ad_spaces[s]) begin
      tb_guest_space sp = ad_spaces[s];
      bit [7:0] vs_ok = PteLeafRwx;
      bit [7:0] g_ok  = PteLeafRwx | PteU;
      for (int v = 0; v <= 2; v++)
        for (int g = 0; g <= 2; g++) sp.add_combo(v, g, 1);
      for (int level = 0; level <= 2; level++)
        for (int variant = 0; variant < 4; variant++) begin
          bit [7:0] vs_flags = variant == 1 ? vs_ok : ad_clean(vs_ok | (variant == 2 ? PteU : 8'h00), variant + level);
          bit [7:0] g_flags  = variant == 0 ? g_ok : ad_clean(g_ok, variant + level + 1);
          paddr_t   gpa;
          page_t    page     = ad_guest_page(sp, level, vs_flags, g_flags, variant != 1, gpa);
          sp.pages.push_front(page);
          sp.page_gpa.push_front(gpa);
          sp.page_vs_level.push_front(level);
          sp.page_g_level.push_front(level);
        end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // DR-04 with A/D on: younger stores to D-clear pages park while the
  // oldest load is presented, and each store is updated at its turn
  // ---------------------------------------------------------------------------
  task automatic test_dr04_ad(int active);
    vaddr_t store_pages [2][Cores][$];
    build_tables(16, 0);
    for (int round = 0; round < 2; round++)
      for (int c = 0; c < active; c++)
        for (int i = 0; i < 7 + round; i++) begin
          bit [7:0] flags = i % 3 == 2 ? PteLeafRw & ~(PteA | PteD) : PteLeafRw & ~PteD;
          vaddr_t   va    = new_page(c, flags);
          ad_record_pte(env.mem.pte_addr(env.roots[c], va, 0), AdRoleLeaf,
                        ad_space_key(0, env.cores[c].csr), va, 0, flags,
                        $sformatf("core %0d store page %0d of %0d", c, i, 7 + round));
          store_pages[round][c].push_back(va);
        end
    ad_save_image();
    reset_cluster();
    ad_enable(1);
    axi_latency(100, 100);
    for (int round = 0; round < 2; round++) begin
      int      count = 7 + round;
      tb_instr oldest [Cores];
      tb_instr stores [Cores][$];
      for (int c = 0; c < active; c++) begin
        tb_core cm = env.cores[c];
        oldest[c] = cm.alloc_mem(cm.pages[count].va, AccLoad);
        oldest[c].defer = 1;
        for (int i = 0; i < store_pages[round][c].size(); i++)
          stores[c].push_back(cm.alloc_mem(store_pages[round][c][i] + 64'(8 * i), AccStore));
      end
      tick(60);
      for (int c = 0; c < active; c++) oldest[c].defer = 0;
      begin
        longint start = cycle;
        for (int c = 0; c < active; c++) begin
          wait_accepted(oldest[c], 100);
          $display("%0d stores: core %0d oldest load accepted %0d cycles after it was presented",
                   count, c, oldest[c].accept_cycle - start);
          require(oldest[c].accept_cycle - start <= HeadWaitLimit,
                  $sformatf("core %0d: oldest load waited %0d cycles at the port", c,
                            oldest[c].accept_cycle - start));
        end
      end
      for (int c = 0; c < active; c++) wait_done(oldest[c]);
      for (int c = 0; c < active; c++)
        for (int i = 0; i < stores[c].size(); i++) begin
          wait_done(stores[c][i], 6000);
          require(stores[c][i].rsp.cause == CauseNone,
                  $sformatf("core %0d store %0d answered %s, expected the translation after its update",
                            c, i, stores[c][i].rsp.cause.name()));
          if (stores[c][i].head_cycle >= 0)
            $display("%0d stores: core %0d store %0d answered %0d cycles after it reached the retire pointer",
                     count, c, i, stores[c][i].answer_cycle - stores[c][i].head_cycle);
        end
      drain(20000, 20);
    end
    ad_check_image("dr04_ad");
    ad_print_atomics("dr04_ad");
    require(ad_must_checked == ad_records.size(), "a store page was not required to have D set");
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic with clean pages on both stages
  // ---------------------------------------------------------------------------
  task automatic test_ad_random(int active, int cycles);
    build_tables(40, 0);
    build_sv39_tables(1, 0);
    build_sv39_tables(3, 0);
    for (int c = 0; c < Cores; c++) ad_host_pages(c);
    ad_guest_spaces();
    for (int c = 0; c < Cores; c++) begin
      tb_guest_space sp = ad_spaces[c % 2];
      tb_core        cm = env.cores[c];
      cm.csr              = sp.with_csr(cm.csr);
      cm.csr.vsstatus_sum = $urandom_range(1);
      cm.csr.vsstatus_mxr = $urandom_range(3) == 0;
      cm.guest_pages      = sp.pages;
      env.guest_gpas[c]   = sp.page_gpa;
    end
    ad_save_image();
    reset_cluster();
    ad_enable(1);
    axi_latency(20, 90, 70, 20);

    // deepest walk of the row: Sv48 over Sv48x4, clean at every place
    env.ad_floor_walk_reads  = (4 + 1) * (4 + 1) - 1;
    env.ad_floor_updates     = 6;
    env.ad_floor_table_reads = 4 + 1;

    for (int c = 0; c < active; c++) begin
      tb_core cm = env.cores[c];
      cm.random_on       = 1;
      cm.fence_pct       = 4;
      cm.probe_fence_pct = 30;
      cm.guest_fence_pct = 30;
      cm.interrupt_pct   = 1;
      cm.branch_pct      = 8;
      cm.trap_pct        = 5;
      cm.page_window     = 24;
      cm.guest_pct       = 35;
      cm.hyper_pct       = 20;
      cm.store_pct       = 35;
    end
    tick(cycles);
    drain();
    ad_check_image("ad_random");
    ad_print_atomics("ad_random");
    env.ad_floor_report();
    require(env.answers_checked >= env.ad_floor(), "fewer answers than the A/D wait bound allows");
    require(env.hist.count(PathWalk) > 20, "too few walks");
    require(env.axi.atomics > 0, "no AtomicCompare was sent");
    require(ad_must_checked >= 4 * active, "too few clean PTEs were needed by retired accesses");
  endtask

  // ---------------------------------------------------------------------------
  // A/D off: clean pages fault by access type, memory unchanged
  // ---------------------------------------------------------------------------
  function automatic cause_e ad_expect_host(bit [7:0] flags, access_e access);
    if (!(flags & PteA) || (ref_is_write(access) && !(flags & PteD))) return ref_page_fault(access);
    return CauseNone;
  endfunction

  task automatic ad_check_answer(tb_instr in, cause_e cause, bit [63:0] gpa, bit implicit,
                                 string what);
    wait_done(in);
    if (in.rsp.cause != cause || (cause inside {CauseFetchGuestPage, CauseLoadGuestPage,
                                                CauseStoreGuestPage} &&
                                  (in.rsp.gpa != gpa || in.rsp.implicit != implicit)))
      fail($sformatf("%s: %s va %h answered %s gpa %h implicit %0d, expected %s gpa %h implicit %0d",
                     what, in.req.access.name(), in.req.va, in.rsp.cause.name(), in.rsp.gpa,
                     in.rsp.implicit, cause.name(), gpa, implicit));
  endtask

  class ad_off_case;
    tb_guest_space space;
    vaddr_t        va;
    paddr_t        gpa;
    paddr_t        vs_pte_gpa;  // GPA of the VS-stage leaf PTE
    bit [7:0]      vs_flags;
    bit [7:0]      g_flags;
    bit            table_clean;
    string         what;
  endclass

  ad_off_case ad_off_cases [$];

  task automatic test_ad_off_faults();
    access_e kinds [3] = '{AccFetch, AccLoad, AccStore};
    int      checked = 0;
    build_tables(8, 0);
    build_sv39_tables(1, 0);
    for (int c = 0; c < 2; c++) ad_host_pages(c);
    ad_guest_spaces_plain();
    ad_save_image();
    reset_cluster();
    ad_enable(0);
    axi_latency(10, 30);

    // single stage, Sv48 on core 0 and Sv39 on core 1
    foreach (ad_records[k]) begin
      ad_record r = ad_records[k];
      int       core;
      if (r.space == ad_space_key(0, env.cores[0].csr)) core = 0;
      else if (r.space == ad_space_key(0, env.cores[1].csr)) core = 1;
      else continue;
      foreach (kinds[a]) begin
        tb_instr in = env.cores[core].alloc_mem(r.va + 64'h28, kinds[a],
                                                (r.leaf_flags & PteU) ? PrivU : PrivS);
        cause_e  want = ad_expect_host(r.leaf_flags, kinds[a]);
        if (!(r.leaf_flags & PteW) && kinds[a] == AccStore) want = CauseStorePage;
        ad_check_answer(in, want, '0, 0, r.what);
        checked++;
      end
      drain(20000, 4);
    end

    // guest pages: the VS leaf, the final G leaf and the table page's G leaf
    foreach (ad_off_cases[i]) begin
      ad_off_case oc = ad_off_cases[i];
      tb_core     cm = env.cores[2 + i % 2];
      cm.csr = oc.space.with_csr(env.cores[0].csr);
      foreach (kinds[a]) begin
        tb_instr in = cm.alloc_guest(oc.va + 64'h30, kinds[a], PrivS, oc.what);
        cause_e  want = CauseNone;
        bit [63:0] gpa = '0;
        bit        implicit = 0;
        if (oc.table_clean) begin
          want     = ref_guest_fault(kinds[a]);
          gpa      = 64'(oc.vs_pte_gpa);
          implicit = 1;
        end else if (ad_expect_host(oc.vs_flags, kinds[a]) != CauseNone) begin
          want = ref_page_fault(kinds[a]);
        end else if (ad_expect_host(oc.g_flags, kinds[a]) != CauseNone) begin
          want = ref_guest_fault(kinds[a]);
          gpa  = 64'(oc.gpa + 56'h30);
        end
        ad_check_answer(in, want, gpa, implicit, oc.what);
        checked++;
      end
      drain(20000, 4);
    end
    drain();
    begin
      int changed = 0;
      foreach (env.mem.word[addr])
        if (!ad_image.exists(addr) || ad_image[addr] != env.mem.word[addr]) changed++;
      require(changed == 0, $sformatf("%0d memory words changed with A/D off", changed));
    end
    $display("ad_off_faults: %0d accesses checked", checked);
    require(checked > 60, "too few accesses checked");
  endtask


  // Guest pages with one clean PTE each, in Sv39 and Sv48 spaces
  function automatic void ad_guest_spaces_plain();
    ad_spaces.delete();
    ad_off_cases.delete();
    ad_add_spaces();
    foreach (ad_spaces[s])
      for (int level = 0; level <= 1; level++)
        for (int variant = 0; variant < 7; variant++) begin
          ad_off_case oc    = new();
          bit [7:0]   vs_ok = PteLeafRwx;
          bit [7:0]   g_ok  = PteLeafRwx | PteU;
          paddr_t     gpa;
          page_t      page;
          bit         sv39  = ad_spaces[s].vs_mode == SatpSv39;
          oc.space       = ad_spaces[s];
          oc.vs_flags    = variant < 3 ? ad_clean(vs_ok, variant) : vs_ok;
          oc.g_flags     = variant >= 3 && variant < 6 ? ad_clean(g_ok, variant) : g_ok;
          oc.table_clean = variant == 6 && level < (sv39 ? 1 : 2);
          page           = ad_guest_page(oc.space, level, oc.vs_flags, oc.g_flags, oc.table_clean, gpa);
          oc.va          = page.va;
          oc.gpa         = gpa;
          begin
            paddr_t upper = env.mem.vs_pte_addr(oc.space.vs_root_gpa, oc.space.g_root, oc.va,
                                                level + 1, sv39);
            oc.vs_pte_gpa = paddr_t'({env.mem.read_now(upper)[53:10], 12'b0}) +
                            56'(oc.va[12 + 9 * level +: 9]) * 8;
          end
          oc.what = $sformatf("%s level %0d VS %h G %h table %0d", oc.space.name, level,
                              oc.vs_flags, oc.g_flags, oc.table_clean);
          ad_off_cases.push_back(oc);
        end
  endfunction

  // ---------------------------------------------------------------------------
  // HLV, HLVX and HSV from a core with V = 0, translated through a guest
  // space with clean pages at both stages
  // ---------------------------------------------------------------------------
  // declared here rather than in the task, which the coverage simulator
  // cannot convert
  typedef struct {
    access_e  access;
    int       level;
    bit [7:0] vs_flags;
    bit [7:0] g_flags;
    bit       clean_table;
    bit       refused;
    string    what;
  } hlv_case_t;

  task automatic test_ad_hlv();
    tb_core        cm = env.cores[0];
    tb_guest_space sp;
    hlv_case_t cases [$];
    page_t     pages [$];
    paddr_t    gpas [$];
    tb_instr   ins [$];
    build_tables(8, 0);
    sp = new(env.mem, "Sv48 over Sv48x4", SatpSv48, 1, 16'h41, 14'd21, 64'h0000_0040_0000_0000,
             56'h0000_0300_0000_0000);
    ad_spaces.delete();
    ad_spaces.push_back(sp);
    for (int level = 0; level <= 1; level++) begin
      cases.push_back('{AccHsv, level, PteLeafRw & ~(PteA | PteD), PteLeafRwx & ~(PteA | PteD) | PteU, 1, 0,
                        $sformatf("HSV, both stages clean, level %0d", level)});
      cases.push_back('{AccHsv, level, PteLeafRw & ~PteD, PteLeafRwx & ~PteD | PteU, 0, 0,
                        $sformatf("HSV, D clear at both stages, level %0d", level)});
      cases.push_back('{AccHlvx, level, PteLeafRwx & ~(PteA | PteD), PteLeafRwx & ~(PteA | PteD) | PteU, 1, 0,
                        $sformatf("HLVX, both stages clean, level %0d", level)});
      cases.push_back('{AccHlv, level, PteLeafRw & ~(PteA | PteD), PteLeafRwx & ~(PteA | PteD) | PteU, 0, 0,
                        $sformatf("HLV, both stages clean, level %0d", level)});
      cases.push_back('{AccHlvx, level, PteLeafRw & ~(PteA | PteD), PteLeafRwx & ~(PteA | PteD) | PteU, 0, 1,
                        $sformatf("HLVX refused without X, level %0d", level)});
    end
    foreach (cases[i]) begin
      paddr_t gpa;
      pages.push_back(ad_guest_page(sp, cases[i].level, cases[i].vs_flags, cases[i].g_flags,
                                    cases[i].clean_table, gpa));
      gpas.push_back(gpa);
    end
    ad_save_image();
    reset_cluster();
    ad_enable(1);
    axi_latency(20, 60);
    cm.csr = sp.with_csr(cm.csr);
    foreach (cases[i]) begin
      tb_instr in = cm.alloc_mem(pages[i].va + 64'h48, cases[i].access, PrivS, cases[i].what, 1);
      paddr_t  hpa = env.mem.g_host(sp.g_root, gpas[i] + 56'h48);
      wait_done(in, 6000);
      ins.push_back(in);
      if (cases[i].refused) begin
        if (in.rsp.cause != CauseLoadPage)
          fail($sformatf("%s: answered %s, expected CauseLoadPage", cases[i].what,
                         in.rsp.cause.name()));
      end else if (in.rsp.cause != CauseNone || in.rsp.pa != hpa) begin
        fail($sformatf("%s: answered %s pa %h, expected the translation pa %h", cases[i].what,
                       in.rsp.cause.name(), in.rsp.pa, hpa));
      end
      drain(20000, 5);
    end
    ad_check_image("ad_hlv");
    // the exact values, case by case
    foreach (ad_records[k]) begin
      ad_record  r    = ad_records[k];
      bit [63:0] now  = env.mem.read_now(r.addr);
      bit [63:0] want = r.initial_pte;
      foreach (cases[i])
        if (ad_covers(r, pages[i].va) && !cases[i].refused) begin
          bit [7:0] own = PteA | (ref_is_write(cases[i].access) ? PteD : 8'h00);
          if (r.role == AdRoleTable) own = PteA | ((ref_is_write(cases[i].access) ||
                                                    !(cases[i].vs_flags & PteA)) ? PteD : 8'h00);
          want |= 64'(own);
        end
      require(now == want, $sformatf("%s: PTE %h is %h, expected %h", r.what, r.addr, now, want));
    end
    ad_print_atomics("ad_hlv");
  endtask

  // ---------------------------------------------------------------------------
  // Squash non-interference with A/D on. The memory image is put back
  // between the runs and compared word by word afterwards.
  // ---------------------------------------------------------------------------
  vaddr_t    ad_ni_pages [$];
  bit [7:0]  ad_ni_flags [$];
  paddr_t    ad_ni_ptes [$];
  bit [63:0] ad_ni_memory [2][paddr_t];
  // PTEs whose update may stand in the run with the squash, with the bits
  bit [7:0]  ad_ni_allowed [paddr_t];
  longint    ad_aw_first [paddr_t];
  int        ad_head_sent;
  int        ad_head_unsent;
  tb_instr   ad_wrong_path [$];
  longint    ad_ni_squash_cycle [paddr_t];

  paddr_t ad_aw_addr;

  always @(posedge clk)
    if (rst_ni && axi_if.aw_valid === 1'b1) begin
      ad_aw_addr = {axi_if.aw.addr[55:3], 3'b000};
      if (!ad_aw_first.exists(ad_aw_addr)) ad_aw_first[ad_aw_addr] = cycle;
    end

  function automatic vaddr_t ad_ni_page(bit [7:0] flags);
    vaddr_t va = new_page(0, flags);
    ad_ni_pages.push_back(va);
    ad_ni_flags.push_back(flags);
    ad_ni_ptes.push_back(env.mem.pte_addr(env.roots[0], va, 0));
    return va;
  endfunction

  task automatic test_squash_ad(string scenario);
    build_tables(24, 0);
    for (int i = 0; i < 8; i++) begin
      ni_dclear.push_back(new_page(0, PteLeafRw & ~PteD));
      ni_rwx.push_back(new_page(0, PteLeafRwx));
    end
    for (int i = 0; i < 16; i++) begin
      void'(ad_ni_page(ad_clean(i % 2 ? PteLeafRwx : PteLeafRw | PteU, i)));
    end
    foreach (env.cores[c]) env.cores[c].start_rob = 8'd200;
    ad_save_image();
`ifdef GDT_TB_STATE
    axi_latency(40, 40);
    env.axi.in_order = 1;
    for (int run = 0; run < 2; run++) begin
      ad_restore_image();
      ad_aw_first.delete();
      ni_burst = run == 0;
      reset_cluster();
      ad_enable(1);
      ni_start = cycle;
      ni_program(scenario);
      drain(40000, 300);
      u_state.snapshot(run);
      ad_ni_memory[run] = env.mem.word;
      tick();
    end
    void'(u_state.compare(scenario));
    ad_ni_compare_memory(scenario);
    if (scenario == "ad_head_squash")
      require(ad_head_sent > 0 && ad_head_unsent > 0,
              $sformatf("squashes at the head: %0d after the AtomicCompare and %0d before, both needed",
                        ad_head_sent, ad_head_unsent));
    else begin
      int waiting = 0;
      foreach (ad_wrong_path[i]) waiting += ad_wrong_path[i].accepted && !ad_wrong_path[i].answered;
      $display("%s: %0d of %0d wrong-path accesses to clean pages were squashed while waiting",
               scenario, waiting, ad_wrong_path.size());
      require(waiting > 0, "no wrong-path access to a clean page was squashed while waiting");
    end
    ad_print_atomics(scenario);
`else
    fail("squash comparison needs the state probe (dv/top/tb_state.f)");
`endif
  endtask

  function automatic void ad_ni_compare_memory(string scenario);
    int differences = 0;
    int stood = 0;
    bit        seen [paddr_t];
    bit [63:0] first_run [paddr_t];
    bit [63:0] second_run [paddr_t];
    first_run  = ad_ni_memory[0];
    second_run = ad_ni_memory[1];
    foreach (first_run[addr]) seen[addr] = 1;
    foreach (second_run[addr]) seen[addr] = 1;
    foreach (seen[addr]) begin
      bit [63:0] with_burst = first_run.exists(addr) ? first_run[addr] : '0;
      bit [63:0] without    = second_run.exists(addr) ? second_run[addr] : '0;
      if (with_burst == without) continue;
      if (ad_ni_allowed.exists(addr) && (with_burst ^ without) == ((with_burst ^ without) & ad_ni_allowed[addr]) &&
          (without & ~with_burst) == 0) begin
        stood++;
        continue;
      end
      differences++;
      fail($sformatf("squash comparison %s: memory word %h is %h with the wrong path and %h without",
                     scenario, addr, with_burst, without));
    end
    $display("squash comparison %s: %0d memory words compared, %0d differences, %0d updates that stood after a squash at the head",
             scenario, seen.size(), differences, stood);
  endfunction

  // Scenarios, run through ni_program
  task automatic ad_ni_program(string scenario);
    tb_core cm = env.cores[0];
    case (scenario)
      // wrong-path stores and loads to clean pages park and are squashed,
      // early or long after they parked
      "ad_park": begin
        for (int step = 0; step < 12; step++) begin
          tb_instr load;
          tb_instr branch;
          at(step * 1000);
          load   = cm.alloc_mem(cm.pages[step].va, step % 4 == 0 ? AccFetch : AccLoad);
          branch = cm.alloc_branch(ni_burst, 1000000);
          if (ni_burst) begin
            for (int i = 0; i < 3; i++) begin
              int pick = (step + i * 5) % ad_ni_pages.size();
              ad_wrong_path.push_back(cm.alloc_mem(ad_ni_pages[pick] + 64'(8 * i),
                                                   i == 1 ? AccLoad : AccStore,
                                                   (ad_ni_flags[pick] & PteU) ? PrivU : PrivS));
            end
          end
          wait_done(load);
          tick(step * 45);
          if (ni_burst) branch.resolve_at = cycle;
        end
      end
      // DR-05: a load at the head of a D-clear page, a wrong-path store to
      // the same page behind it; the load's turn must not set D
      "ad_dr05": begin
        for (int step = 0; step < 8; step++) begin
          vaddr_t  va = step % 2 ? ni_dclear[step] : ad_ni_pages[step * 2 + 1];
          tb_instr load;
          tb_instr branch;
          at(step * 900);
          load   = cm.alloc_mem(va, AccLoad, (step % 2 == 0 && (ad_ni_flags[step * 2 + 1] & PteU)) ? PrivU : PrivS);
          branch = cm.alloc_branch(ni_burst, 1000000);
          if (ni_burst) ad_wrong_path.push_back(cm.alloc_mem(va + 64'h40, AccStore, load.req.priv));
          tick(step * 31);
          if (ni_burst) branch.resolve_at = cycle;
          wait_done(load);
        end
      end
      // The store at the head is squashed during its update, at a fixed
      // delay or a few cycles after its AtomicCompare appeared. Only the run
      // with the squash makes the store, so its update may stand there. It
      // is held so that it never retires.
      "ad_head_squash": begin
        int delays [12] = '{15, 60, 100, 130, 160, 190, 0, 1, 2, 4, 8, 30};
        for (int step = 0; step < 12; step++) begin
          at(step * 1200);
          if (ni_burst) begin
            paddr_t  pte   = ad_ni_ptes[step];
            tb_instr store = cm.alloc_mem(ad_ni_pages[step] + 64'h10, AccStore,
                                          (ad_ni_flags[step] & PteU) ? PrivU : PrivS);
            longint  start;
            store.hold = 1;
            wait_accepted(store);
            start = cycle;
            if (step < 6) tick(delays[step]);
            else begin
              while (!ad_aw_first.exists(pte) && !store.answered && cycle - start < 900) tick();
              tick(delays[step]);
            end
            cm.squash_all();
            tick(2);
            ad_ni_head_squash_check(step, cm.squashed_at[store.rob]);
          end
          at(step * 1200 + 900);
          void'(cm.alloc_mem(cm.pages[step].va, AccLoad));
        end
      end
      default: $fatal(1, "unknown A/D squash scenario %s", scenario);
    endcase
  endtask

  // The AtomicCompare of a squashed head store: sent before the squash, it
  // completes and its write stands; not sent by then, it is never sent
  task automatic ad_ni_head_squash_check(int pick, longint squash_cycle);
    paddr_t pte = ad_ni_ptes[pick];
    bit     sent_before = ad_aw_first.exists(pte) && ad_aw_first[pte] < squash_cycle;
    ad_ni_allowed[pte] = PteA | PteD;
    tick(400);
    if (sent_before) ad_head_sent++;
    else ad_head_unsent++;
    if (sent_before) begin
      bit [63:0] now = env.mem.read_now(pte);
      $display("ad_head_squash: page %0d, AtomicCompare sent at %0d before the squash at %0d, PTE now %h",
               pick, ad_aw_first[pte], squash_cycle, now);
      require(now[7:6] == 2'b11 || env.axi.atomic_fail > 0,
              $sformatf("page %0d: the AtomicCompare sent before the squash did not complete", pick));
    end else begin
      $display("ad_head_squash: page %0d, no AtomicCompare before the squash at %0d", pick, squash_cycle);
      if (ad_aw_first.exists(pte))
        require(ad_aw_first[pte] <= squash_cycle,
                $sformatf("page %0d: AtomicCompare sent at %0d, after the squash at %0d", pick,
                          ad_aw_first[pte], squash_cycle));
      require(env.mem.read_now(pte) == ad_image[pte] || ad_aw_first.exists(pte),
              $sformatf("page %0d: PTE written with no AtomicCompare", pick));
    end
  endtask
