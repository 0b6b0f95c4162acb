// Environment shared by the core models

class tb_env;
  tb_memory      mem;
  tb_axi_memory  axi;
  tb_core        cores [NumCores];
  tb_histogram   hist;
  tb_histogram   guest_hist;
  fence_record_t fences [$];
  longint        reset_cycle;
  int unsigned   reset_version;
  paddr_t        roots [NumCores];
  bit [15:0]     asids [NumCores];
  page_t         shared_pages [$];
  paddr_t        guest_gpas [NumCores][$];  // GPAs of guest pages, for HFENCE.GVMA
  fence_record_t svinval_waiting [NumCores][$];  // SINVAL forms answered from the queue
  tb_instr       svinval_instr [NumCores][$];
  int            svinval_ahead [NumCores];  // SINVAL forms the last fence of the core waited for
  bit            remote_order;  // broadcast is on, so the order fences wait for other clusters
  int            l2_violations;
  int            l2_k_limit = -1;  // largest k an L2 answer may show, -1 for none
  int            l2_k_max = -1;
  int            answers_checked;
  int            walk_or_l2;  // walk answers whose latency would also fit an L2 hit
  int            merged_late;  // walk answers that joined a miss entry after its last read
  tb_instr       recent_walks [NumCores][$];
  bit            trace;

  // what the answers reached, by (VS size, G size) and by cause
  int unsigned   combo_seen [string];
  int unsigned   cause_seen [cause_e];
  int unsigned   implicit_seen;

  function new(virtual gdt_tb_axi_if axi_vif);
    mem  = new();
    axi  = new(axi_vif, mem);
    axi.env = this;
    hist = new();
    guest_hist = new();
    trace = $test$plusargs("TRACE");
  endfunction

  function bit [15:0] asid_of(int core);
    return asids[core];
  endfunction

  function vaddr_t random_page_va(int core);
    if (cores[core].pages.size() == 0) return 64'h1000;
    return cores[core].pages[$urandom_range(cores[core].pages.size() - 1)].va;
  endfunction

  function void note_reset();
    reset_cycle   = cycle;
    reset_version = mem.version;
    fences.delete();
    foreach (svinval_waiting[c]) svinval_waiting[c].delete();
    foreach (recent_walks[c]) recent_walks[c].delete();
    foreach (svinval_instr[c]) svinval_instr[c].delete();
  endfunction

  function void fence_acked(tb_core core, tb_instr in);
    fence_record_t f;
    f.accept_version = in.accept_version;
    f.ack_cycle      = cycle;
    f.access         = in.req.access;
    f.virt           = in.req.virt;
    f.rs1_zero       = in.req.rs1_zero;
    f.rs2_zero       = in.req.rs2_zero;
    f.va             = in.req.va;
    f.asid           = in.req.operand;
    f.vmid           = in.csr.hgatp_vmid;
    // A SINVAL form is answered when it is queued, and takes effect only if
    // it retires. We count it from the answer of the core's next fence of
    // another form, which waits for it.
    if (in.req.access inside {AccSinvalVma, AccHinvalVvma, AccHinvalGvma}) begin
      svinval_waiting[core.id].push_back(f);
      svinval_instr[core.id].push_back(in);
      return;
    end
    svinval_ahead[core.id] = svinval_waiting[core.id].size();
    while (svinval_waiting[core.id].size() > 0) begin
      fence_record_t ordered = svinval_waiting[core.id].pop_front();
      tb_instr       queued  = svinval_instr[core.id].pop_front();
      ordered.ack_cycle = cycle;
      if (!queued.squashed) fences.push_back(ordered);
    end
    if (in.req.access inside {AccSfenceWInval, AccSfenceInvalIr}) return;
    fences.push_back(f);
  endfunction

  // Oldest page-level_table version a translation may come from
  function int unsigned floor_version(tb_instr in, ref_result_t res);
    int unsigned floor = reset_version;
    foreach (fences[i]) begin
      if (fences[i].ack_cycle < in.accept_cycle &&
          fence_covers(fences[i], in.req, in.csr, res) &&
          fences[i].accept_version > floor)
        floor = fences[i].accept_version;
    end
    return floor;
  endfunction

  // Fence bounds, from the cycle the fence is accepted at the retire pointer
  int fence_bound_addr = 24;
  int fence_bound_wide = 300;
  int fence_bound_group = 48;

  function bit fence_in_flight(tb_core self);
    foreach (cores[c])
      foreach (cores[c].rob_q[i])
        if (cores[c] != self && cores[c].rob_q[i].kind == KindFence &&
            cores[c].rob_q[i].accepted && !cores[c].rob_q[i].answered &&
            cores[c].rob_q[i].head_cycle >= 0)
          return 1;
    return 0;
  endfunction

  function void check_fence_bound(tb_core core, tb_instr in, longint latency);
    int bound;
    if (in.req.access inside {AccSfenceWInval, AccSfenceInvalIr}) bound = fence_bound_addr;
    else if (in.req.access inside {AccHfenceGvma, AccHinvalGvma}) bound = fence_bound_wide;
    else if (!in.req.rs1_zero) bound = fence_bound_addr;
    else bound = fence_bound_wide;
    // With broadcast on, a fence can wait for free broadcast entries and the
    // order fences for other clusters, so no bound of this cluster applies
    if (remote_order) return;
    // queued SINVAL forms go first, one group each
    if (in.overlapped && bound < fence_bound_group) bound = fence_bound_group;
    if (!(in.req.access inside {AccSinvalVma, AccHinvalVvma, AccHinvalGvma}))
      bound += fence_bound_group * svinval_ahead[core.id];
    if (latency > bound)
      fail($sformatf("core %0d: fence ROB %0d (rs1 %s, rs2 %s) acknowledged %0d cycles after it started, bound %0d",
                     core.id, in.rob, in.req.rs1_zero ? "x0" : "va", in.req.rs2_zero ? "x0" : "asid",
                     latency, bound));
  endfunction

  // HFENCE.VVMA or HFENCE.GVMA (or the HINVAL forms) in a random scope of
  // the core's own guest
  function void random_guest_fence(tb_core core);
    bit rs1_zero = $urandom_range(1);
    bit rs2_zero = $urandom_range(3) == 0;
    if ($urandom_range(1)) begin
      vaddr_t va = core.guest_pages.size() > 0 ?
                   core.guest_pages[$urandom_range(core.guest_pages.size() - 1)].va : 64'h0;
      void'(core.alloc_fence(rs1_zero, va, rs2_zero, core.csr.vsatp_asid,
                             $urandom_range(3) == 0 ? AccHinvalVvma : AccHfenceVvma));
    end else begin
      paddr_t gpa = guest_gpas[core.id].size() > 0 ?
                    guest_gpas[core.id][$urandom_range(guest_gpas[core.id].size() - 1)] : '0;
      void'(core.alloc_fence(rs1_zero, vaddr_t'(gpa) >> 2, rs2_zero, 16'(core.csr.hgatp_vmid),
                             $urandom_range(3) == 0 ? AccHinvalGvma : AccHfenceGvma));
    end
  endfunction

  // A fence of any core was pending at some time since the given cycle
  function bit fence_active_since(longint since);
    foreach (cores[c])
      foreach (cores[c].rob_q[i])
        if (cores[c].rob_q[i].kind == KindFence && cores[c].rob_q[i].accepted) return 1;
    foreach (fences[i]) if (fences[i].ack_cycle >= since) return 1;
    return 0;
  endfunction

  // Answers that need no lookup come on the hit lane
  function bit port_decided(tb_instr in);
    ref_result_t res = ref_translate(mem, in.req, in.csr, mem.version);
    return res.at_port;
  endfunction

  // One model outcome against the answer, field by field
  static function bit outcome_matches(ref_result_t res, core_rsp_t rsp);
    if (res.cause != rsp.cause) return 0;
    if (res.cause == CauseNone) return res.pa == rsp.pa;
    if (res.cause inside {CauseFetchGuestPage, CauseLoadGuestPage, CauseStoreGuestPage})
      return rsp.gpa == res.gpa && rsp.implicit == res.implicit;
    return 1;
  endfunction

  static function string outcome_name(ref_result_t res);
    if (res.cause == CauseNone) return $sformatf("pa %h", res.pa);
    if (res.cause inside {CauseFetchGuestPage, CauseLoadGuestPage, CauseStoreGuestPage})
      return $sformatf("%s gpa %h implicit %0d", res.cause.name(), res.gpa, res.implicit);
    return res.cause.name();
  endfunction

  function void note_coverage(tb_instr in, ref_result_t res);
    cause_seen[in.rsp.cause] = cause_seen.exists(in.rsp.cause) ? cause_seen[in.rsp.cause] + 1 : 1;
    if (in.rsp.implicit) implicit_seen++;
    if (res.virt && res.cause == CauseNone) begin
      string key = {ref_size_name(res.vs_level, res.vs_level < 0), " x ",
                    ref_size_name(res.g_level, res.g_level < 0)};
      combo_seen[key] = combo_seen.exists(key) ? combo_seen[key] + 1 : 1;
    end
  endfunction

  function void print_coverage();
    string line = "";
    foreach (combo_seen[key]) line = {line, $sformatf(" [%s]:%0d", key, combo_seen[key])};
    $display("  guest translations by VS x G page size:%s", line);
    line = "";
    foreach (cause_seen[c]) line = {line, $sformatf(" %0d:%0d", c, cause_seen[c])};
    $display("  answers by cause:%s; implicit guest-page faults %0d", line, implicit_seen);
  endfunction

  // A read marked non-speculative needs an outstanding requester on its
  // path that is at its ROB head or has its speculative flag clear. Only
  // checked while the tables are as they were at reset.
  function void check_aruser(paddr_t addr);
    if (mem.version != reset_version) return;
    foreach (cores[c]) begin
      tb_instr candidates [$];
      foreach (cores[c].rob_q[i]) candidates.push_back(cores[c].rob_q[i]);
      // a walk abandoned by a squash a few cycles ago may still issue
      foreach (cores[c].squashed[rob])
        if (cores[c].squashed_at[rob] + 8 >= cycle) candidates.push_back(cores[c].squashed[rob]);
      foreach (candidates[i]) begin
        tb_instr     in = candidates[i];
        ref_result_t res;
        if (in.kind != KindMem || !in.accepted || in.answered) continue;
        if (in.req.spec && in.rob != cores[c].retire_ptr && !in.squashed) continue;
        res = ref_translate(mem, in.req, in.csr, mem.version);
        for (int a = 0; a < res.naddr; a++) if (res.addrs[a] == addr) return;
      end
    end
    fail($sformatf("AXI read of %h marked non-speculative, but no requester on that path is at its ROB head or non-speculative",
                   addr));
  endfunction

  // A refill answer is a walk answer only when a read of its own walk
  // returned after the request was accepted: the last PTE of the path, or
  // any PTE of it when a squash may have abandoned the walk and the lookup
  // was repeated. A walk that a fence restarts reads its last PTE again.
  // Every other refill answer came from a slice.
  function bit walk_explains(tb_instr in, ref_result_t res, bit disturbed);
    int     reads = res.naddr < RefMaxReads ? res.naddr : RefMaxReads;
    paddr_t last;
    if (reads == 0) return 0;
    last = res.addrs[reads - 1];
    if (axi.last_r.exists(last) && axi.last_r[last] >= in.accept_cycle) return 1;
    if (disturbed)
      for (int a = 0; a < reads; a++) if (axi.walked(res.addrs[a], in.accept_cycle)) return 1;
    return 0;
  endfunction

  // The miss handler merges a request into a miss entry of its core that
  // has gone to walk with the same key, so the walk's last read may have
  // returned before the request was accepted. The entry went to walk once
  // its own slice lookup missed, five cycles after its acceptance at the
  // earliest, and it is still waiting when its first request has no answer
  // two cycles after ours.
  static function bit same_walk_key(tb_instr a, tb_instr b);
    return a.req.va[63:12] == b.req.va[63:12] && a.req.virt == b.req.virt &&
           ref_is_write(a.req.access) == ref_is_write(b.req.access) &&
           a.csr.satp_mode == b.csr.satp_mode && a.csr.satp_asid == b.csr.satp_asid &&
           a.csr.satp_ppn == b.csr.satp_ppn && a.csr.vsatp_mode == b.csr.vsatp_mode &&
           a.csr.vsatp_asid == b.csr.vsatp_asid && a.csr.vsatp_ppn == b.csr.vsatp_ppn &&
           a.csr.hgatp_mode == b.csr.hgatp_mode && a.csr.hgatp_vmid == b.csr.hgatp_vmid &&
           a.csr.hgatp_ppn == b.csr.hgatp_ppn;
  endfunction

  function bit merge_explains(tb_core core, tb_instr in);
    tb_instr earlier [$];
    foreach (core.rob_q[i]) earlier.push_back(core.rob_q[i]);
    foreach (recent_walks[core.id][i]) earlier.push_back(recent_walks[core.id][i]);
    foreach (earlier[i]) begin
      tb_instr first = earlier[i];
      if (first == in || first.kind != KindMem || !first.accepted) continue;
      if (first.accept_cycle + 5 > in.accept_cycle || !same_walk_key(first, in)) continue;
      if (!first.answered) return 1;
      if (first.path == PathWalk && first.answer_cycle >= in.accept_cycle + 2) return 1;
    end
    return 0;
  endfunction

  function void note_walk(tb_core core, tb_instr in);
    while (recent_walks[core.id].size() > 0 && recent_walks[core.id][0].answer_cycle + 64 < cycle)
      void'(recent_walks[core.id].pop_front());
    recent_walks[core.id].push_back(in);
  endfunction

  // Check an answer against every legal outcome, and return its path
  function path_e check_answer(tb_core core, tb_instr in, path_e lane);
    ref_result_t res;
    ref_result_t matched;
    bit          legal = 0;
    bit          walked = 0;
    string       expected = "";
    int          latency = cycle - in.accept_cycle;
    bit          disturbed;
    answers_checked++;
    disturbed = core.last_squash >= in.accept_cycle - WalkSlack;

    // Results only change where a PTE on the walk path was written, so we
    // walk at reset, now, at every fence and at every such write.
    begin
      int unsigned candidates [$];
      bit          queued [int unsigned];
      bit          seen_addr [paddr_t];
      int          next = 0;
      candidates.push_back(mem.version);
      queued[mem.version] = 1;
      if (!queued.exists(reset_version)) begin
        candidates.push_back(reset_version);
        queued[reset_version] = 1;
      end
      foreach (fences[i]) begin
        int unsigned fv = fences[i].accept_version;
        if (fv > reset_version && !queued.exists(fv)) begin
          candidates.push_back(fv);
          queued[fv] = 1;
        end
      end
      while (next < candidates.size()) begin
        int unsigned v = candidates[next++];
        res = ref_translate(mem, in.req, in.csr, v);
        for (int a = 0; a < res.naddr && a < RefMaxReads; a++) begin
          paddr_t addr = res.addrs[a];
          if (seen_addr.exists(addr) || !mem.history.exists(addr)) continue;
          seen_addr[addr] = 1;
          for (int h = 0; h < mem.history[addr].size(); h++) begin
            int unsigned hv = mem.history[addr][h].version;
            if (hv > reset_version && !queued.exists(hv)) begin
              candidates.push_back(hv);
              queued[hv] = 1;
            end
          end
        end
        if (v < floor_version(in, res)) continue;
        if (outcome_matches(res, in.rsp)) begin
          if (!legal) matched = res;
          legal = 1;
          if (walk_explains(in, res, disturbed)) walked = 1;
        end
        if (expected.len() < 240) expected = {expected, $sformatf(" [v%0d %s]", v, outcome_name(res))};
      end
    end
    if (!legal)
      fail($sformatf("core %0d: ROB %0d %s %s va %h priv %s V %0d answered %s pa %h gpa %h implicit %0d after %0d cycles; legal:%s",
                     core.id, in.rob, in.label, in.req.access.name(), in.req.va,
                     in.req.priv.name(), in.req.virt, in.rsp.cause.name(), in.rsp.pa,
                     in.rsp.gpa, in.rsp.implicit, latency, expected));
    else note_coverage(in, matched);
    if (!(in.rsp.cause inside {CauseFetchGuestPage, CauseLoadGuestPage, CauseStoreGuestPage}) &&
        (in.rsp.gpa != '0 || in.rsp.implicit))
      fail($sformatf("core %0d: ROB %0d %s answered with gpa %h implicit %0d", core.id, in.rob,
                     in.rsp.cause.name(), in.rsp.gpa, in.rsp.implicit));

    if (lane == PathHit) begin
      if (in.rsp.cause inside {CauseFetchGuestPage, CauseLoadGuestPage, CauseStoreGuestPage} &&
          !port_decided(in))
        fail($sformatf("core %0d: ROB %0d %s va %h got a guest-page fault on the hit lane",
                       core.id, in.rob, in.req.access.name(), in.req.va));
      return PathHit;
    end
    if (port_decided(in))
      fail($sformatf("core %0d: ROB %0d %s va %h priv %s is decided at the port but came on the refill lane",
                     core.id, in.rob, in.req.access.name(), in.req.va, in.req.priv.name()));
    // A walk that faults before its first read leaves no read to find, and
    // nothing of it can be cached, so its answer is a walk answer too.
    if (!walked && merge_explains(core, in)) begin
      walked = 1;
      merged_late++;
    end
    if (walked || (legal && matched.naddr == 0 && in.rsp.cause != CauseNone)) begin
      if (latency >= 8 && latency % 2 == 0) walk_or_l2++;
      note_walk(core, in);
      return PathWalk;
    end
    if (latency < 8 || latency % 2 != 0) begin
      l2_violations++;
      fail($sformatf("core %0d: ROB %0d %s va %h answered from L2 after %0d cycles, not 8 + 2k",
                     core.id, in.rob, in.req.access.name(), in.req.va, latency));
    end
    if ((latency - 8) / 2 > l2_k_max) l2_k_max = (latency - 8) / 2;
    if (l2_k_limit >= 0 && (latency - 8) / 2 > l2_k_limit)
      fail($sformatf("core %0d: ROB %0d %s va %h answered from L2 after %0d cycles, k %0d over %0d",
                     core.id, in.rob, in.req.access.name(), in.req.va, latency,
                     (latency - 8) / 2, l2_k_limit));
    return PathL2;
  endfunction

  function void sample(bit rst_active);
    axi.sample(rst_active);
    foreach (cores[c]) cores[c].sample(rst_active);
  endfunction

  function void drive(bit rst_active);
    axi.drive();
    foreach (cores[c]) cores[c].drive(rst_active);
  endfunction

  function bit all_idle();
    foreach (cores[c]) if (!cores[c].idle()) return 0;
    return 1;
  endfunction

  function int outstanding();
    int n = 0;
    foreach (cores[c]) n += cores[c].outstanding();
    return n;
  endfunction

  // Drop the models' state at a cluster reset
  function void reset_models();
    foreach (cores[c]) cores[c].reset();
    axi.reset();
    note_reset();
  endfunction

  // -------------------------------------------------------------------------
  // Page tables
  // -------------------------------------------------------------------------
  function void build_core_tables(int core, int pages_4k, int pages_2m, int pages_1g,
                                  int fault_pct, vaddr_t base);
    paddr_t root = roots[core];
    tb_core cm   = cores[core];
    // 4 KiB pages in a 2 MiB-aligned window per group of 512
    for (int i = 0; i < pages_4k; i++) begin
      vaddr_t va    = base + vaddr_t'(i) * 64'h1000 * 3;
      paddr_t pa    = paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000});
      bit [7:0] fl  = random_flags(fault_pct);
      bit [9:0] hi  = ($urandom_range(99) < fault_pct / 4) ? 10'h200 : 10'h0;
      mem.map(root, va, pa, 0, fl, hi);
      cm.pages.push_back('{va, 0});
    end
    for (int i = 0; i < pages_2m; i++) begin
      vaddr_t va = base + 64'h0000_0040_0000_0000 + vaddr_t'(i) * 64'h0020_0000 * 5;
      paddr_t pa = paddr_t'({$urandom_range(32'h7fff, 32'h100), 21'h0});
      if ($urandom_range(99) < fault_pct / 2) pa[12] = 1'b1;  // misaligned superpage
      mem.map(root, va, pa, 1, random_flags(fault_pct));
      cm.pages.push_back('{va, 1});
    end
    for (int i = 0; i < pages_1g; i++) begin
      vaddr_t va = base + 64'h0000_0080_0000_0000 + vaddr_t'(i) * 64'h4000_0000 * 3;
      paddr_t pa = paddr_t'({$urandom_range(32'h3ff, 32'h10), 30'h0});
      mem.map(root, va, pa, 2, random_flags(fault_pct));
      cm.pages.push_back('{va, 2});
    end
    // a 512 GiB leaf, which translates as its 1 GiB part
    begin
      vaddr_t va = base + 64'h0000_0100_0000_0000;
      paddr_t pa = paddr_t'({17'($urandom_range(32'h1ffff, 1)), 39'h0});
      mem.map(root, va, pa, 3, PteLeafRwx | PteU);
      cm.pages.push_back('{va, 3});
    end
    // non-leaf PTEs with A, D or U set, which the walk must fault on
    for (int i = 0; i < 3; i++) begin
      vaddr_t va   = base + 64'h0000_00c0_0000_0000 + vaddr_t'(i) * 64'h0020_0000 * 7;
      paddr_t pa   = paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000});
      paddr_t slot;
      mem.map(root, va, pa, 0, PteLeafRwx);
      slot = mem.pte_addr(root, va, 1);
      mem.write(slot, mem.read_now(slot) | 64'(i == 0 ? PteA : (i == 1 ? PteD : PteU)));
      cm.pages.push_back('{va, 0});
    end
    // high half
    for (int i = 0; i < 4; i++) begin
      vaddr_t va = 64'hffff_ffff_c000_0000 + vaddr_t'(i) * 64'h2000;
      paddr_t pa = paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000});
      mem.map(root, va, pa, 0, PteLeafRwx | PteG);
      cm.pages.push_back('{va, 0});
    end
  endfunction

  function bit [7:0] random_flags(int fault_pct);
    bit [7:0] fl;
    fl = PteV | PteA | PteD;
    case ($urandom_range(5))
      0: fl |= PteR;
      1: fl |= PteR | PteW;
      2: fl |= PteX;
      3: fl |= PteR | PteX;
      default: fl |= PteR | PteW | PteX;
    endcase
    if ($urandom_range(99) < 30) fl |= PteU;
    if ($urandom_range(99) < 10) fl |= PteG;
    if ($urandom_range(99) < fault_pct) begin
      case ($urandom_range(4))
        0: fl &= ~PteV;
        1: fl &= ~PteA;
        2: fl &= ~PteD;
        3: fl = (fl & ~(PteR | PteX)) | PteW;
        default: fl &= ~PteD;
      endcase
    end
    return fl;
  endfunction

  function void setup_contexts();
    foreach (cores[c]) begin
      roots[c] = mem.alloc_table();
      asids[c] = 16'(c + 1);
      cores[c].csr            = '0;
      cores[c].csr.satp_mode  = SatpSv48;
      cores[c].csr.satp_asid  = asids[c];
      cores[c].csr.satp_ppn   = ppn_t'(roots[c] >> 12);
      cores[c].csr.mstatus_sum = $urandom_range(1);
      cores[c].csr.mstatus_mxr = $urandom_range(1);
    end
  endfunction

  function void print_report(string title);
    hist.print(title);
    if (guest_hist.counts.size() > 0) guest_hist.print({title, ", guest translations"});
    if (combo_seen.size() > 0 || cause_seen.size() > 0) print_coverage();
    foreach (cores[c])
      $display("  core %0d: accepted %0d answered %0d squashed %0d retired %0d fences %0d",
               c, cores[c].accepted_count, cores[c].answered_count, cores[c].squashed_count,
               cores[c].retired_count, cores[c].fences_done);
    $display("  AXI reads %0d (speculative %0d), most outstanding %0d; answers checked %0d",
             axi.reads, axi.reads_spec, axi.max_outstanding, answers_checked);
    $display("  walk answers at a latency of 8 + 2k: %0d; walk answers merged after the last read: %0d",
             walk_or_l2, merged_late);
  endfunction
endclass
