// A/D update by AtomicCompare: directed tests against the memory model

  // CTRL with its A/D bit, told to the reference model as well
  task automatic write_ctrl(bit shared_ids, bit ad_hardware);
    apb_write(RegCtrl, {30'b0, ad_hardware, shared_ids}, 4'h1);
    env.note_ad(ad_hardware);
  endtask

  // ---------------------------------------------------------------------------
  // Memory image
  // ---------------------------------------------------------------------------
  bit [63:0] atomic_image [paddr_t];
  bit [63:0] atomic_changed [paddr_t];

  function automatic void atomic_take_image();
    atomic_image = env.mem.word;
    atomic_changed.delete();
  endfunction

  // The PTE at addr must end as value; every other word as it was
  function automatic void atomic_expect_pte(paddr_t addr, bit [63:0] value);
    atomic_changed[addr] = value;
  endfunction

  function automatic void atomic_check_image(string what);
    foreach (env.mem.word[addr]) begin
      bit [63:0] want = atomic_changed.exists(addr) ? atomic_changed[addr] :
                        (atomic_image.exists(addr) ? atomic_image[addr] : 64'h0);
      if (env.mem.word[addr] != want)
        fail($sformatf("%s: memory at %h is %h, expected %h", what, addr, env.mem.word[addr], want));
    end
  endfunction

  function automatic bit [63:0] pte_of(paddr_t addr);
    return env.mem.read_now(addr);
  endfunction

  function automatic bit [63:0] with_flags(bit [63:0] pte, bit [7:0] flags);
    return pte | 64'(flags);
  endfunction

  // One access on a core, waited for, with its cause checked
  task automatic atomic_access(tb_core cm, vaddr_t va, access_e access, cause_e cause, string what,
                           bit virt = 0, int timeout = 20000);
    tb_instr in = cm.alloc_mem(va, access, PrivS, what, virt);
    wait_done(in, timeout);
    if (in.rsp.cause != cause)
      fail($sformatf("%s: %s va %h answered %s, expected %s", what, access.name(), va,
                     in.rsp.cause.name(), cause.name()));
  endtask

  // AtomicCompares logged from an index on, as a list of addresses
  function automatic string atomic_list(int from);
    string line = "";
    for (int i = from; i < env.axi.atomic_log.size(); i++)
      line = {line, $sformatf(" %h%s", env.axi.atomic_log[i].addr,
                              env.axi.atomic_log[i].success ? "" : "(failed)")};
    return line;
  endfunction

  // The AtomicCompares since an index are exactly these, in this order
  function automatic void expect_atomics(int from, paddr_t addrs [$], bit [63:0] swaps [$],
                                         string what);
    int n = env.axi.atomic_log.size() - from;
    if (n != addrs.size()) begin
      fail($sformatf("%s: %0d AtomicCompares (%s), expected %0d", what, n, atomic_list(from),
                     addrs.size()));
      return;
    end
    foreach (addrs[i]) begin
      tb_atomic_t entry = env.axi.atomic_log[from + i];
      if (entry.addr != addrs[i] || entry.swap != swaps[i] || !entry.success)
        fail($sformatf("%s: AtomicCompare %0d at %h swap %h success %0d, expected %h swap %h",
                       what, i, entry.addr, entry.swap, entry.success, addrs[i], swaps[i]));
    end
  endfunction

  // A clean 4 KiB (or larger) page of core 0 or 1 under its own root
  function automatic paddr_t atomic_page(int core, vaddr_t va, int level, bit [7:0] flags, bit sv39);
    paddr_t pa = paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000}) &
                 ~((56'd1 << (12 + 9 * level)) - 1);
    if (sv39) env.mem.map_sv39(env.roots[core], va, pa, level, flags);
    else env.mem.map(env.roots[core], va, pa, level, flags);
    return sv39 ? env.mem.pte_addr_sv39(env.roots[core], va, level) :
                  env.mem.pte_addr(env.roots[core], va, level);
  endfunction

  // Core 0 in Sv48, core 1 in Sv39 with a root of its own
  function automatic void atomic_contexts();
    build_tables(4, 0);
    env.roots[1]               = env.mem.alloc_table();
    env.cores[1].csr.satp_mode = SatpSv39;
    env.cores[1].csr.satp_ppn  = ppn_t'(env.roots[1] >> 12);
  endfunction

  // ---------------------------------------------------------------------------
  // A load and a store on clean Sv48 and Sv39 pages, with A/D off and on
  // ---------------------------------------------------------------------------
  task automatic test_ad_single();
    localparam bit [7:0] Clean  = PteV | PteR | PteW;
    localparam bit [7:0] Dirty0 = PteV | PteR | PteW | PteA;
    atomic_contexts();
    reset_cluster();
    tick(4);
    axi_latency(10, 50, 80, 10);

    for (int mode = 0; mode < 2; mode++) begin
      bit     sv39 = mode == 1;
      tb_core cm   = env.cores[mode];
      vaddr_t base = sv39 ? 64'h0000_0000_4000_0000 : 64'h0000_3000_0000_0000;
      paddr_t load_a, store_a, store_d, load_d, big_a;
      int     first;
      string  name = sv39 ? "Sv39" : "Sv48";

      // A/D off: clean pages fault and nothing is written
      load_a  = atomic_page(mode, base + 64'h1000, 0, Clean, sv39);
      store_a = atomic_page(mode, base + 64'h3000, 0, Clean, sv39);
      store_d = atomic_page(mode, base + 64'h5000, 0, Dirty0, sv39);
      load_d  = atomic_page(mode, base + 64'h7000, 0, Dirty0, sv39);
      big_a   = atomic_page(mode, base + 64'h0020_0000, 1, Clean | PteX, sv39);
      write_ctrl(0, 0);
      atomic_take_image();
      first = env.axi.atomic_log.size();
      atomic_access(cm, base + 64'h1008, AccLoad, CauseLoadPage, {name, " load, A clear, A/D off"});
      atomic_access(cm, base + 64'h3010, AccStore, CauseStorePage, {name, " store, A clear, A/D off"});
      atomic_access(cm, base + 64'h5018, AccStore, CauseStorePage, {name, " store, D clear, A/D off"});
      atomic_access(cm, base + 64'h0020_1000, AccFetch, CauseFetchPage, {name, " fetch, 2 MiB A clear, A/D off"});
      atomic_access(cm, base + 64'h7020, AccLoad, CauseNone, {name, " load, D clear, A/D off"});
      drain(20000, 20);
      require(env.axi.atomic_log.size() == first,
              $sformatf("%s: AtomicCompares with A/D off:%s", name, atomic_list(first)));
      atomic_check_image({name, " with A/D off"});

      // A/D on: the same pages translate and get their bits
      write_ctrl(0, 1);
      atomic_take_image();
      atomic_expect_pte(load_a, with_flags(pte_of(load_a), PteA));
      atomic_expect_pte(store_a, with_flags(pte_of(store_a), PteA | PteD));
      atomic_expect_pte(store_d, with_flags(pte_of(store_d), PteD));
      atomic_expect_pte(big_a, with_flags(pte_of(big_a), PteA));
      atomic_access(cm, base + 64'h1008, AccLoad, CauseNone, {name, " load, A clear"});
      atomic_access(cm, base + 64'h3010, AccStore, CauseNone, {name, " store, A and D clear"});
      atomic_access(cm, base + 64'h5018, AccStore, CauseNone, {name, " store, D clear"});
      atomic_access(cm, base + 64'h7020, AccLoad, CauseNone, {name, " load, D clear"});
      atomic_access(cm, base + 64'h0020_1000, AccFetch, CauseNone, {name, " fetch, 2 MiB A clear"});
      // again, now answered without an update
      atomic_access(cm, base + 64'h3018, AccStore, CauseNone, {name, " store again"});
      atomic_access(cm, base + 64'h1010, AccLoad, CauseNone, {name, " load again"});
      drain(20000, 20);
      require(env.axi.atomic_log.size() - first == 4,
              $sformatf("%s: %0d AtomicCompares, expected 4:%s", name,
                        env.axi.atomic_log.size() - first, atomic_list(first)));
      atomic_check_image({name, " with A/D on"});
    end

    // a refused access writes nothing, with A/D on
    begin
      tb_core cm = env.cores[0];
      int     first = env.axi.atomic_log.size();
      paddr_t read_only = atomic_page(0, 64'h0000_3100_0000_1000, 0, PteV | PteR, 0);
      paddr_t user_page = atomic_page(0, 64'h0000_3100_0000_3000, 0, PteV | PteR | PteX | PteU, 0);
      atomic_take_image();
      atomic_access(cm, 64'h0000_3100_0000_1000, AccStore, CauseStorePage, "store to a clean read-only page");
      atomic_access(cm, 64'h0000_3100_0000_1000, AccFetch, CauseFetchPage, "fetch from a clean page without X");
      atomic_access(cm, 64'h0000_3100_0000_3000, AccFetch, CauseFetchPage, "S-mode fetch from a clean U page");
      drain(20000, 20);
      require(env.axi.atomic_log.size() == first, "a refused access sent an AtomicCompare");
      atomic_check_image("refused accesses with A/D on");
      require(pte_of(read_only) == atomic_image[read_only] && pte_of(user_page) == atomic_image[user_page],
              "a refused access changed its PTE");
    end
    env.ad_check_end();
  endtask

  // ---------------------------------------------------------------------------
  // The PTE changes between the walk's read and its AtomicCompare
  // ---------------------------------------------------------------------------
  task automatic test_ad_compare_fail();
    tb_core cm = env.cores[0];
    atomic_contexts();
    reset_cluster();
    tick(4);
    axi_latency(10, 40, 80, 10);
    write_ctrl(0, 1);

    for (int scenario = 0; scenario < 3; scenario++) begin
      vaddr_t    va   = 64'h0000_3200_0000_0000 + 64'(scenario) * 64'h0020_0000;
      paddr_t    addr = atomic_page(0, va, 0, PteV | PteR | PteW, 0);
      bit [63:0] old  = pte_of(addr);
      bit [63:0] changed;
      access_e   access;
      cause_e    cause;
      string     what;
      int        first = env.axi.atomic_log.size();
      case (scenario)
        0: begin
          changed = with_flags(old, PteA);
          access  = AccLoad;
          cause   = CauseNone;
          what    = "another cluster set A";
        end
        1: begin
          changed = {10'b0, 44'($urandom_range(32'h00ff_ffff, 32'h0010_0000)), old[9:0]};
          access  = AccStore;
          cause   = CauseNone;
          what    = "another cluster changed the PPN";
        end
        default: begin
          changed = old & ~64'(PteV);
          access  = AccLoad;
          cause   = CauseLoadPage;
          what    = "another cluster cleared V";
        end
      endcase
      env.axi.interfere[addr] = changed;
      atomic_take_image();
      atomic_expect_pte(addr, scenario == 1 ? with_flags(changed, PteA | PteD) : changed);
      atomic_access(cm, va + 64'h40, access, cause, what);
      drain(20000, 20);
      atomic_check_image(what);
      require(env.axi.atomic_log.size() > first, $sformatf("%s: no AtomicCompare", what));
      if (env.axi.atomic_log.size() > first) begin
        tb_atomic_t failed = env.axi.atomic_log[first];
        require(failed.addr == addr && !failed.success && failed.compare == old,
                $sformatf("%s: first AtomicCompare at %h compare %h success %0d, expected a failed compare of %h at %h",
                          what, failed.addr, failed.compare, failed.success, old, addr));
        require(env.axi.last_ar.exists(addr) && env.axi.last_ar[addr] > failed.done_cycle &&
                failed.done_cycle >= 0,
                $sformatf("%s: the PTE was not read again after the failed compare", what));
      end
      require(env.axi.atomic_log.size() - first == (scenario == 1 ? 2 : 1),
              $sformatf("%s: AtomicCompares%s", what, atomic_list(first)));
      if (scenario == 1 && env.axi.atomic_log.size() - first == 2)
        require(env.axi.atomic_log[first + 1].compare == changed &&
                env.axi.atomic_log[first + 1].success,
                $sformatf("%s: the second AtomicCompare does not update the new PTE", what));
    end
    require(env.axi.atomic_fail == 3, $sformatf("%0d compare failures, expected 3", env.axi.atomic_fail));
    env.ad_check_end();
  endtask

  // ---------------------------------------------------------------------------
  // Error responses to the AtomicCompare
  // ---------------------------------------------------------------------------
  task automatic test_ad_error();
    tb_core      cm = env.cores[0];
    logic [31:0] status;
    atomic_contexts();
    reset_cluster();
    tick(4);
    axi_latency(10, 40);
    write_ctrl(0, 1);

    for (int scenario = 0; scenario < 6; scenario++) begin
      vaddr_t  va     = 64'h0000_3300_0000_0000 + 64'(scenario) * 64'h0020_0000;
      paddr_t  addr   = atomic_page(0, va, 0, PteV | PteR | PteW | PteX, 0);
      access_e access = scenario % 3 == 0 ? AccLoad : (scenario % 3 == 1 ? AccStore : AccFetch);
      bit [1:0] resp  = scenario < 3 ? AxiRespSlvErr : AxiRespDecErr;
      string   what;
      case (scenario % 3)
        0: env.axi.atomic_r_error[addr] = resp;
        1: env.axi.atomic_b_error[addr] = resp;
        default: begin
          env.axi.atomic_r_error[addr] = resp;
          env.axi.atomic_b_error[addr] = resp;
        end
      endcase
      what = $sformatf("%s in %s", resp == AxiRespSlvErr ? "SLVERR" : "DECERR",
                       scenario % 3 == 0 ? "R" : (scenario % 3 == 1 ? "B" : "R and B"));
      atomic_take_image();
      atomic_access(cm, va, access, ref_access_fault(access), what);
      drain(20000, 20);
      atomic_check_image(what);
      apb_read(RegErrStatus, status);
      require(status[1], $sformatf("%s: ERR_STATUS %h without AXI_RESPONSE", what, status));
      apb_write(RegErrStatus, 32'h3);
      apb_expect(RegErrStatus, 32'h0, "ERR_STATUS after clearing");
    end
    require(env.axi.atomic_errors == 6, $sformatf("%0d AtomicCompares with errors, expected 6",
                                                  env.axi.atomic_errors));

    // the cluster still updates, and drops B beats that answer nothing
    env.axi.spurious_b_pct = 100;
    for (int i = 0; i < 6; i++) begin
      vaddr_t va   = 64'h0000_3380_0000_0000 + 64'(i) * 64'h3000;
      paddr_t addr = atomic_page(0, va, 0, PteV | PteR | PteW, 0);
      atomic_take_image();
      atomic_expect_pte(addr, with_flags(pte_of(addr), i % 2 ? PteA | PteD : PteA));
      atomic_access(cm, va, i % 2 ? AccStore : AccLoad, CauseNone, "access after the errors");
      atomic_check_image("access after the errors");
    end
    env.axi.spurious_b_pct = 0;
    drain(20000, 20);
    require(env.axi.spurious_b_sent > 0, "no stray B was sent");
    apb_read(RegErrStatus, status);
    require(status[1:0] == 2'b01, $sformatf("ERR_STATUS %h after stray B beats", status));
    apb_write(RegErrStatus, 32'h1);
    env.ad_check_end();
  endtask

  // ---------------------------------------------------------------------------
  // Reset with an AtomicCompare in each phase
  // ---------------------------------------------------------------------------
  task automatic test_ad_reset_mid();
    tb_core cm = env.cores[0];
    atomic_contexts();
    reset_cluster();
    tick(4);
    axi_latency(5, 20);

    // phase 1: AW not taken, 2: taken and not written, 3: written, 4: one
    // of R and B sent (order 1 R first, 2 B first)
    for (int round = 0; round < 5; round++) begin
      int        phase = round < 4 ? round + 1 : 4;
      vaddr_t    va    = 64'h0000_3400_0000_0000 + 64'(round) * 64'h0020_0000;
      paddr_t    addr  = atomic_page(0, va, 0, PteV | PteR | PteW, 0);
      bit [63:0] old   = pte_of(addr);
      bit        written;
      tb_instr   in;
      longint    start;
      int        atomics_before;
      string     what  = $sformatf("reset in AtomicCompare phase %0d%s", phase,
                                   round == 4 ? " (B first)" : "");
      write_ctrl(0, 1);
      env.axi.hold_aw            = phase == 1;
      env.axi.atomic_latency_min = phase == 2 ? 400 : 5;
      env.axi.atomic_latency_max = phase == 2 ? 400 : 20;
      env.axi.hold_rsp           = phase == 3;
      env.axi.hold_second        = phase == 4;
      env.axi.atomic_order       = round == 3 ? 1 : (round == 4 ? 2 : 0);
      in    = cm.alloc_mem(va, round % 2 ? AccStore : AccLoad, PrivS, what);
      start = cycle;
      while (env.axi.atomic_phase() != phase) begin
        if (cycle - start > 5000) $fatal(1, "%s: phase not reached", what);
        tick();
      end
      tick($urandom_range(3));
      require(!in.answered, $sformatf("%s: answered before the AtomicCompare completed", what));
      written = pte_of(addr) != old;
      require(written == (phase >= 3), $sformatf("%s: PTE %h after the reset point", what, pte_of(addr)));
      atomic_take_image();
      reset_cluster();
      env.axi.hold_aw     = 0;
      env.axi.hold_rsp    = 0;
      env.axi.hold_second = 0;
      env.axi.atomic_order = 0;
      env.axi.atomic_latency_min = 10;
      env.axi.atomic_latency_max = 60;
      tick(4);
      atomic_check_image({what, ", after the reset"});

      // after the reset the access runs again, and updates only when the
      // write did not stand
      write_ctrl(0, 1);
      atomics_before = env.axi.atomic_log.size();
      atomic_take_image();
      atomic_expect_pte(addr, with_flags(old, round % 2 ? PteA | PteD : PteA));
      atomic_access(cm, va + 64'h8, round % 2 ? AccStore : AccLoad, CauseNone, {what, ", again"});
      drain(20000, 20);
      atomic_check_image({what, ", again"});
      require(env.axi.atomic_log.size() - atomics_before == (written ? 0 : 1),
              $sformatf("%s: AtomicCompares after the reset:%s", what, atomic_list(atomics_before)));
    end

    // normal operation with A/D on
    for (int i = 0; i < 8; i++) begin
      vaddr_t va = 64'h0000_3480_0000_0000 + 64'(i) * 64'h3000;
      void'(atomic_page(i % 2, i % 2 ? 64'h0000_0000_6000_0000 + 64'(i) * 64'h3000 : va, 0,
                    PteV | PteR | PteW | PteX, i % 2));
    end
    for (int i = 0; i < 8; i++) begin
      vaddr_t va = i % 2 ? 64'h0000_0000_6000_0000 + 64'(i) * 64'h3000 :
                           64'h0000_3480_0000_0000 + 64'(i) * 64'h3000;
      void'(env.cores[i % 2].alloc_mem(va, i % 4 < 2 ? AccStore : AccFetch));
      void'(env.cores[i % 2].alloc_mem(va + 64'h100, AccLoad));
    end
    drain(40000, 20);
    env.ad_check_end();
  endtask

  // ---------------------------------------------------------------------------
  // Nested Sv48 over Sv48x4: clean PTEs at every place the order names
  // ---------------------------------------------------------------------------
  // Host address of the G-stage leaf that maps a guest page-table page
  function automatic paddr_t table_g_leaf(paddr_t g_root, paddr_t vs_root_gpa, vaddr_t va,
                                          int level);
    paddr_t    slot = env.mem.vs_pte_addr(vs_root_gpa, g_root, va, level + 1);
    paddr_t    table_gpa = paddr_t'({pte_of(slot)[53:10], 12'b0});
    return env.mem.g_pte_addr(g_root, table_gpa, 0);
  endfunction

  function automatic paddr_t vs_leaf_gpa(paddr_t g_root, paddr_t vs_root_gpa, vaddr_t va);
    paddr_t slot = env.mem.vs_pte_addr(vs_root_gpa, g_root, va, 1);
    return paddr_t'({pte_of(slot)[53:10], 12'b0}) + 56'(va[20:12]) * 8;
  endfunction

  task automatic test_ad_nested();
    localparam bit [7:0] GFull = PteV | PteR | PteW | PteX | PteU | PteA | PteD;
    localparam bit [7:0] VsFull = PteV | PteR | PteW | PteX | PteA | PteD;
    tb_core cm = env.cores[0];
    paddr_t g_root;
    paddr_t vs_root_gpa;
    build_tables(4, 0);
    g_root = env.mem.alloc_g_root();
    void'(env.mem.alloc_guest_table(g_root, vs_root_gpa));
    cm.csr.vsatp_mode   = SatpSv48;
    cm.csr.vsatp_asid   = 16'h21;
    cm.csr.vsatp_ppn    = ppn_t'(vs_root_gpa >> 12);
    cm.csr.hgatp_mode   = HgatpSv48x4;
    cm.csr.hgatp_vmid   = 14'h5;
    cm.csr.hgatp_ppn    = ppn_t'(g_root >> 12);
    cm.csr.vsstatus_sum = 0;
    cm.csr.vsstatus_mxr = 0;
    cm.csr.mstatus_mxr  = 0;
    reset_cluster();
    tick(4);
    axi_latency(4, 16);
    write_ctrl(0, 1);

    // 0: G leaf of a VS table page with A clear
    // 1: G leaf of the VS leaf's table page with D clear, VS leaf A clear
    // 2: that G leaf without W, VS leaf A clear: implicit guest-page fault
    // 3: VS leaf with A and D clear, store
    // 4: final G leaf with A and D clear, load and then store
    // 5: every one of them clean, store
    // 6: as 2 with a store
    for (int scenario = 0; scenario < 7; scenario++) begin
      vaddr_t    va  = 64'h0000_0100_0000_0000 + 64'(scenario) * 64'h0000_0080_0000_0000;
      paddr_t    gpa = 56'h0000_0100_0000_0000 + 56'(scenario) * 56'h0000_0080_0000_0000;
      paddr_t    table_leaf;   // G leaf of the level-2 VS table page
      paddr_t    leaf_table;   // G leaf of the VS leaf's table page
      paddr_t    vs_leaf;
      paddr_t    g_leaf;
      paddr_t    addrs [$];
      bit [63:0] swaps [$];
      int        first = env.axi.atomic_log.size();
      bit        store = scenario inside {3, 5, 6};
      string     what  = $sformatf("nested case %0d", scenario);

      env.mem.map_vs(vs_root_gpa, g_root, va, gpa, 0, VsFull);
      env.mem.map_g(g_root, gpa, paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000}),
                    0, GFull);
      table_leaf = table_g_leaf(g_root, vs_root_gpa, va, 2);
      leaf_table = table_g_leaf(g_root, vs_root_gpa, va, 0);
      vs_leaf    = env.mem.vs_pte_addr(vs_root_gpa, g_root, va, 0);
      g_leaf     = env.mem.g_pte_addr(g_root, gpa, 0);
      if (scenario inside {0, 5}) env.mem.write(table_leaf, pte_of(table_leaf) & ~64'(PteA | PteD));
      if (scenario inside {1, 5}) env.mem.write(leaf_table, pte_of(leaf_table) & ~64'(PteD));
      if (scenario inside {2, 6}) env.mem.write(leaf_table, pte_of(leaf_table) & ~64'(PteW));
      if (scenario inside {1, 2, 6}) env.mem.write(vs_leaf, pte_of(vs_leaf) & ~64'(PteA | PteD));
      if (scenario inside {3, 5}) env.mem.write(vs_leaf, pte_of(vs_leaf) & ~64'(PteA | PteD));
      if (scenario inside {4, 5}) env.mem.write(g_leaf, pte_of(g_leaf) & ~64'(PteA | PteD));

      // the specification's order
      if (scenario inside {0, 5}) begin
        addrs.push_back(table_leaf);
        swaps.push_back(with_flags(pte_of(table_leaf), PteA));
      end
      if (scenario inside {1, 5}) begin
        addrs.push_back(leaf_table);
        swaps.push_back(with_flags(pte_of(leaf_table), PteA | PteD));
      end
      if (scenario inside {1, 3, 5}) begin
        addrs.push_back(vs_leaf);
        swaps.push_back(with_flags(pte_of(vs_leaf), store ? PteA | PteD : PteA));
      end
      if (scenario inside {4, 5}) begin
        addrs.push_back(g_leaf);
        swaps.push_back(with_flags(pte_of(g_leaf), store ? PteA | PteD : PteA));
      end
      atomic_take_image();
      foreach (addrs[i]) atomic_expect_pte(addrs[i], swaps[i]);

      if (scenario inside {2, 6}) begin
        tb_instr in = cm.alloc_guest(va + 64'h28, store ? AccStore : AccLoad, PrivS, what);
        paddr_t  pte_gpa = vs_leaf_gpa(g_root, vs_root_gpa, va);
        wait_done(in, 20000);
        require(in.rsp.cause == (store ? CauseStoreGuestPage : CauseLoadGuestPage) &&
                in.rsp.implicit && in.rsp.gpa == 64'(pte_gpa),
                $sformatf("%s: answered %s gpa %h implicit %0d, expected a guest-page fault at the VS PTE's GPA %h, implicit",
                          what, in.rsp.cause.name(), in.rsp.gpa, in.rsp.implicit, pte_gpa));
      end else begin
        atomic_access(cm, va + 64'h28, store ? AccStore : AccLoad, CauseNone, what, 1);
      end
      if (scenario == 4) begin
        // the store then needs D on the final G leaf
        addrs.push_back(g_leaf);
        swaps.push_back(with_flags(pte_of(g_leaf), PteD));
        atomic_expect_pte(g_leaf, with_flags(pte_of(g_leaf), PteD));
        atomic_access(cm, va + 64'h30, AccStore, CauseNone, {what, ", store"}, 1);
      end
      drain(40000, 20);
      expect_atomics(first, addrs, swaps, what);
      atomic_check_image(what);
    end
    env.ad_check_end();
  endtask
