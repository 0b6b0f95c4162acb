// Cluster tests of the walk caches, the walk rate, the conflict count and a full shadow buffer

  localparam bit [7:0]    WcGuestLeaf = PteV | PteR | PteW | PteX | PteU | PteA | PteD;
  localparam int unsigned WcRegions   = 4;
  localparam int unsigned WcPages     = 32;

  // ---------------------------------------------------------------------------
  // Address spaces
  // ---------------------------------------------------------------------------
  // The translation of one core, single-stage or guest. Its pages lie in four
  // 2 MiB regions, two in each of two 1 GiB windows, so the regions share the
  // upper tables and each has a leaf table of its own. Guest data pages have
  // their own GPA regions with the same layout, so under vsatp Bare the VA is
  // the GPA.
  class wc_space;
    tb_memory      mem;
    int            core;
    string         name;
    bit            virt;
    bit            sv39;
    bit            vs_on;
    bit            g_on;
    asid_t         asid;
    vmid_t         vmid;
    paddr_t        root;
    tb_guest_space guest;
    vaddr_t        va_base;
    paddr_t        gpa_base;
    int            next_page [WcRegions];
    int            shift = 1;  // rotates the VS leaves of a rebuilt guest table

    function new(tb_memory mem, int core, string name, bit virt, bit sv39, bit vs_on, bit g_on,
                 asid_t asid, vmid_t vmid, vaddr_t va_base, paddr_t gpa_base);
      this.mem      = mem;
      this.core     = core;
      this.name     = name;
      this.virt     = virt;
      this.sv39     = sv39;
      this.vs_on    = vs_on;
      this.g_on     = g_on;
      this.asid     = asid;
      this.vmid     = vmid;
      this.va_base  = vs_on ? va_base : vaddr_t'(gpa_base);
      this.gpa_base = gpa_base;
      if (virt)
        guest = new(mem, name, vs_on ? (sv39 ? SatpSv39 : SatpSv48) : SatpBare, g_on, asid, vmid,
                    this.va_base, gpa_base);
      else
        root = mem.alloc_table();
      foreach (next_page[r]) next_page[r] = 0;
    endfunction

    static function vaddr_t region_offset(int region);
      return vaddr_t'(region % 2) * 64'h0040_0000 + vaddr_t'(region / 2) * 64'h4000_0000;
    endfunction

    function vaddr_t va(int region, int page);
      return va_base + region_offset(region) + vaddr_t'(page) * 64'h1000;
    endfunction

    function paddr_t gpa(int region, int page);
      return gpa_base + paddr_t'(region_offset(region)) + paddr_t'(page) * 56'h1000;
    endfunction

    function int top_level();
      return sv39 ? 2 : 3;
    endfunction

    static function paddr_t random_page();
      return paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000});
    endfunction

    function csr_t with_csr(csr_t csr);
      if (virt) begin
        csr              = guest.with_csr(csr);
        csr.vsstatus_sum = 1;
        return csr;
      end
      csr.satp_mode = sv39 ? SatpSv39 : SatpSv48;
      csr.satp_asid = asid;
      csr.satp_ppn  = ppn_t'(root >> 12);
      return csr;
    endfunction

    // Every page of every region
    function void map_all();
      for (int r = 0; r < WcRegions; r++)
        for (int p = 0; p < WcPages; p++) begin
          if (!virt) mem.map_from(root, top_level(), va(r, p), random_page(), 0, PteLeafRw, '0);
          else begin
            if (g_on) mem.map_g(guest.g_root, gpa(r, p), random_page(), 0, WcGuestLeaf);
            if (vs_on) mem.map_vs(guest.vs_root_gpa, guest.g_root, va(r, p), gpa(r, p), 0,
                                  PteLeafRw, sv39);
          end
        end
    endfunction

    // Host address of the single-stage or VS-stage PTE of a VA at a level
    function paddr_t pte_slot(vaddr_t addr, int level);
      if (!virt) return mem.pte_addr_from(root, top_level(), addr, level);
      return mem.vs_pte_addr(guest.vs_root_gpa, guest.g_root, addr, level, sv39);
    endfunction

    // A fresh table page; table_addr is what a PTE holds for it (a GPA for
    // a guest)
    function paddr_t new_table(output paddr_t table_addr);
      paddr_t host;
      if (!virt) begin
        host       = mem.alloc_table();
        table_addr = host;
        return host;
      end
      return mem.alloc_guest_table(guest.g_root, table_addr);
    endfunction

    static function bit [63:0] pointer(paddr_t table_addr);
      return {10'b0, 44'(table_addr >> 12), 2'b0, PteV};
    endfunction

    // A leaf that differs from what the page had: a new host page, or for a
    // guest another data GPA of the region
    function bit [63:0] new_leaf(int region, int page);
      paddr_t target = virt ? gpa(region, (page + shift) % WcPages) : random_page();
      return {10'b0, 44'(target >> 12), 2'b0, PteLeafRw};
    endfunction

    // A leaf table for one region with new leaves
    function paddr_t build_leaf_table(int region);
      paddr_t table_addr;
      paddr_t host = new_table(table_addr);
      for (int p = 0; p < WcPages; p++)
        mem.write(host + 56'(va(region, p)[20:12]) * 8, new_leaf(region, p));
      return table_addr;
    endfunction

    // The non-leaf PTE of a region at level 1, or at level 2 for both
    // regions of its 1 GiB window, points to a newly built subtree
    function void remap_table(int region, int level);
      paddr_t slot = pte_slot(va(region, 0), level);
      shift++;
      if (level == 1) begin
        mem.write(slot, pointer(build_leaf_table(region)));
      end else begin
        paddr_t table_addr;
        paddr_t host = new_table(table_addr);
        for (int r = region - region % 2; r < region - region % 2 + 2; r++)
          mem.write(host + 56'(va(r, 0)[29:21]) * 8, pointer(build_leaf_table(r)));
        mem.write(slot, pointer(table_addr));
      end
    endfunction

    // The G-stage level-1 PTE of a data region points to a new leaf table
    function void remap_g_table(int region);
      paddr_t slot = mem.g_pte_addr(guest.g_root, gpa(region, 0), 1);
      paddr_t host = mem.alloc_table();
      for (int p = 0; p < WcPages; p++)
        mem.write(tb_memory::g_slot(host, gpa(region, p), 0),
                  {10'b0, 44'(random_page() >> 12), 2'b0, WcGuestLeaf});
      mem.write(slot, pointer(host));
    endfunction

    // The VS leaf table page of a region moves to a new host page with new
    // leaves, by a change of the G-stage leaf that maps its GPA. Returns
    // that GPA.
    function paddr_t move_leaf_table(int region);
      paddr_t table_gpa = paddr_t'({mem.read_now(pte_slot(va(region, 0), 1))[53:10], 12'b0});
      paddr_t g_slot    = mem.g_pte_addr(guest.g_root, table_gpa, 0);
      paddr_t host      = mem.alloc_table();
      shift++;
      for (int p = 0; p < WcPages; p++)
        mem.write(host + 56'(va(region, p)[20:12]) * 8, new_leaf(region, p));
      mem.write(g_slot, {10'b0, 44'(host >> 12), 2'b0, PteV | PteR | PteW | PteU | PteA | PteD});
      return table_gpa;
    endfunction

    function void change_leaf(int region, int page);
      shift++;
      mem.write(pte_slot(va(region, page), 0), new_leaf(region, page));
    endfunction

    function void change_g_leaf(int region, int page);
      mem.write(mem.g_pte_addr(guest.g_root, gpa(region, page), 0),
                {10'b0, 44'(random_page() >> 12), 2'b0, WcGuestLeaf});
    endfunction
  endclass

  wc_space wc_spaces [Cores];

  function automatic void wc_add_space(int core, string name, bit virt, bit sv39, bit vs_on,
                                       bit g_on);
    // Every core has VAs of its own and its pages start 32 pages further into
    // the region, so the cores do not crowd the same slice sets.
    vaddr_t  va_base  = vaddr_t'(core) * 64'h0000_0000_0002_0000 +
                        (sv39 ? 64'h0000_0030_0000_0000 + vaddr_t'(core) * 64'h0000_0004_0000_0000 :
                                64'h0000_5000_0000_0000 + vaddr_t'(core) * 64'h0000_0100_0000_0000);
    paddr_t  gpa_base = 56'h0000_0100_0000_0000 + paddr_t'(core) * 56'h0000_0010_0000_0000;
    wc_space sp = new(env.mem, core, name, virt, sv39, vs_on, g_on, asid_t'(16'h40 + core),
                      vmid_t'(20 + core), va_base, gpa_base);
    tb_core  cm = env.cores[core];
    sp.map_all();
    cm.csr = sp.with_csr(cm.csr);
    if (!virt) begin
      env.roots[core] = sp.root;
      env.asids[core] = sp.asid;
    end
    wc_spaces[core] = sp;
    $display("core %0d: %s", core, name);
  endfunction

  function automatic tb_instr wc_access(int core, int region, int page, bit store = 0);
    wc_space sp = wc_spaces[core];
    tb_core  cm = env.cores[core];
    vaddr_t  va = sp.va(region, page) + 64'(8 * ($urandom_range(511)));
    return cm.alloc_mem(va, store ? AccStore : AccLoad, PrivS, "", sp.virt);
  endfunction

  // The answer must be the translation of the tables as they are now
  function automatic void wc_expect_now(tb_instr in, string what);
    ref_result_t res = ref_translate(env.mem, in.req, in.csr, env.mem.version);
    if (!tb_env::outcome_matches(res, in.rsp))
      fail($sformatf("%s: core ROB %0d va %h V %0d answered %s pa %h, the tables give %s", what,
                     in.rob, in.req.va, in.req.virt, in.rsp.cause.name(), in.rsp.pa,
                     tb_env::outcome_name(res)));
  endfunction

  // One core touches count new pages of every region, and the pages it has
  // used before in one region (again is the region, or WcRegions for all of
  // them, or -1 for none). Returns the walk answers and the AXI reads of the
  // pass.
  task automatic wc_pass(int core, int count, int again, string what, output int walks,
                         output int reads);
    wc_space sp = wc_spaces[core];
    tb_instr list [$];
    int      reads_before = env.axi.reads;
    for (int r = 0; r < WcRegions; r++) begin
      if (again == r || again == WcRegions)
        for (int p = 0; p < sp.next_page[r]; p++) list.push_back(wc_access(core, r, p, p % 3 == 2));
      for (int n = 0; n < count; n++) begin
        list.push_back(wc_access(core, r, sp.next_page[r], sp.next_page[r] % 3 == 2));
        sp.next_page[r]++;
        if (sp.next_page[r] > WcPages) $fatal(1, "wc_pass: region %0d has no unused page left", r);
      end
    end
    foreach (list[i]) wait_done(list[i], 20000);
    drain(20000, 40);
    walks = 0;
    foreach (list[i]) begin
      walks += list[i].path == PathWalk;
      wc_expect_now(list[i], $sformatf("core %0d (%s), %s", core, sp.name, what));
    end
    reads = env.axi.reads - reads_before;
  endtask

  // A fence that the issuing core waits for. The Svinval forms are ordered
  // by SFENCE.W.INVAL before and SFENCE.INVAL.IR after.
  task automatic wc_fence(int core, access_e access, bit rs1_zero, vaddr_t rs1, bit rs2_zero,
                          bit [15:0] rs2);
    tb_core  cm = env.cores[core];
    tb_instr fence;
    bit      svinval = access inside {AccSinvalVma, AccHinvalVvma, AccHinvalGvma};
    if (svinval) void'(cm.alloc_fence(1, 0, 1, 0, AccSfenceWInval));
    fence = cm.alloc_fence(rs1_zero, rs1, rs2_zero, rs2, access, 0);
    if (svinval) fence = cm.alloc_fence(1, 0, 1, 0, AccSfenceInvalIr);
    wait_done(fence);
    $display("%0d core %0d: %s rs1 %s rs2 %s acknowledged", cycle, core, access.name(),
               rs1_zero ? "x0" : $sformatf("%h", rs1), rs2_zero ? "x0" : $sformatf("%0d", rs2));
  endtask

  // ---------------------------------------------------------------------------
  // Walks with the walk caches cold and warm, against the model
  // ---------------------------------------------------------------------------
  // Single-stage Sv48 and Sv39 on two cores each, or four guests (Sv48 and
  // Sv39 over Sv48x4, Sv48 over Bare, Bare over Sv48x4)
  function automatic void wc_build(bit nested);
    env.setup_contexts();
    if (!nested) begin
      wc_add_space(0, "Sv48", 0, 0, 1, 0);
      wc_add_space(1, "Sv39", 0, 1, 1, 0);
      wc_add_space(2, "Sv48", 0, 0, 1, 0);
      wc_add_space(3, "Sv39", 0, 1, 1, 0);
    end else begin
      wc_add_space(0, "Sv48 over Sv48x4", 1, 0, 1, 1);
      wc_add_space(1, "Sv39 over Sv48x4", 1, 1, 1, 1);
      wc_add_space(2, "Sv48 over Bare", 1, 0, 1, 0);
      wc_add_space(3, "Bare over Sv48x4", 1, 0, 0, 1);
    end
  endfunction

  // A leaf change, then a fence of the given form that covers it, from the
  // core itself or (for SFENCE.VMA) from the next core
  task automatic wc_leaf_fence(int core, access_e access, bit rs1_zero, bit rs2_zero, int form);
    wc_space sp     = wc_spaces[core];
    int      region = form % WcRegions;
    int      page   = form % 2;
    int      fencer = access inside {AccSfenceVma, AccSinvalVma} && form % 2 ? (core + 1) % Cores : core;
    if (access inside {AccHfenceGvma, AccHinvalGvma}) begin
      sp.change_g_leaf(region, page);
      // rs1 of HFENCE.GVMA holds the GPA shifted right by two
      wc_fence(fencer, access, rs1_zero, vaddr_t'(sp.gpa(region, page)) >> 2, rs2_zero, 16'(sp.vmid));
    end else begin
      sp.change_leaf(region, page);
      wc_fence(fencer, access, rs1_zero, sp.va(region, page) + 64'h88, rs2_zero, sp.asid);
    end
  endtask

  task automatic test_walk_cache(bit nested);
    int cold_walks [Cores];
    int cold_reads [Cores];
    int walks;
    int reads;
    wc_build(nested);
    reset_cluster();
    axi_latency(40, 40);

    // cold walks, then neighbouring pages with the upper levels promoted
    for (int c = 0; c < Cores; c++) wc_pass(c, 2, -1, "cold", cold_walks[c], cold_reads[c]);
    for (int c = 0; c < Cores; c++) begin
      wc_pass(c, 2, -1, "warm", walks, reads);
      $display("core %0d (%s): cold %0d walks, %0d reads; warm %0d walks, %0d reads", c,
               wc_spaces[c].name, cold_walks[c], cold_reads[c], walks, reads);
      require(cold_walks[c] == 2 * WcRegions && walks == 2 * WcRegions,
              $sformatf("core %0d: new pages answered without a walk", c));
      require(reads * cold_walks[c] < cold_reads[c] * walks,
              $sformatf("core %0d (%s): warm walks made %0d reads, as many per walk as cold ones (%0d)",
                        c, wc_spaces[c].name, reads, cold_reads[c]));
    end
    for (int c = 0; c < Cores; c++) wc_pass(c, 0, WcRegions, "repeat", walks, reads);

    // every fence form after a leaf change it covers
    for (int form = 0; form < 5; form++) begin
      for (int c = 0; c < Cores; c++) begin
        wc_space sp = wc_spaces[c];
        if (!nested) begin
          case (form)
            0: wc_leaf_fence(c, AccSfenceVma, 1, 1, form);
            1: wc_leaf_fence(c, AccSfenceVma, 0, 1, form);
            2: wc_leaf_fence(c, AccSfenceVma, 1, 0, form);
            3: wc_leaf_fence(c, AccSfenceVma, 0, 0, form);
            default: wc_leaf_fence(c, AccSinvalVma, 0, 0, form);
          endcase
        end else begin
          if (sp.vs_on)
            case (form)
              0: wc_leaf_fence(c, AccHfenceVvma, 1, 1, form);
              1: wc_leaf_fence(c, AccHfenceVvma, 0, 1, form);
              2: wc_leaf_fence(c, AccHfenceVvma, 1, 0, form);
              3: wc_leaf_fence(c, AccHfenceVvma, 0, 0, form);
              default: wc_leaf_fence(c, AccHinvalVvma, 0, 0, form);
            endcase
          if (sp.g_on)
            case (form)
              0: wc_leaf_fence(c, AccHfenceGvma, 1, 1, form);
              1: wc_leaf_fence(c, AccHfenceGvma, 0, 1, form);
              2: wc_leaf_fence(c, AccHfenceGvma, 1, 0, form);
              3: wc_leaf_fence(c, AccHfenceGvma, 0, 0, form);
              default: wc_leaf_fence(c, AccHinvalGvma, 0, 0, form);
            endcase
          // an SFENCE.VMA leaves guest translations alone, which is legal either way
          if (form == 0) wc_fence(c, AccSfenceVma, 1, 0, 1, 0);
        end
        wc_pass(c, 1, form % WcRegions, $sformatf("fence form %0d", form), walks, reads);
      end
    end

    // non-leaf remaps, each followed by the fence the privileged
    // specification asks for (rs1 = x0)
    for (int region = 0; region < WcRegions; region++) begin
      for (int c = 0; c < Cores; c++) begin
        wc_space sp   = wc_spaces[c];
        bit      all  = (region + c) % 2;
        if (sp.vs_on) begin
          sp.remap_table(region, region == 3 ? 2 : 1);
          wc_fence(c, sp.virt ? AccHfenceVvma : AccSfenceVma, 1, 0, all, sp.asid);
          wc_pass(c, 1, region, $sformatf("VS table of region %0d moved", region), walks, reads);
        end
        if (sp.g_on) begin
          sp.remap_g_table(region);
          wc_fence(c, AccHfenceGvma, 1, 0, all, 16'(sp.vmid));
          wc_pass(c, 1, region, $sformatf("G table of region %0d moved", region), walks, reads);
        end
        // a guest page-table page moves in host memory, which only its GPA
        // fence announces
        if (sp.vs_on && sp.g_on) begin
          paddr_t table_gpa = sp.move_leaf_table(region);
          wc_fence(c, AccHfenceGvma, 0, vaddr_t'(table_gpa) >> 2, all, 16'(sp.vmid));
          wc_pass(c, 1, region, $sformatf("VS leaf table page of region %0d moved", region), walks,
                  reads);
        end
      end
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Walk rate
  // ---------------------------------------------------------------------------
  // Every core retires one access in each of two 2 MiB regions, which
  // promotes the upper levels into the walk caches. Then every core misses
  // on the 31 other 4 KiB pages of both regions. The window leaves out the
  // first and the last eighth of the walk answers, where the walks ramp up
  // and drain.
  task automatic test_walk_rate();
    localparam int unsigned RatePages = 2 * (WcPages - 1);
    localparam int unsigned Edge = RatePages * Cores / 8;
    tb_instr warm [$];
    tb_instr measured [$];
    longint  answers [$];
    int      reads_before;
    real     rate;
    env.setup_contexts();
    for (int c = 0; c < Cores; c++) wc_add_space(c, "Sv48", 0, 0, 1, 0);
    reset_cluster();
    axi_latency(40, 40);

    for (int c = 0; c < Cores; c++)
      for (int r = 0; r < 2; r++) warm.push_back(wc_access(c, r, 0));
    foreach (warm[i]) wait_done(warm[i]);
    drain(20000, 100);

    reads_before = env.axi.reads;
    for (int p = 1; p < WcPages; p++)
      for (int r = 0; r < 2; r++)
        for (int c = 0; c < Cores; c++) measured.push_back(wc_access(c, r, p));
    foreach (measured[i]) wait_done(measured[i], 20000);
    foreach (measured[i]) begin
      if (measured[i].path != PathWalk)
        fail($sformatf("measured miss ROB %0d va %h was not answered by a walk",
                       measured[i].rob, measured[i].req.va));
      answers.push_back(measured[i].answer_cycle);
    end
    answers.sort();
    rate = real'(answers.size() - 2 * Edge - 1) /
           real'(answers[answers.size() - Edge - 1] - answers[Edge]);
    $display("walk rate: %0.3f walks per cycle (%0d walks from cycle %0d to %0d, %0.2f reads per walk, target 0.14)",
             rate, answers.size() - 2 * Edge, answers[Edge], answers[answers.size() - Edge - 1],
             real'(env.axi.reads - reads_before) / real'(answers.size()));
    require(rate >= 0.14, $sformatf("walk rate %0.3f is below 0.14 walks per cycle", rate));
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Exact conflict count
  // ---------------------------------------------------------------------------
  // Three cores sweep pages that the slices hold while the fourth sends
  // fences that remove nothing, so slice answers in flight are dropped and
  // repeated. Every answer is an L2 hit or a T+2 hit, and each core's
  // BANK_CONFLICTS must equal the sum of k over its own L2 answers.
  task automatic test_conflict_count();
    localparam int unsigned Sweep = 96;
    tb_instr sweeps [Cores][$];
    tb_instr fence;
    int      fences = 0;
    env.setup_contexts();
    for (int c = 0; c < Cores; c++) wc_add_space(c, "Sv48", 0, 0, 1, 0);
    reset_cluster();
    axi_latency(40, 40);

    // the slices learn every page
    for (int c = 0; c < Cores - 1; c++)
      for (int p = 0; p < Sweep; p++) void'(wc_access(c, p / WcPages, p % WcPages));
    drain(40000, 200);
    apb_write(RegCtrl, 32'h0000_0100, 4'h2);

    for (int round = 0; round < 6; round++) begin
      for (int c = 0; c < Cores - 1; c++)
        for (int p = 0; p < Sweep; p++) sweeps[c].push_back(wc_access(c, p / WcPages, p % WcPages));
      forever begin
        bit busy = 0;
        foreach (sweeps[c, i]) busy |= !sweeps[c][i].answered;
        if (!busy) break;
        // an address fence in an ASID that no core uses
        if (fence == null || fence.answered) begin
          fence = env.cores[Cores - 1].alloc_fence(0, 64'h0000_7000_0000_0000, 0, 16'h99);
          fences++;
        end
        tick(3);
      end
    end
    drain(40000, 100);

    for (int c = 0; c < Cores - 1; c++) begin
      logic [31:0] l2_hits;
      logic [31:0] conflicts;
      logic [31:0] walks;
      int          l2_seen = 0;
      int          k_sum = 0;
      tb_instr list [$] = sweeps[c];
      foreach (list[i]) begin
        tb_instr in = list[i];
        if (in.path == PathL2) begin
          l2_seen++;
          k_sum += (in.answer_cycle - in.accept_cycle - 8) / 2;
        end
      end
      apb_read(reg_event(c, 2), l2_hits);
      apb_read(reg_event(c, 3), conflicts);
      apb_read(reg_event(c, 4), walks);
      $display("core %0d: %0d L2 answers with k summing to %0d; L2_HITS %0d, BANK_CONFLICTS %0d, WALKS %0d",
               c, l2_seen, k_sum, l2_hits, conflicts, walks);
      require(walks == 0, $sformatf("core %0d walked %0d times, so the slices did not hold every page", c, walks));
      require(l2_seen > 60, $sformatf("core %0d: only %0d L2 answers", c, l2_seen));
      require(l2_hits == l2_seen,
              $sformatf("core %0d: L2_HITS is %0d, the port saw %0d L2 answers", c, l2_hits, l2_seen));
      require(conflicts == k_sum,
              $sformatf("core %0d: BANK_CONFLICTS is %0d, the L2 answers lost %0d presentation cycles",
                        c, conflicts, k_sum));
    end
    $display("%0d fences from core %0d during the sweeps", fences, Cores - 1);
    require(env.l2_k_max > 0, "no L2 answer lost a presentation cycle");
  endtask

  // ---------------------------------------------------------------------------
  // Squash comparisons
  // ---------------------------------------------------------------------------
  tb_instr wc_after [2][$];  // correct-path requests whose answers both runs must share
  vpn_t    wc_slot_vpn [2][ReleaseCfg.ShadowEntries];  // core 0 shadow slots after the squash
  bit      wc_slot_valid [2][ReleaseCfg.ShadowEntries];

  task automatic wc_at(longint start, longint offset);
    if (cycle > start + offset) fail($sformatf("program step at offset %0d reached late, at %0d", offset,
                                               cycle - start));
    while (cycle < start + offset) tick();
  endtask

  // Core 0 runs Sv48 and core 1 a Sv48 guest over Sv48x4. Their correct
  // paths promote the upper levels of regions 0 and 1; the wrong paths walk
  // new pages there (walk-cache hits) and in regions 2 and 3 (walks that
  // would fill the caches).
  task automatic wc_squash_program(bit burst, longint start);
    tb_instr warm [$];
    for (int c = 0; c < 2; c++)
      for (int r = 0; r < 2; r++) warm.push_back(wc_access(c, r, 0));
    foreach (warm[i]) wait_done(warm[i], 5000);
    for (int step = 0; step < 6; step++) begin
      wc_at(start, 2500 + step * 1500);
      for (int c = 0; c < 2; c++) begin
        tb_core  cm = env.cores[c];
        tb_instr branch;
        void'(wc_access(c, step % 2, 1 + step));
        branch = cm.alloc_branch(burst, 1000000);
        if (burst) begin
          void'(wc_access(c, step % 2, 10 + step));
          void'(wc_access(c, 2 + step % 2, 10 + step, 1));
          void'(wc_access(c, 2 + (step + 1) % 2, 20 + step));
          branch.resolve_at = cycle + $urandom_range(1200, 60);
        end
      end
    end
  endtask

  task automatic test_squash_walk_cache();
`ifdef GDT_TB_STATE
    env.setup_contexts();
    wc_add_space(0, "Sv48", 0, 0, 1, 0);
    wc_add_space(1, "Sv48 over Sv48x4", 1, 0, 1, 1);
    foreach (env.cores[c]) env.cores[c].start_rob = 8'd200;
    env.axi.in_order = 1;
    for (int run = 0; run < 2; run++) begin
      longint start;
      reset_cluster();
      axi_latency(40, 40);
      start = cycle;
      wc_squash_program(run == 0, start);
      drain(40000, 400);
      u_state.snapshot(run);
      tick();
    end
    void'(u_state.compare("walk caches"));
`else
    fail("squash comparison needs the state probe (dv/top/tb_state.f)");
`endif
  endtask

  // A full shadow buffer on core 0 meets a wrong-path burst. Fourteen
  // answered loads and a load whose leaf read is held for 1,500 cycles sit
  // behind a held instruction. With the burst, two wrong-path walks fill the
  // last two slots and the late load replaces the younger one, so after the
  // squash it is in another slot than without the burst. Everything after
  // the squash must come out the same in both runs.
  task automatic wc_full_program(bit burst, longint start, int run, vaddr_t vas [$]);
    tb_core  cm = env.cores[0];
    tb_instr holder;
    tb_instr branch;
    tb_instr late;
    holder = cm.alloc_nop();
    holder.hold = 1;
    for (int i = 0; i < 14; i++) void'(cm.alloc_mem(vas[i], AccLoad));
    late   = cm.alloc_mem(vas[14], AccLoad);
    branch = cm.alloc_branch(burst, 1000000);

    wc_at(start, 800);
    if (burst) begin
      void'(cm.alloc_mem(vas[15], AccLoad));
      void'(cm.alloc_mem(vas[16], AccLoad));
    end
    wc_at(start, 1400);
`ifdef GDT_TB_STATE
    u_state.snapshot(2);
    $display("run %0d before the late walk returns: %0d shadow entries", run, u_state.shadow_count(2, 0));
    require(u_state.shadow_count(2, 0) == (burst ? 16 : 14),
            $sformatf("run %0d: %0d shadow entries before the late walk returns", run,
                      u_state.shadow_count(2, 0)));
`endif
    wait_done(late, 4000);
    wc_at(start, 2600);
    if (burst) branch.resolve_at = cycle;
    wc_at(start, 2700);
`ifdef GDT_TB_STATE
    u_state.snapshot(2);
    $display("run %0d after the squash: %0d shadow entries", run, u_state.shadow_count(2, 0));
    require(u_state.shadow_count(2, 0) == 15,
            $sformatf("run %0d: %0d shadow entries after the squash, expected 15", run,
                      u_state.shadow_count(2, 0)));
    begin
      bit late_held = 0;
      for (int i = 0; i < ReleaseCfg.ShadowEntries; i++) begin
        wc_slot_valid[run][i] = u_state.shadow_valid[2][0][i] === 1'b1;
        wc_slot_vpn[run][i]   = u_state.shadow_entry[2][0][i].vpn;
        late_held |= wc_slot_valid[run][i] && wc_slot_vpn[run][i] == vpn_t'(vas[14] >> 12);
      end
      require(late_held, $sformatf("run %0d: the late translation is not in the shadow buffer", run));
    end
`endif

    // correct path: shadow hits, then walks with one free slot
    wc_at(start, 2800);
    for (int i = 0; i < 15; i++) wc_after[run].push_back(cm.alloc_mem(vas[i] + 64'h10, AccLoad));
    for (int i = 17; i < 25; i++) wc_after[run].push_back(cm.alloc_mem(vas[i], AccLoad));
    wc_at(start, 3600);
    holder.hold = 0;
    wc_at(start, 4000);
    for (int i = 0; i < 25; i++) wc_after[run].push_back(cm.alloc_mem(vas[i] + 64'h20, AccLoad));
    for (int i = 25; i < 29; i++) wc_after[run].push_back(cm.alloc_mem(vas[i], AccLoad));
  endtask

  task automatic test_shadow_full_squash();
`ifdef GDT_TB_STATE
    vaddr_t vas [$];
    int     differ = 0;
    env.setup_contexts();
    wc_add_space(0, "Sv48", 0, 0, 1, 0);
    for (int i = 0; i < 29; i++) vas.push_back(wc_spaces[0].va(i / 8, 1 + i % 8));
    env.axi.extra_delay[wc_spaces[0].pte_slot(vas[14], 0)] = 1500;
    env.cores[0].start_rob = 8'd200;
    env.axi.in_order = 1;
    for (int run = 0; run < 2; run++) begin
      longint start;
      reset_cluster();
      axi_latency(40, 40);
      start = cycle;
      wc_full_program(run == 0, start, run, vas);
      drain(40000, 400);
      for (int i = 0; i < wc_after[run].size(); i++) begin
        wc_after[run][i].accept_cycle -= start;
        wc_after[run][i].answer_cycle -= start;
      end
      u_state.snapshot(run);
      tick();
    end
    for (int i = 0; i < wc_after[0].size(); i++) begin
      tb_instr a = wc_after[0][i];
      tb_instr b = wc_after[1][i];
      if (a.rob != b.rob || a.accept_cycle != b.accept_cycle || a.answer_cycle != b.answer_cycle ||
          a.rsp != b.rsp) begin
        differ++;
        fail($sformatf("request %0d (va %h) after the squash: ROB %0d accepted at %0d answered at %0d (%s pa %h) with the burst, ROB %0d at %0d and %0d (%s pa %h) without",
                       i, a.req.va, a.rob, a.accept_cycle, a.answer_cycle, a.rsp.cause.name(),
                       a.rsp.pa, b.rob, b.accept_cycle, b.answer_cycle, b.rsp.cause.name(), b.rsp.pa));
      end
    end
    $display("%0d requests after the squash compared, %0d differ", wc_after[0].size(), differ);
    begin
      int moved = 0;
      for (int i = 0; i < ReleaseCfg.ShadowEntries; i++)
        moved += wc_slot_valid[0][i] != wc_slot_valid[1][i] ||
                 (wc_slot_valid[0][i] && wc_slot_vpn[0][i] != wc_slot_vpn[1][i]);
      $display("shadow slots that hold another translation (or none) after the squash: %0d", moved);
    end
    void'(u_state.compare("full shadow buffer", 0, 1));
`else
    fail("squash comparison needs the state probe (dv/top/tb_state.f)");
`endif
  endtask

  // ---------------------------------------------------------------------------
  task automatic run_walk_test(string name, output bit found);
    found = 1;
    case (name)
      "walk_cache_single":  test_walk_cache(0);
      "walk_cache_nested":  test_walk_cache(1);
      "walk_rate":          test_walk_rate();
      "conflict_count":     test_conflict_count();
      "squash_walk_cache":  test_squash_walk_cache();
      "shadow_full_squash": test_shadow_full_squash();
      default:              found = 0;
    endcase
  endtask
