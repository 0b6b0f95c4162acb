// Cluster tests of every fence form: bounds under full load, random fences, fence corner cases

  // ---------------------------------------------------------------------------
  // Fence kinds and their latencies
  // ---------------------------------------------------------------------------
  int unsigned fence_kind_hist [string][int];
  bit          fence_noted [tb_instr];
  bit          fence_monitor_on;

  function automatic string fence_name(access_e access);
    case (access)
      AccSfenceVma:     return "SFENCE.VMA";
      AccSinvalVma:     return "SINVAL.VMA";
      AccHfenceVvma:    return "HFENCE.VVMA";
      AccHfenceGvma:    return "HFENCE.GVMA";
      AccHinvalVvma:    return "HINVAL.VVMA";
      AccHinvalGvma:    return "HINVAL.GVMA";
      AccSfenceWInval:  return "SFENCE.W.INVAL";
      AccSfenceInvalIr: return "SFENCE.INVAL.IR";
      default:          return "not a fence";
    endcase
  endfunction

  // Kind and scope, for example "HFENCE.GVMA gpa vmid"
  function automatic string fence_kind(tb_instr in);
    string rs1;
    string rs2;
    if (in.req.access inside {AccSfenceWInval, AccSfenceInvalIr}) return fence_name(in.req.access);
    if (in.req.access inside {AccHfenceGvma, AccHinvalGvma}) begin
      rs1 = in.req.rs1_zero ? "all" : "gpa";
      rs2 = in.req.rs2_zero ? "" : " vmid";
    end else begin
      rs1 = in.req.rs1_zero ? "all" : "va";
      rs2 = in.req.rs2_zero ? "" : " asid";
    end
    return {fence_name(in.req.access), " ", rs1, rs2};
  endfunction

  // Cycles from the start at the retire pointer to the acknowledgment, as
  // the bounds of the interface specification count them
  function automatic int fence_latency(tb_instr in);
    longint start = in.head_cycle > in.accept_cycle ? in.head_cycle : in.accept_cycle;
    return int'(in.answer_cycle - start);
  endfunction

  function automatic void note_fence(tb_instr in);
    fence_noted[in] = 1;
    fence_kind_hist[fence_kind(in)][fence_latency(in)]++;
  endfunction

  // Every answered fence of every core is counted once, before it retires
  task automatic fence_monitor();
    fence_monitor_on = 1;
    forever begin
      tick();
      foreach (env.cores[c])
        foreach (env.cores[c].rob_q[i]) begin
          tb_instr in = env.cores[c].rob_q[i];
          if (in.kind == KindFence && in.answered && !fence_noted.exists(in)) note_fence(in);
        end
    end
  endtask

  function automatic int fence_kind_count(string prefix);
    int total = 0;
    foreach (fence_kind_hist[kind]) begin
      int unsigned per_latency [int] = fence_kind_hist[kind];
      if (kind.substr(0, prefix.len() - 1) != prefix) continue;
      foreach (per_latency[latency]) total += per_latency[latency];
    end
    return total;
  endfunction

  function automatic void print_fence_kinds(string title);
    $display("fence latency by kind (%s), cycles from the start to the acknowledgment", title);
    foreach (fence_kind_hist[kind]) begin
      int unsigned per_latency [int] = fence_kind_hist[kind];
      string       line  = "";
      int          total = 0;
      foreach (per_latency[latency]) begin
        line = {line, $sformatf(" %0d:%0d", latency, per_latency[latency])};
        total += per_latency[latency];
      end
      $display("  %s n=%0d:%s", kind, total, line);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Guest spaces of the fence tests
  // ---------------------------------------------------------------------------
  // One Sv48 over Sv48x4 space per core with VMIDs 1 to 4, or a single one
  // that every core runs in
  function automatic void fence_spaces(bit one_space, bit with_pages);
    guest_spaces.delete();
    guest_space_used.delete();
    for (int s = 0; s < (one_space ? 1 : Cores); s++) begin
      add_space($sformatf("Sv48 over Sv48x4, VMID %0d", s + 1), SatpSv48, 1, 16'(16'h31 + s),
                14'(s + 1), 64'h0000_0040_0000_0000, 56'h0000_0100_0000_0000 +
                56'(s) * 56'h0000_0040_0000_0000);
      if (with_pages) guest_spaces[s].build();
    end
    for (int c = 0; c < Cores; c++) begin
      tb_guest_space sp = guest_spaces[one_space ? 0 : c];
      env.cores[c].csr              = sp.with_csr(env.cores[c].csr);
      env.cores[c].csr.mstatus_sum  = 1;
      env.cores[c].csr.vsstatus_sum = 1;
      env.cores[c].csr.vsstatus_mxr = 0;
      guest_of_core[c]              = one_space ? 0 : c;
    end
  endfunction

  // A fresh 4 KiB guest page of a core, 4 KiB at both stages
  function automatic int fresh_guest_page(int core);
    tb_guest_space sp = guest_spaces[guest_of_core[core]];
    sp.add_combo(0, 0, 1);
    return sp.pages.size() - 1;
  endfunction

  function automatic vaddr_t guest_page_va(int core, int page);
    return guest_spaces[guest_of_core[core]].pages[page].va;
  endfunction

  function automatic paddr_t guest_page_gpa(int core, int page);
    return guest_spaces[guest_of_core[core]].page_gpa[page];
  endfunction

  // New host page behind the G-stage leaf of a guest page
  function automatic void remap_guest_g(int core, int page);
    tb_guest_space sp   = guest_spaces[guest_of_core[core]];
    paddr_t        slot = env.mem.g_pte_addr(sp.g_root, sp.page_gpa[page], sp.page_g_level[page]);
    env.mem.write(slot, {10'b0, 44'(sp.random_hpa(sp.page_g_level[page]) >> 12), 2'b0,
                         PteV | PteR | PteW | PteX | PteU | PteA | PteD});
  endfunction

  // The VS-stage leaf of a guest page loses R and W, so a load page-faults
  function automatic void remap_guest_vs(int core, int page);
    tb_guest_space sp   = guest_spaces[guest_of_core[core]];
    paddr_t        slot = env.mem.vs_pte_addr(sp.vs_root_gpa, sp.g_root, sp.pages[page].va,
                                              sp.page_vs_level[page], 0);
    env.mem.write(slot, env.mem.read_now(slot) & ~64'(PteR | PteW));
  endfunction

  // ---------------------------------------------------------------------------
  // Shootdown bounds under full load
  // ---------------------------------------------------------------------------
  // packed, because the coverage simulator stops converting the bench on an
  // unpacked struct declared in a module and passed by value
  typedef struct packed {
    access_e access;
    bit      rs1_zero;
    bit      rs2_zero;
  } fence_form_t;

  localparam int unsigned FenceForms = 17;
  localparam fence_form_t FenceFormList [FenceForms] = '{
    '{AccSfenceVma, 0, 1}, '{AccSfenceVma, 0, 0}, '{AccSfenceVma, 1, 0}, '{AccSfenceVma, 1, 1},
    '{AccSinvalVma, 0, 1}, '{AccHfenceVvma, 0, 1}, '{AccHfenceVvma, 0, 0},
    '{AccHfenceVvma, 1, 1}, '{AccHfenceVvma, 1, 0}, '{AccHfenceGvma, 0, 1},
    '{AccHfenceGvma, 0, 0}, '{AccHfenceGvma, 1, 0}, '{AccHfenceGvma, 1, 1},
    '{AccHinvalVvma, 0, 1}, '{AccHinvalGvma, 0, 0}, '{AccSfenceWInval, 1, 1},
    '{AccSfenceInvalIr, 1, 1}
  };

  // The bound a fence alone must meet under full load: address-scoped ones
  // 24 cycles, VMID-wide and wider ones 300. Every guest entry of the VMID
  // goes for an HFENCE.GVMA by address, because cached entries are indexed
  // by guest VA.
  function automatic int full_load_bound(fence_form_t form);
    if (form.access inside {AccSfenceWInval, AccSfenceInvalIr}) return env.fence_bound_addr;
    if (form.access inside {AccHfenceGvma, AccHinvalGvma}) return env.fence_bound_wide;
    return form.rs1_zero ? env.fence_bound_wide : env.fence_bound_addr;
  endfunction

  // A held nop turns into the fence once its younger loads are answered, so
  // the fencing core's own shadow buffer is full of entries that belong to
  // instructions younger than the fence.
  function automatic void make_fence(tb_core cm, tb_instr in, fence_form_t form, vaddr_t va,
                                     bit [15:0] operand);
    in.kind         = KindFence;
    in.req.access   = form.access;
    in.req.virt     = 0;
    in.req.va       = form.rs1_zero ? 64'h0 : va;
    in.req.operand  = form.rs2_zero ? 16'h0 : operand;
    in.req.rs1_zero = form.rs1_zero;
    in.req.rs2_zero = form.rs2_zero;
    in.overlapped   = env.fence_in_flight(cm);
    in.hold         = 0;
  endfunction

