// Cluster tests of nested and single-stage translation under every stage mode

  tb_guest_space guest_spaces [$];
  bit            guest_space_used [int];

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  // Single-stage Sv39 tables for satp of one core
  function automatic void build_sv39_tables(int core, int fault_pct);
    tb_core cm   = env.cores[core];
    paddr_t root = env.mem.alloc_table();
    vaddr_t base = 64'h0000_0020_0000_0000 + 64'(core) * 64'h0000_0008_0000_0000;
    env.roots[core]  = root;
    cm.pages.delete();
    cm.csr.satp_mode = SatpSv39;
    cm.csr.satp_ppn  = ppn_t'(root >> 12);
    for (int i = 0; i < 24; i++) begin
      vaddr_t va = base + vaddr_t'(i) * 64'h3000;
      paddr_t pa = paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000});
      env.mem.map_sv39(root, va, pa, 0, env.random_flags(fault_pct));
      cm.pages.push_back('{va, 0});
    end
    for (int i = 0; i < 4; i++) begin
      vaddr_t va = base + 64'h1_0000_0000 + vaddr_t'(i) * 64'h00a0_0000;
      paddr_t pa = paddr_t'({$urandom_range(32'h7fff, 32'h100), 21'h0});
      env.mem.map_sv39(root, va, pa, 1, env.random_flags(fault_pct));
      cm.pages.push_back('{va, 1});
    end
    for (int i = 0; i < 2; i++) begin
      vaddr_t va = base + 64'h4_0000_0000 + vaddr_t'(i) * 64'h8000_0000;
      paddr_t pa = paddr_t'({$urandom_range(32'h3ff, 32'h10), 30'h0});
      env.mem.map_sv39(root, va, pa, 2, env.random_flags(fault_pct));
      cm.pages.push_back('{va, 2});
    end
    for (int i = 0; i < 4; i++) begin
      vaddr_t va = 64'hffff_ffff_c000_0000 + vaddr_t'(i) * 64'h2000;
      paddr_t pa = paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000});
      env.mem.map_sv39(root, va, pa, 0, PteLeafRwx | PteG);
      cm.pages.push_back('{va, 0});
    end
  endfunction

  function automatic void add_space(string name, bit [3:0] vs_mode, bit g_on, asid_t asid,
                                    vmid_t vmid, vaddr_t va_base, paddr_t gpa_base);
    tb_guest_space sp = new(env.mem, name, vs_mode, g_on, asid, vmid, va_base, gpa_base);
    guest_spaces.push_back(sp);
  endfunction

  // Sv48 at satp on cores 0 and 2, Sv39 on cores 1 and 3, and one guest
  // space for each pair of stage modes
  function automatic void nested_build(int fault_pct);
    build_tables(24, fault_pct);
    build_sv39_tables(1, fault_pct);
    build_sv39_tables(3, fault_pct);
    guest_spaces.delete();
    guest_space_used.delete();
    add_space("Sv48 over Sv48x4", SatpSv48, 1, 16'h21, 14'd1, 64'h0000_0040_0000_0000,
              56'h0000_0100_0000_0000);
    add_space("Sv39 over Sv48x4", SatpSv39, 1, 16'h22, 14'd2, 64'h0000_0010_0000_0000,
              56'h0000_0200_0000_0000);
    add_space("Sv48 over Bare", SatpSv48, 0, 16'h23, 14'd3, 64'h0000_0040_0000_0000,
              56'h0000_0300_0000_0000);
    add_space("Bare over Sv48x4", SatpBare, 1, 16'h24, 14'd4, 64'h0, 56'h0000_0400_0000_0000);
    add_space("Sv39 over Bare", SatpSv39, 0, 16'h25, 14'd5, 64'h0000_0010_0000_0000,
              56'h0000_0500_0000_0000);
    add_space("Bare over Bare", SatpBare, 0, 16'h26, 14'd6, 64'h0, 56'h0000_0600_0000_0000);
    foreach (guest_spaces[i]) guest_spaces[i].build();
    foreach (guest_spaces[i]) check_space_model(guest_spaces[i]);
  endfunction

  // The model must agree with how the tables were built: every page
  // translates through the G-stage mapping at the sizes it was built with,
  // and a store in U-mode faults on every fault page
  function automatic void check_space_model(tb_guest_space sp);
    csr_t      csr = sp.with_csr('0);
    core_req_t req = '0;
    csr.vsstatus_sum = 1;
    req.virt   = 1;
    req.priv   = PrivS;
    req.access = AccLoad;
    foreach (sp.pages[i]) begin
      ref_result_t res;
      paddr_t      want;
      req.va = sp.pages[i].va + 64'h18;
      res    = ref_translate(env.mem, req, csr, env.mem.version);
      want   = env.mem.g_host(sp.g_root, sp.page_gpa[i] + 56'h18);
      if (res.cause != CauseNone || res.pa != want || res.vs_level != sp.page_vs_level[i] ||
          res.g_level != sp.page_g_level[i])
        fail($sformatf("model of %s: page %h gives %s pa %h sizes %0d/%0d, built as pa %h sizes %0d/%0d",
                       sp.name, req.va, res.cause.name(), res.pa, res.vs_level, res.g_level,
                       want, sp.page_vs_level[i], sp.page_g_level[i]));
    end
    req.priv   = PrivU;
    req.access = AccStore;
    foreach (sp.fault_pages[i]) begin
      ref_result_t res;
      req.va = sp.fault_pages[i].va;
      res    = ref_translate(env.mem, req, csr, env.mem.version);
      if (res.cause == CauseNone)
        fail($sformatf("model of %s: fault page %h (%s) translates", sp.name, req.va,
                       sp.fault_names[i]));
      else if (env.trace)
        $display("%s: %s gives %s gpa %h implicit %0d", sp.name, sp.fault_names[i],
                 res.cause.name(), res.gpa, res.implicit);
    end
  endfunction

  // Core c runs guest space (c + phase) modulo the number of spaces. Only
  // called while the cores are idle, because a CSR change has no ordering
  // against requests in flight.
  int guest_of_core [Cores];

  function automatic void nested_assign(int phase);
    for (int c = 0; c < Cores; c++) begin
      int            s  = (c + phase) % guest_spaces.size();
      tb_guest_space sp = guest_spaces[s];
      tb_core        cm = env.cores[c];
      guest_of_core[c]   = s;
      guest_space_used[s] = 1;
      cm.csr              = sp.with_csr(cm.csr);
      cm.csr.vsstatus_sum = $urandom_range(1);
      cm.csr.vsstatus_mxr = $urandom_range(3) == 0;
      cm.guest_pages      = sp.pages;
      foreach (sp.fault_pages[i]) cm.guest_pages.push_back(sp.fault_pages[i]);
      env.guest_gpas[c]   = sp.page_gpa;
      $display("phase %0d: core %0d runs %s (VMID %0d), satp %s", phase, c, sp.name, sp.vmid,
               cm.csr.satp_mode == SatpSv39 ? "Sv39" : "Sv48");
    end
  endfunction

  // A leaf of one stage of a random guest page gets a new translation or new
  // permissions, and now and then a core of that space fences it
  function automatic void nested_remap();
    int            s  = $urandom_range(guest_spaces.size() - 1);
    tb_guest_space sp = guest_spaces[s];
    int            i;
    if (sp.pages.size() == 0 || (sp.vs_mode == SatpBare && !sp.g_on)) return;
    i = $urandom_range(sp.pages.size() - 1);
    if (sp.g_on && (sp.vs_mode == SatpBare || $urandom_range(1))) begin
      int     level = sp.page_g_level[i];
      paddr_t slot  = env.mem.g_pte_addr(sp.g_root, sp.page_gpa[i], level);
      bit [7:0] flags = PteV | PteR | PteX | PteU | PteA | PteD;
      if ($urandom_range(3) != 0) flags |= PteW;
      env.mem.write(slot, {10'b0, 44'(sp.random_hpa(level) >> 12), 2'b0, flags});
      if (env.trace) $display("%0d remap G leaf of GPA %h in %s", cycle, sp.page_gpa[i], sp.name);
    end else begin
      int        level = sp.page_vs_level[i];
      paddr_t    slot  = env.mem.vs_pte_addr(sp.vs_root_gpa, sp.g_root, sp.pages[i].va, level,
                                             sp.vs_mode == SatpSv39);
      bit [63:0] pte   = env.mem.read_now(slot);
      env.mem.write(slot, {pte[63:8], sp.vs_flags()});
      if (env.trace) $display("%0d new VS leaf flags of VA %h in %s", cycle, sp.pages[i].va, sp.name);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Coverage of the answers
  // ---------------------------------------------------------------------------
  function automatic void nested_check_coverage();
    bit want_implicit = 0;
    env.print_coverage();
    foreach (guest_space_used[s]) begin
      tb_guest_space sp = guest_spaces[s];
      foreach (sp.want_combo[key])
        require(env.combo_seen.exists(key),
                $sformatf("no guest translation of size pair %s was answered (%s)", key, sp.name));
      foreach (sp.want_cause[c])
        require(env.cause_seen.exists(c),
                $sformatf("cause %0d (%s) was never answered (%s)", c, c.name(), sp.name));
      want_implicit |= sp.want_implicit;
    end
    if (want_implicit) require(env.implicit_seen > 0, "no guest-page fault with implicit set");
    require(env.guest_hist.count(PathHit) > 0, "no guest translation hit at T+2");
    require(env.guest_hist.count(PathWalk) > 0, "no guest translation walked");
  endfunction

  // A size pair that the random draw missed is reached by one load of each
  // privilege on a page built for it
  task automatic nested_reach_combos();
    priv_e privs [2] = '{PrivS, PrivU};
    for (int c = 0; c < Cores; c++) env.cores[c].random_on = 0;
    drain(40000, 50);
    for (int phase = 0; phase < 6; phase++) begin
      nested_assign(phase);
      for (int c = 0; c < Cores; c++) begin
        tb_guest_space sp = guest_spaces[guest_of_core[c]];
        foreach (sp.pages[i]) begin
          string key = {ref_size_name(sp.page_vs_level[i], sp.page_vs_level[i] < 0), " x ",
                        ref_size_name(sp.page_g_level[i], sp.page_g_level[i] < 0)};
          if (!sp.want_combo.exists(key) || env.combo_seen.exists(key)) continue;
          foreach (privs[k]) begin
            tb_instr in = env.cores[c].alloc_guest(sp.pages[i].va + 64'h80, AccLoad, privs[k]);
            wait_done(in);
            if (env.combo_seen.exists(key)) break;
          end
        end
      end
      drain(40000, 50);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  // Guest and single-stage traffic on all four cores with wrong paths, traps,
  // interrupts, fences of every kind, PTE changes at both stages, AXI
  // reordering and backpressure. The cores move to the next guest space
  // after every phase, and the reset variant resets the cluster in the
  // middle of some phases.
  task automatic test_nested_random(int phases, int phase_cycles, bit with_fences, bit remap,
                                    bit resets);
    nested_build(10);
    reset_cluster();
    axi_latency(10, 60, 70, 20);
    for (int phase = 0; phase < phases; phase++) begin
      nested_assign(phase);
      for (int c = 0; c < Cores; c++) begin
        tb_core cm = env.cores[c];
        cm.random_on       = 1;
        cm.guest_pct       = 60;
        cm.hyper_pct       = 15;
        cm.fence_pct       = with_fences ? 4 : 0;
        cm.guest_fence_pct = 70;
        cm.probe_fence_pct = with_fences ? 20 : 0;
        cm.interrupt_pct   = 1;
        cm.branch_pct      = 6;
        cm.trap_pct        = 5;
        cm.page_window     = 0;
      end
      for (int t = 0; t < phase_cycles; t += 50) begin
        tick(50);
        if (remap && $urandom_range(5) == 0) nested_remap();
        if (resets && phase % 2 == 1 && t == (phase_cycles / 100) * 50) begin
          $display("reset in phase %0d with %0d AXI reads and %0d requests outstanding", phase,
                   env.axi.outstanding(), env.outstanding());
          reset_cluster($urandom_range(6, 1));
        end
      end
      drain(40000, 50);
    end
    require(env.answers_checked > 400, "too few answers");
    nested_reach_combos();
    nested_check_coverage();
  endtask

  // ---------------------------------------------------------------------------
  // Remapping with fences
  // ---------------------------------------------------------------------------
  function automatic void expect_model(tb_instr in, string what);
    ref_result_t res = ref_translate(env.mem, in.req, in.csr, env.mem.version);
    if (!tb_env::outcome_matches(res, in.rsp))
      fail($sformatf("%s: ROB %0d %s va %h answered %s pa %h gpa %h, the model gives %s", what,
                     in.rob, in.req.access.name(), in.req.va, in.rsp.cause.name(), in.rsp.pa,
                     in.rsp.gpa, tb_env::outcome_name(res)));
  endfunction

  // The answer may come from the tables of either version
  function automatic void expect_either(tb_instr in, int unsigned old_version, string what);
    ref_result_t earlier = ref_translate(env.mem, in.req, in.csr, old_version);
    ref_result_t later   = ref_translate(env.mem, in.req, in.csr, env.mem.version);
    if (!tb_env::outcome_matches(earlier, in.rsp) && !tb_env::outcome_matches(later, in.rsp))
      fail($sformatf("%s: ROB %0d %s va %h answered %s pa %h gpa %h, the model gives %s or %s",
                     what, in.rob, in.req.access.name(), in.req.va, in.rsp.cause.name(),
                     in.rsp.pa, in.rsp.gpa, tb_env::outcome_name(earlier),
                     tb_env::outcome_name(later)));
  endfunction

  // No acknowledged fence covers the translation of version old_version, so
  // it may still be in use
  function automatic bit old_translation_legal(tb_instr in, int unsigned old_version);
    ref_result_t earlier = ref_translate(env.mem, in.req, in.csr, old_version);
    return old_version >= env.floor_version(in, earlier);
  endfunction

  // A guest translation is used until it is cached, one stage's leaf changes,
  // a fence of each HFENCE form follows, and the next access must see the
  // change once a fence covers the old translation
  task automatic test_nested_remap();
    nested_build(0);
    reset_cluster();
    axi_latency(20, 40);
    nested_assign(0);
    for (int round = 0; round < 24; round++) begin
      int            c  = round % Cores;
      tb_core        cm = env.cores[c];
      tb_guest_space sp = guest_spaces[guest_of_core[c]];
      int            i  = (round / Cores) % sp.pages.size();
      int            form = (round / 2) % 4;
      vaddr_t        va = sp.pages[i].va + 64'h40;
      tb_instr       in;
      tb_instr       fence;
      bit            g_side;
      int unsigned   old_version;
      string         what;
      if (sp.vs_mode == SatpBare && !sp.g_on) continue;
      in = cm.alloc_guest(va, AccLoad, PrivS);
      wait_done(in);
      in = cm.alloc_guest(va + 8, AccLoad, PrivS);
      wait_done(in);
      drain(20000, 20);
      old_version = env.mem.version;
      g_side = sp.g_on && (sp.vs_mode == SatpBare || round % 2 == 0);
      if (g_side) begin
        int     level = sp.page_g_level[i];
        paddr_t slot  = env.mem.g_pte_addr(sp.g_root, sp.page_gpa[i], level);
        env.mem.write(slot, {10'b0, 44'(sp.random_hpa(level) >> 12), 2'b0,
                             PteV | PteR | PteW | PteX | PteU | PteA | PteD});
        // rs1 of HFENCE.GVMA is the GPA shifted right by two
        case (form)
          0: fence = cm.alloc_fence(0, vaddr_t'(sp.page_gpa[i]) >> 2, 0, 16'(sp.vmid), AccHfenceGvma);
          1: fence = cm.alloc_fence(1, 0, 0, 16'(sp.vmid), AccHfenceGvma);
          2: fence = cm.alloc_fence(0, vaddr_t'(sp.page_gpa[i]) >> 2, 1, 0, AccHinvalGvma);
          default: fence = cm.alloc_fence(1, 0, 1, 0, AccHfenceGvma);
        endcase
      end else begin
        int        level = sp.page_vs_level[i];
        paddr_t    slot  = env.mem.vs_pte_addr(sp.vs_root_gpa, sp.g_root, sp.pages[i].va, level,
                                               sp.vs_mode == SatpSv39);
        bit [63:0] pte   = env.mem.read_now(slot);
        // R and W go, so the next load page-faults
        env.mem.write(slot, pte & ~64'(PteR | PteW));
        case (form)
          0: fence = cm.alloc_fence(0, va, 0, sp.asid, AccHfenceVvma);
          1: fence = cm.alloc_fence(1, 0, 0, sp.asid, AccHfenceVvma);
          2: fence = cm.alloc_fence(0, va, 1, 0, AccHinvalVvma);
          default: fence = cm.alloc_fence(1, 0, 1, 0, AccHfenceVvma);
        endcase
      end
      wait_done(fence);
      // an HINVAL form takes effect once the SFENCE.INVAL.IR behind it is answered
      if (form == 2) begin
        fence = cm.alloc_fence(1, 0, 1, 0, AccSfenceInvalIr);
        wait_done(fence);
      end
      in = cm.alloc_guest(va + 16, AccLoad, PrivS);
      wait_done(in);
      what = $sformatf("%s, %s leaf changed, fence form %0d", sp.name,
                       g_side ? "G-stage" : "VS-stage", form);
      if (!old_translation_legal(in, old_version)) begin
        expect_model(in, what);
      end else begin
        // A global VS leaf outlives the forms that name the guest ASID, so
        // either translation is right here. The form without one removes it.
        expect_either(in, old_version, what);
        fence = cm.alloc_fence(0, va, 1, 0, AccHfenceVvma);
        wait_done(fence);
        in = cm.alloc_guest(va + 24, AccLoad, PrivS);
        wait_done(in);
        expect_model(in, {what, ", then HFENCE.VVMA without an ASID"});
      end
      drain(20000, 20);
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Global guest pages under HFENCE.VVMA
  // ---------------------------------------------------------------------------
  function automatic void vs_leaf_update(tb_guest_space sp, int i, bit [7:0] set_flags,
                                         bit [7:0] clear_flags);
    paddr_t    slot = env.mem.vs_pte_addr(sp.vs_root_gpa, sp.g_root, sp.pages[i].va,
                                          sp.page_vs_level[i], sp.vs_mode == SatpSv39);
    bit [63:0] pte  = env.mem.read_now(slot);
    env.mem.write(slot, (pte | 64'(set_flags)) & ~64'(clear_flags));
  endfunction

  task automatic guest_load(tb_core cm, vaddr_t va, output tb_instr in);
    in = cm.alloc_guest(va, AccLoad, PrivS);
    wait_done(in);
  endtask

  // A guest page whose VS-stage leaf is global and a non-global page of the
  // same guest ASID are cached, both leaves lose R and W, and the HFENCE.VVMA
  // forms follow from the narrowest. The forms that name the ASID must
  // remove the non-global page and may keep the global one, and the form
  // without an ASID must remove it.
  task automatic test_nested_global_fence();
    nested_build(0);
    reset_cluster();
    axi_latency(20, 40);
    nested_assign(0);
    for (int c = 0; c < Cores; c++) begin
      tb_core        cm = env.cores[c];
      tb_guest_space sp = guest_spaces[guest_of_core[c]];
      int            picked [$];
      vaddr_t        global_va;
      vaddr_t        local_va;
      int unsigned   old_version;
      ref_result_t   res;
      tb_instr       in;
      tb_instr       fence;
      if (sp.vs_mode == SatpBare) continue;
      foreach (sp.pages[i])
        if (sp.page_vs_level[i] == 0 && picked.size() < 2) picked.push_back(i);
      require(picked.size() == 2, $sformatf("%s has two 4 KiB VS-stage pages", sp.name));
      if (picked.size() < 2) continue;
      global_va = sp.pages[picked[0]].va + 64'h40;
      local_va  = sp.pages[picked[1]].va + 64'h40;

      // S-mode loads that fault once R is gone
      cm.csr.vsstatus_sum = 1;
      cm.csr.vsstatus_mxr = 0;
      cm.csr.mstatus_mxr  = 0;
      vs_leaf_update(sp, picked[0], PteG, 0);
      vs_leaf_update(sp, picked[1], 0, PteG);

      for (int n = 0; n < 2; n++) begin
        guest_load(cm, global_va + 64'(8 * n), in);
        res = ref_translate(env.mem, in.req, in.csr, env.mem.version);
        require(res.cause == CauseNone && res.global_page,
                $sformatf("%s: page %h translates as a global page", sp.name, global_va));
        expect_model(in, $sformatf("%s, global page cached", sp.name));
        guest_load(cm, local_va + 64'(8 * n), in);
        res = ref_translate(env.mem, in.req, in.csr, env.mem.version);
        require(res.cause == CauseNone && !res.global_page,
                $sformatf("%s: page %h translates as a non-global page", sp.name, local_va));
        expect_model(in, $sformatf("%s, non-global page cached", sp.name));
      end
      drain(20000, 20);

      old_version = env.mem.version;
      vs_leaf_update(sp, picked[0], 0, PteR | PteW);
      vs_leaf_update(sp, picked[1], 0, PteR | PteW);

      // x0, ASID
      fence = cm.alloc_fence(1, 0, 0, sp.asid, AccHfenceVvma);
      wait_done(fence);
      guest_load(cm, local_va + 64'h10, in);
      res = ref_translate(env.mem, in.req, in.csr, env.mem.version);
      require(res.cause == CauseLoadPage, $sformatf("%s: page %h faults once R is gone", sp.name,
                                                    local_va));
      expect_model(in, $sformatf("%s, non-global page after HFENCE.VVMA x0, ASID", sp.name));
      guest_load(cm, global_va + 64'h10, in);
      require(old_translation_legal(in, old_version),
              $sformatf("%s: the model keeps page %h legal after HFENCE.VVMA x0, ASID", sp.name,
                        global_va));
      expect_either(in, old_version,
                    $sformatf("%s, global page after HFENCE.VVMA x0, ASID", sp.name));

      // page, ASID
      fence = cm.alloc_fence(0, global_va, 0, sp.asid, AccHfenceVvma);
      wait_done(fence);
      guest_load(cm, global_va + 64'h18, in);
      require(old_translation_legal(in, old_version),
              $sformatf("%s: the model keeps page %h legal after HFENCE.VVMA page, ASID",
                        sp.name, global_va));
      expect_either(in, old_version,
                    $sformatf("%s, global page after HFENCE.VVMA page, ASID", sp.name));

      // page, x0
      fence = cm.alloc_fence(0, global_va, 1, 0, AccHfenceVvma);
      wait_done(fence);
      guest_load(cm, global_va + 64'h20, in);
      res = ref_translate(env.mem, in.req, in.csr, env.mem.version);
      require(res.cause == CauseLoadPage, $sformatf("%s: page %h faults once R is gone", sp.name,
                                                    global_va));
      expect_model(in, $sformatf("%s, global page after HFENCE.VVMA page, x0", sp.name));
      drain(20000, 20);
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  task automatic run_nested_test(string name, output bit found);
    found = 1;
    case (name)
      "nested_random":       test_nested_random(6, 1000, 1, 1, 0);
      "nested_random_quiet": test_nested_random(6, 800, 0, 0, 0);
      "nested_reset":        test_nested_random(6, 900, 1, 1, 1);
      "nested_remap":        test_nested_remap();
      "nested_global_fence": test_nested_global_fence();
      default:               found = 0;
    endcase
  endtask