`ifdef GDT_TB_STATE
  function automatic int shadow_count(int core);
    int n = 0;
    for (int i = 0; i < ReleaseCfg.ShadowEntries; i++) n += u_state.shadow_valid[0][core][i] === 1'b1;
    return n;
  endfunction

  function automatic int contexts_busy();
    int n = 0;
    for (int i = 0; i < WalkContexts; i++) n += u_state.ctx_valid[0][i] === 1'b1;
    return n;
  endfunction
`endif

  // Sixteen answered loads behind a held nop on every core, a quarter of
  // them guest loads, and more until the state probe shows full shadow
  // buffers. The pages go to the core's lists, so a fence can name one that
  // a buffer holds.
  vaddr_t fill_host_vas [Cores][$];
  int     fill_guest_pages [Cores][$];

  task automatic fill_shadows();
    tb_instr loads [$];
    for (int c = 0; c < Cores; c++) begin
      tb_core cm = env.cores[c];
      fill_host_vas[c].delete();
      fill_guest_pages[c].delete();
      for (int i = 0; i < ReleaseCfg.ShadowEntries; i++) begin
        if (i % 4 != 1) begin
          fill_host_vas[c].push_back(new_page(c));
          loads.push_back(cm.alloc_mem(fill_host_vas[c][$] + 64'h40, AccLoad));
        end else begin
          fill_guest_pages[c].push_back(fresh_guest_page(c));
          loads.push_back(cm.alloc_guest(guest_page_va(c, fill_guest_pages[c][$]) + 64'h40,
                                         AccLoad));
        end
      end
    end
    foreach (loads[i]) wait_done(loads[i]);
`ifdef GDT_TB_STATE
    for (int c = 0; c < Cores; c++)
      for (int extra = 0; extra < 8; extra++) begin
        tb_instr in;
        u_state.snapshot(0);
        if (shadow_count(c) == ReleaseCfg.ShadowEntries) break;
        in = env.cores[c].alloc_mem(new_page(c) + 64'h40, AccLoad);
        wait_done(in);
      end
`endif
  endtask

  // Every fence form alone, fenced from each core in turn, with all eight
  // walk contexts busy and all four shadow buffers full, both confirmed
  // through the state probe. Before each fence the page in its scope is
  // remapped, and afterwards it is accessed again, so the reference model
  // sees whether the fence removed the old translation.
  task automatic test_shootdown_full(int first, int last);
    tb_instr holds [Cores];
    build_tables(24, 0);
    fence_spaces(0, 0);
    reset_cluster();
    fork
      fence_monitor();
    join_none
    for (int round = first; round <= last; round++) begin
      fence_form_t form   = FenceFormList[round % FenceForms];
      int          fencer = round % Cores;
      int          other  = (fencer + 1) % Cores;
      tb_core      cf     = env.cores[fencer];
      vaddr_t      host_va;
      int          guest_page;
      tb_instr     fence;
      tb_instr     after [$];
      int          walkers [$];

      axi_latency(8, 12);
      for (int c = 0; c < Cores; c++) begin
        holds[c] = env.cores[c].alloc_nop();
        holds[c].hold = 1;
      end
      fill_shadows();

      // eight walks held in memory for longer than the widest bound, from
      // every core but the fencer
      axi_latency(400, 400);
      for (int c = 0; c < Cores; c++) if (c != fencer) walkers.push_back(c);
      for (int i = 0; i < 9; i++) begin
        int core = walkers[i % walkers.size()];
        if (i == 4) void'(env.cores[core].alloc_guest(
                            guest_page_va(core, fresh_guest_page(core)) + 64'h80, AccLoad));
        else void'(env.cores[core].alloc_mem(new_page(core) + 64'h80, AccLoad));
      end
      begin
        longint start = cycle;
        while (env.axi.outstanding() < WalkContexts) begin
          if (cycle - start > 300)
            $fatal(1, "round %0d: only %0d walk reads in flight", round, env.axi.outstanding());
          tick();
        end
      end
      tick(3);
`ifdef GDT_TB_STATE
      u_state.snapshot(0);
      require(contexts_busy() == WalkContexts,
              $sformatf("round %0d: %0d walk contexts busy before the fence", round, contexts_busy()));
      for (int c = 0; c < Cores; c++)
        require(shadow_count(c) == ReleaseCfg.ShadowEntries,
                $sformatf("round %0d: core %0d shadow buffer holds %0d entries before the fence",
                          round, c, shadow_count(c)));
`else
      fail("the full-load shootdown test needs the state probe");
`endif

      // a page that the buffers hold changes, then the fence starts
      host_va    = fill_host_vas[other][round % fill_host_vas[other].size()];
      guest_page = fill_guest_pages[fencer][round % fill_guest_pages[fencer].size()];
      case (form.access)
        AccSfenceVma, AccSinvalVma: begin
          change_pte(other, host_va, 0, random_pa(0), PteLeafRw | PteU);
          make_fence(cf, holds[fencer], form, host_va, env.asids[other]);
        end
        AccHfenceVvma, AccHinvalVvma: begin
          remap_guest_vs(fencer, guest_page);
          make_fence(cf, holds[fencer], form, guest_page_va(fencer, guest_page),
                     guest_spaces[guest_of_core[fencer]].asid);
        end
        AccHfenceGvma, AccHinvalGvma: begin
          remap_guest_g(fencer, guest_page);
          make_fence(cf, holds[fencer], form, vaddr_t'(guest_page_gpa(fencer, guest_page)) >> 2,
                     16'(guest_spaces[guest_of_core[fencer]].vmid));
        end
        default: make_fence(cf, holds[fencer], form, 64'h0, 16'h0);
      endcase
      fence = holds[fencer];
      wait_done(fence, 2000);
      if (form.access inside {AccSinvalVma, AccHinvalVvma, AccHinvalGvma}) begin
        // A SINVAL form is answered from the queue, so the SFENCE.INVAL.IR
        // behind it shows when it has been applied. The order fence waits
        // for the group of the SINVAL form.
        tb_instr order = cf.alloc_fence(1, 0, 1, 0, AccSfenceInvalIr);
        longint  start = fence.head_cycle > fence.accept_cycle ? fence.head_cycle : fence.accept_cycle;
        wait_done(order, 2000);
        $display("round %0d: %s from core %0d with %0d reads in flight: answered after %0d cycles, SFENCE.INVAL.IR answered %0d cycles after its start and %0d after the SINVAL form's",
                 round, fence_kind(fence), fencer, env.axi.outstanding(), fence_latency(fence),
                 fence_latency(order), order.answer_cycle - start);
        require(fence_latency(order) <= env.fence_bound_group,
                $sformatf("SFENCE.INVAL.IR behind %s acknowledged after %0d cycles, bound %0d",
                          fence_kind(fence), fence_latency(order), env.fence_bound_group));
      end else begin
        int latency = fence_latency(fence);
        int bound   = full_load_bound(form);
        $display("round %0d: %s from core %0d with %0d reads in flight: %0d cycles (bound %0d)",
                 round, fence_kind(fence), fencer, env.axi.outstanding(), latency, bound);
        require(latency <= bound, $sformatf("%s acknowledged after %0d cycles, bound %0d",
                                            fence_kind(fence), latency, bound));
      end

      // release everything, then touch the remapped pages again
      axi_latency(8, 12);
      drain(20000, 20);
      after.push_back(env.cores[other].alloc_mem(host_va + 64'h18, AccLoad));
      after.push_back(cf.alloc_guest(guest_page_va(fencer, guest_page) + 64'h18, AccLoad));
      foreach (after[i]) wait_done(after[i]);
      drain(20000, 5);
    end
    drain();
    print_fence_kinds($sformatf("full load, forms %0d to %0d", first, last));
  endtask

  // ---------------------------------------------------------------------------
  // Random fences of every form
  // ---------------------------------------------------------------------------
  // SFENCE.W.INVAL, one to three SINVAL.VMA or HINVAL of the core's own
  // spaces, then SFENCE.INVAL.IR
  function automatic void svinval_sequence(tb_core cm);
    void'(cm.alloc_fence(1, 0, 1, 0, AccSfenceWInval));
    repeat ($urandom_range(3, 1)) begin
      bit rs1_zero = $urandom_range(3) == 0;
      bit rs2_zero = $urandom_range(1);
      case ($urandom_range(2))
        0: void'(cm.alloc_fence(rs1_zero, env.random_page_va(cm.id), rs2_zero,
                                env.asid_of(cm.id), AccSinvalVma));
        1: void'(cm.alloc_fence(rs1_zero, cm.guest_pages.size() > 0 ?
                                cm.guest_pages[$urandom_range(cm.guest_pages.size() - 1)].va : 64'h0,
                                rs2_zero, cm.csr.vsatp_asid, AccHinvalVvma));
        default: begin
          paddr_t gpa = env.guest_gpas[cm.id].size() > 0 ?
                        env.guest_gpas[cm.id][$urandom_range(env.guest_gpas[cm.id].size() - 1)] : '0;
          void'(cm.alloc_fence(rs1_zero, vaddr_t'(gpa) >> 2, rs2_zero, 16'(cm.csr.hgatp_vmid),
                               AccHinvalGvma));
        end
      endcase
    end
    void'(cm.alloc_fence(1, 0, 1, 0, AccSfenceInvalIr));
  endfunction

  function automatic void remap_host_page();
    int     c    = $urandom_range(Cores - 1);
    page_t  page = env.cores[c].pages[$urandom_range(23)];
    if (page.level == 0) change_pte(c, page.va, 0, random_pa(0), env.random_flags(10));
  endfunction

  // Single-stage and guest traffic on every core with every fence form,
  // remapping at both stages, wrong paths, traps and AXI backpressure. The
  // cores move to the next guest space after every phase.
  task automatic test_fence_random(int phases, int phase_cycles);
    string kinds [8] = '{"SFENCE.VMA", "SINVAL.VMA", "HFENCE.VVMA", "HFENCE.GVMA", "HINVAL.VVMA",
                         "HINVAL.GVMA", "SFENCE.W.INVAL", "SFENCE.INVAL.IR"};
    build_tables(40, 10);
    fence_spaces(0, 1);
    reset_cluster();
    axi_latency(10, 80, 70, 20);
    fork
      fence_monitor();
    join_none
    for (int phase = 0; phase < phases; phase++) begin
      nested_assign(phase);
      for (int c = 0; c < Cores; c++) begin
        tb_core cm = env.cores[c];
        cm.random_on       = 1;
        cm.guest_pct       = 45;
        cm.hyper_pct       = 10;
        cm.fence_pct       = 6;
        cm.guest_fence_pct = 50;
        // a request presented behind a SINVAL form may be taken before its answer,
        // which the core model would count as accepted behind a pending fence
        cm.probe_fence_pct = 0;
        cm.interrupt_pct   = 1;
        cm.branch_pct      = 6;
        cm.trap_pct        = 5;
        cm.page_window     = 24;
      end
      for (int t = 0; t < phase_cycles; t += 50) begin
        tick(50);
        if ($urandom_range(2) == 0) remap_host_page();
        if ($urandom_range(2) == 0) nested_remap();
        if ($urandom_range(3) == 0) svinval_sequence(env.cores[$urandom_range(Cores - 1)]);
      end
      drain(40000, 50);
    end
    // a form the random draw missed is issued once, so every form is reached
    for (int c = 0; c < Cores; c++) env.cores[c].random_on = 0;
    drain(40000, 50);
    foreach (kinds[k]) begin
      access_e forms [8] = '{AccSfenceVma, AccSinvalVma, AccHfenceVvma, AccHfenceGvma,
                             AccHinvalVvma, AccHinvalGvma, AccSfenceWInval, AccSfenceInvalIr};
      tb_instr fence;
      if (fence_kind_count(kinds[k]) > 0) continue;
      fence = env.cores[k % Cores].alloc_fence(1, 0, 1, 0, forms[k]);
      wait_done(fence);
      drain(20000, 20);
    end
    print_fence_kinds("random");
    foreach (kinds[k])
      require(fence_kind_count(kinds[k]) > 0, $sformatf("no %s was acknowledged", kinds[k]));
    require(env.answers_checked > 400, "too few answers");
  endtask

  // ---------------------------------------------------------------------------
  // Corner cases of the guest fences
  // ---------------------------------------------------------------------------
  // Another core's fence: form 0 HFENCE.GVMA by GPA, 1 HFENCE.GVMA by VMID,
  // 2 HFENCE.VVMA by address, 3 HFENCE.VVMA of the whole VMID, 4 HINVAL.VVMA
  // and 5 HINVAL.GVMA between SFENCE.W.INVAL and SFENCE.INVAL.IR. Forms 0, 1
  // and 5 follow a G-stage remap, the others a VS-stage one.
  function automatic tb_instr guest_fence(tb_core cm, int form, int core, int page);
    vaddr_t    va   = guest_page_va(core, page);
    vaddr_t    gpa  = vaddr_t'(guest_page_gpa(core, page)) >> 2;
    bit [15:0] vmid = 16'(guest_spaces[guest_of_core[core]].vmid);
    bit [15:0] asid = guest_spaces[guest_of_core[core]].asid;
    case (form)
      0: return cm.alloc_fence(0, gpa, 1, 0, AccHfenceGvma);
      1: return cm.alloc_fence(1, 0, 0, vmid, AccHfenceGvma);
      2: return cm.alloc_fence(0, va, 0, asid, AccHfenceVvma);
      3: return cm.alloc_fence(1, 0, 1, 0, AccHfenceVvma);
      4: begin
        void'(cm.alloc_fence(1, 0, 1, 0, AccSfenceWInval));
        void'(cm.alloc_fence(0, va, 1, 0, AccHinvalVvma));
        return cm.alloc_fence(1, 0, 1, 0, AccSfenceInvalIr);
      end
      default: begin
        void'(cm.alloc_fence(1, 0, 1, 0, AccSfenceWInval));
        void'(cm.alloc_fence(0, gpa, 0, vmid, AccHinvalGvma));
        return cm.alloc_fence(1, 0, 1, 0, AccSfenceInvalIr);
      end
    endcase
  endfunction

  function automatic void guest_remap(int form, int core, int page);
    if (form inside {0, 1, 5}) remap_guest_g(core, page);
    else remap_guest_vs(core, page);
  endfunction

  // A guest fence from core 1 lands around the last PTE read of a nested walk
  // of core 0 (the G-stage leaf of the final GPA) and its shadow insert.
  // Both cores run in one VMID, so HFENCE.VVMA of core 1 covers core 0.
  task automatic test_guest_fence_race();
    tb_core c0 = env.cores[0];
    tb_core c1 = env.cores[1];
    build_tables(8, 0);
    fence_spaces(1, 0);
    reset_cluster();
    axi_latency(20, 20);
    fork
      fence_monitor();
    join_none
    for (int round = 0; round < 30; round++) begin
      int      form   = round % 6;
      int      offset = (round * 7) % 30;
      int      page   = fresh_guest_page(0);
      vaddr_t  va     = guest_page_va(0, page);
      tb_guest_space sp = guest_spaces[0];
      paddr_t  leaf   = env.mem.g_pte_addr(sp.g_root, guest_page_gpa(0, page), 0);
      tb_instr load   = c0.alloc_guest(va, AccLoad);
      tb_instr fence;
      tb_instr after;
      load.hold = 1;
      wait_accepted(load);
      while (!(env.axi.last_ar.exists(leaf) && env.axi.last_ar[leaf] >= load.accept_cycle)) begin
        if (cycle - load.accept_cycle > 2000) $fatal(1, "round %0d: no read of the G-stage leaf", round);
        tick();
      end
      tick(offset);
      guest_remap(form, 0, page);
      fence = guest_fence(c1, form, 0, page);
      wait_done(fence);
      wait_done(load);
      load.hold = 0;
      after = c0.alloc_guest(va + 8, AccLoad);
      wait_done(after);
      tick(30);
      after = c0.alloc_guest(va + 16, AccLoad);
      wait_done(after);
      drain(20000, 5);
    end
    drain();
    print_fence_kinds("guest fence race");
  endtask

  // The owner of a guest shadow entry retires in every cycle around another
  // core's guest fence that cleans the entry
  task automatic test_guest_owner_retire();
    tb_core c0 = env.cores[0];
    tb_core c1 = env.cores[1];
    build_tables(8, 0);
    fence_spaces(1, 0);
    reset_cluster();
    axi_latency(20, 20);
    fork
      fence_monitor();
    join_none
    for (int round = 0; round < 30; round++) begin
      int      form  = round % 6;
      int      delay = (round * 7) % 30;
      int      page  = fresh_guest_page(0);
      vaddr_t  va    = guest_page_va(0, page);
      tb_instr owner = c0.alloc_guest(va, AccLoad);
      tb_instr fence;
      tb_instr after;
      owner.hold = 1;
      wait_done(owner);
      guest_remap(form, 0, page);
      fence = guest_fence(c1, form, 0, page);
      wait_accepted(fence);
      tick(delay);
      owner.hold = 0;
      wait_done(fence);
      tick(2);
      after = c0.alloc_guest(va + 8, AccLoad);
      wait_done(after);
      drain(20000, 10);
    end
    drain();
    print_fence_kinds("guest owner retire");
  endtask

  // ---------------------------------------------------------------------------
  // The fabric port against peer clusters
  // ---------------------------------------------------------------------------
  localparam logic [ApbAddrWidth-1:0] RegFabricStatus = 12'h018;
  localparam int unsigned FabricPeerIds [3] = '{1, 6, 12};
  localparam logic [31:0] ErrFabricMalformed = 32'h4;

  // The mask names every peer, which sends the reset notices, and broadcast
  // goes on once every peer has answered
  task automatic fabric_enable();
    logic [31:0] status;
    longint      start = cycle;
    apb_write(RegClusterMask, 32'(fabric.mask_for(ClusterId)));
    fabric.note_mask(ClusterId);
    do begin
      apb_read(RegFabricStatus, status);
      if (cycle - start > 400) begin
        fail($sformatf("FABRIC_STATUS reads %h, %0d cycles after the mask was written", status,
                       cycle - start));
        break;
      end
    end while (status[15:0] != fabric.mask_for(ClusterId));
    apb_write(RegCtrl, 32'h4, 4'h1);
    env.remote_order = 1;
  endtask

  task automatic fabric_setup(int fault_pct);
    foreach (FabricPeerIds[i]) fabric.add_peer(FabricPeerIds[i]);
    build_tables(40, fault_pct);
    reset_cluster();
    tick(3);
    fabric_enable();
  endtask

  // A remote fence that names a page or the ASID of one core, after the page
  // is remapped
  function automatic void peer_fence_random();
    int     core = $urandom_range(Cores - 1);
    int     peer = FabricPeerIds[$urandom_range(2)];
    page_t  page = env.cores[core].pages[$urandom_range(23)];
    scope_t scope = '0;
    if (page.level == 0) change_pte(core, page.va, 0, random_pa(0), env.random_flags(10));
    scope.vpn  = vpn_t'(page.va >> 12);
    scope.asid = env.asids[core];
    case ($urandom_range(5))
      0:       scope.kind = ScopeAll;
      1:       scope.kind = ScopeAsid;
      2, 3:    scope.kind = ScopeAddr;
      default: scope.kind = ScopeAddrAsid;
    endcase
    void'(fabric.peer_fence(peer, ClusterId, scope));
  endfunction

  // Every peer fence acknowledged, every broadcast acknowledged, links empty
  task automatic fabric_settle();
    logic [31:0] status;
    longint      start = cycle;
    while (fabric.peer_outstanding() > 0 || fabric.owed_outstanding() > 0 || fabric.in_flight() > 0) begin
      if (cycle - start > 3000) begin
        fail($sformatf("fabric does not settle: %0d peer fences, %0d acknowledgments owed, %0d flits in flight",
                       fabric.peer_outstanding(), fabric.owed_outstanding(), fabric.in_flight()));
        break;
      end
      tick();
    end
    tick(20);
    apb_read(RegFabricStatus, status);
    require(status[20:16] == 0, $sformatf("FABRIC_STATUS shows %0d broadcasts outstanding", status[20:16]));
    require(status[15:0] == fabric.mask_for(ClusterId),
            $sformatf("FABRIC_STATUS SYNCED is %h", status[15:0]));
  endtask

  function automatic void fabric_traffic_on(int fence_pct);
    for (int c = 0; c < Cores; c++) begin
      tb_core cm = env.cores[c];
      cm.random_on       = 1;
      cm.fence_pct       = fence_pct;
      // a request presented behind a SINVAL form may be taken before its answer,
      // which the core model would count as accepted behind a pending fence
      cm.probe_fence_pct = 0;
      cm.interrupt_pct   = 1;
      cm.branch_pct      = 6;
      cm.trap_pct        = 5;
      cm.page_window     = 24;
    end
  endfunction

  // Peers broadcast into the cluster while its cores fence and broadcast
  // out, with page remapping. With waiting peers, a peer acknowledges the
  // cluster only once the cluster has acknowledged the peer, which is the
  // case of two clusters broadcasting at once (DR-10) seen from one side.
  task automatic test_fabric_random(bit waiting, int late_pct);
    fabric.peer_waits   = waiting;
    fabric.late_ack_pct = late_pct;
    fabric_setup(10);
    axi_latency(10, 80, 70, 20);
    fork
      fence_monitor();
    join_none
    fabric_traffic_on(5);
    for (int t = 0; t < 6000; t += 50) begin
      tick(50);
      if ($urandom_range(2) == 0) remap_host_page();
      if ($urandom_range(1) == 0) peer_fence_random();
      if ($urandom_range(3) == 0) svinval_sequence(env.cores[$urandom_range(Cores - 1)]);
    end
    drain(40000, 50);
    fabric_settle();
    print_fence_kinds("fabric");
    require(fabric.peer_acked > 20, $sformatf("only %0d peer fences were acknowledged", fabric.peer_acked));
    require(fabric.seen.size() > 20, $sformatf("only %0d broadcasts reached the peers", fabric.seen.size()));
  endtask

  // SFENCE.W.INVAL and SFENCE.INVAL.IR are answered only after every
  // earlier fence of their core has been acknowledged by every peer. The
  // peers answer slowly, and one core fences at a time, so every request the
  // cluster sent must have its acknowledgment back by then.
  task automatic test_fabric_order();
    fabric.ack_min = 100;
    fabric.ack_max = 300;
    fabric_setup(0);
    axi_latency(20, 40);
    fork
      fence_monitor();
    join_none
    for (int round = 0; round < 12; round++) begin
      tb_core      cm = env.cores[round % Cores];
      vaddr_t      va = new_page(cm.id);
      tb_instr     in = cm.alloc_mem(va, AccLoad);
      tb_instr     order;
      int unsigned sent;
      wait_done(in);
      drain(20000, 5);
      sent = fabric.requests_out[ClusterId];
      change_pte(cm.id, va, 0, random_pa(0), PteLeafRw | PteU);
      case (round % 4)
        0: void'(cm.alloc_fence(0, va, 1, 0));
        1: void'(cm.alloc_fence(1, 0, 0, env.asids[cm.id]));
        2: void'(cm.alloc_fence(0, va, 0, env.asids[cm.id], AccSinvalVma));
        default: void'(cm.alloc_fence(1, 0, 1, 0, AccHfenceGvma));
      endcase
      order = cm.alloc_fence(1, 0, 1, 0, round % 2 ? AccSfenceWInval : AccSfenceInvalIr);
      wait_done(order, 3000);
      require(fabric.requests_out[ClusterId] - sent == $size(FabricPeerIds),
              $sformatf("round %0d: %0d requests went out for one fence and %0d peers", round,
                        fabric.requests_out[ClusterId] - sent, $size(FabricPeerIds)));
      require(fabric.acks_in[ClusterId] == fabric.requests_out[ClusterId],
              $sformatf("round %0d: %s answered with %0d of %0d acknowledgments back", round,
                        fence_name(order.req.access), fabric.acks_in[ClusterId],
                        fabric.requests_out[ClusterId]));
      in = cm.alloc_mem(va + 8, AccLoad);
      wait_done(in);
      drain(20000, 5);
    end
    fabric_settle();
    print_fence_kinds("fabric order");
  endtask

  // Malformed flits are dropped and set ERR_STATUS.FABRIC_MALFORMED, which
  // stays set until written with one, and the port works on. Kinds 9 and 10
  // sit between the header and the address flit of a good request, which
  // must still be applied and acknowledged.
  task automatic test_fabric_malformed(int first, int last);
    logic [31:0] status;
    fabric_setup(0);
    axi_latency(20, 40);
    for (int round = first; round <= last; round++) begin
      int      peer  = FabricPeerIds[round % 3];
      tb_core  cm    = env.cores[round % Cores];
      scope_t  scope = '0;
      tb_instr order;
      scope.kind = ScopeAddr;
      scope.vpn  = vpn_t'(cm.pages[round].va >> 12);
      apb_expect(RegErrStatus, 32'h0, "ERR_STATUS before a malformed flit");
      $display("%0d: malformed flit %0d from peer %0d", cycle, round, peer);
      fabric.peer_malformed(peer, ClusterId, round, scope);
      tick(60);
      apb_read(RegErrStatus, status);
      require(status == ErrFabricMalformed,
              $sformatf("malformed flit %0d: ERR_STATUS reads %h", round, status));
      tick(20);
      apb_expect(RegErrStatus, ErrFabricMalformed, "ERR_STATUS stays set");
      apb_write(RegErrStatus, ErrFabricMalformed, 4'h1);
      apb_expect(RegErrStatus, 32'h0, "ERR_STATUS after the clear");

      // the port still serves both directions
      peer_fence_random();
      void'(cm.alloc_fence(0, cm.pages[round].va, 1, 0));
      order = cm.alloc_fence(1, 0, 1, 0, AccSfenceInvalIr);
      wait_done(order, 3000);
      fabric_settle();
      drain(20000, 5);
    end
    require(fabric.malformed_sent == last - first + 1, "malformed flits were not all sent");
  endtask

  // Resets with fences outstanding both ways: a peer that stopped
  // acknowledging restarts and sends its notice, and the cluster itself is
  // reset in mid-traffic and notifies the peers again once the mask is set
  task automatic test_fabric_reset();
    fabric.late_ack_pct = 20;
    fabric_setup(10);
    axi_latency(10, 80, 70, 20);
    for (int round = 0; round < 6; round++) begin
      int peer = FabricPeerIds[round % 3];
      fabric_traffic_on(6);
      tick(300);
      if (round % 2 == 0) begin
        fabric.deaf[peer] = 1;
        svinval_sequence(env.cores[round % Cores]);
        tick(400);
        for (int i = 0; i < 8; i++) void'(fabric.peer_fence(peer, ClusterId, '0));
        tick($urandom_range(30, 2));
        $display("%0d: peer %0d restarts with %0d of its fences and %0d flits outstanding", cycle,
                 peer, fabric.peer_outstanding(peer), fabric.in_flight());
        fabric.deaf[peer] = 0;
        fabric.peer_reset(peer);
      end else begin
        for (int i = 0; i < 4; i++) peer_fence_random();
        tick($urandom_range(60, 5));
        $display("%0d: cluster reset with %0d peer fences, %0d requests and %0d flits outstanding",
                 cycle, fabric.peer_outstanding(), env.outstanding(), fabric.in_flight());
        reset_cluster($urandom_range(6, 1));
        tick(3);
        fabric_enable();
      end
      tick(600);
      drain(40000, 50);
      fabric_settle();
    end
    require(fabric.discarded > 0 || fabric.peer_acked > 0, "the resets changed nothing");
  endtask

  // ---------------------------------------------------------------------------
  // 512 GiB leaf
  // ---------------------------------------------------------------------------
  // Core 0 translates one 1 GiB part of a 512 GiB page twice, the leaf moves,
  // and an address fence names another 1 GiB part of the same page. The
  // fence orders the leaf for every address of the page, so only the new
  // translation is legal after the acknowledgment.
  task automatic test_fence_512g_leaf();
    vaddr_t base = 64'h0000_0380_0000_0000;
    tb_core c0   = env.cores[0];
    build_tables(16, 0);
    env.mem.map(env.roots[0], base, paddr_t'(56'h1) << 39, 3, PteLeafRw);
    reset_cluster();
    for (int round = 0; round < 6; round++) begin
      tb_core  cf       = env.cores[round % 2];
      bit      rs2_zero = round >= 4;
      vaddr_t  va       = base + 64'(1 + round % 3) * 64'h4000_0000 + 64'(round) * 64'h1000;
      vaddr_t  fence_va = base + 64'(5 + round) * 64'h4000_0000 + 64'h123;
      paddr_t  pa       = paddr_t'(round + 2) << 39;
      tb_instr in;
      tb_instr fence;
      in = c0.alloc_mem(va + 8, AccLoad);
      wait_done(in);
      tick(20);
      in = c0.alloc_mem(va + 16, AccLoad);
      wait_done(in);
      change_pte(0, base, 3, pa, PteLeafRw);
      fence = cf.alloc_fence(0, fence_va, rs2_zero, env.asids[0]);
      wait_done(fence);
      tick(2);
      in = c0.alloc_mem(va + 24, AccLoad);
      wait_done(in);
      require(in.rsp.cause == CauseNone && in.rsp.pa == (pa | paddr_t'(va[38:0] + 24)),
              $sformatf("round %0d: stale 512 GiB translation after a fence at %h", round,
                        fence_va));
      drain(20000, 20);
    end
  endtask

  // ---------------------------------------------------------------------------
  task automatic run_fence_test(string name, output bit found);
    found = 1;
    case (name)
      "shootdown_full_1":    test_shootdown_full(0, 5);
      "shootdown_full_2":    test_shootdown_full(6, 11);
      "shootdown_full_3":    test_shootdown_full(12, FenceForms - 1);
      "fence_random":        test_fence_random(6, 1200);
      "guest_fence_race":    test_guest_fence_race();
      "guest_owner_retire":  test_guest_owner_retire();
      "fabric_random":       test_fabric_random(0, 10);
      "fabric_waiting":      test_fabric_random(1, 0);
      "fabric_order":        test_fabric_order();
      "fabric_malformed":    test_fabric_malformed(0, 8);
      "fabric_malformed_inside": test_fabric_malformed(9, fabric.MalformedKinds - 1);
      "fabric_reset":        test_fabric_reset();
      "fence_512g_leaf":     test_fence_512g_leaf();
      default:               found = 0;
    endcase
  endtask
