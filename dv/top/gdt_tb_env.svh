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
  tb_l2_bound    l2_bound;
  tb_fabric      fabric;
  int            fabric_port;

  // Slice answers into each core's miss handler, from the probe on the
  // crossbar's core side. A refill answer in the cycle after a slice hit for
  // its page is an L2 hit, whatever else read its PTEs.
  bit            probe_on;
  slice_rsp_t    slice_hits [NumCores][longint];
  int unsigned   probe_l2;          // refill answers the probe tied to a slice hit
  int unsigned   probe_l2_walked;   // of those, answers a walk read would also explain
  int unsigned   probe_hits;        // slice hits seen
  int unsigned   probe_unused;      // slice hits with no refill answer of theirs next cycle

  // Slice of every 4 KiB VPN a core has presented, every slice answer with
  // the VPN of its lookup, and the cycles in which a slice began a sweep
  vpn_t          lookup_vpn [NumCores][int];
  int            vpn_slice [NumCores][vpn_t];
  slice_answer_t slice_answers [NumCores][$];
  longint        sweep_starts [NumSlices][$];
  bit            sweep_busy_q [NumSlices];

  // CTRL.AD_HARDWARE as written, with the cycle of every change
  bit            ad_hardware;
  longint        ad_change_cycles [$];
  int unsigned   ad_answers;      // translations that needed an update in memory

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
    // A new object draws its seed from this thread, so the thread's state is
    // put back to keep the random stream of every test as it was
    begin
      process self  = process::self();
      string  state = self.get_randstate();
      l2_bound = new(this);
      self.set_randstate(state);
    end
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
    l2_bound.note_reset();
    reset_cycle   = cycle;
    reset_version = mem.version;
    if (ad_hardware) ad_change_cycles.push_back(cycle);
    ad_hardware   = 0;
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

  function void note_ad(bit on);
    if (on != ad_hardware) ad_change_cycles.push_back(cycle);
    ad_hardware = on;
  endfunction

  // A/D modes a request may follow: bit 0 off, bit 1 on. CTRL.AD_HARDWARE
  // is sampled when the miss entry is made, a few cycles after acceptance.
  function bit [1:0] ad_modes(tb_instr in);
    bit [1:0] modes = ad_hardware ? 2'b10 : 2'b01;
    longint   last  = in.answered ? in.answer_cycle : cycle;
    foreach (ad_change_cycles[i])
      if (ad_change_cycles[i] + 4 >= in.accept_cycle && ad_change_cycles[i] <= last) modes = 2'b11;
    return modes;
  endfunction

  // -------------------------------------------------------------------------
  // AtomicCompare checks
  // -------------------------------------------------------------------------
  // Requests that may own an AtomicCompare: those at the retire pointer, and
  // those squashed at the head after the AtomicCompare was handed over
  function void head_requesters(ref tb_instr found [$], ref int found_core [$]);
    foreach (cores[c]) begin
      tb_core cm = cores[c];
      if (cm.rob_q.size() > 0) begin
        tb_instr head = cm.rob_q[0];
        if (head.kind == KindMem && head.accepted && !head.answered && head.rob == cm.retire_ptr) begin
          found.push_back(head);
          found_core.push_back(c);
        end
      end
      foreach (cm.squashed[rob]) begin
        tb_instr in = cm.squashed[rob];
        if (in.kind == KindMem && in.accepted && !in.answered && in.head_cycle >= 0 &&
            in.head_cycle <= cm.squashed_at[rob] && cm.squashed_at[rob] + 200 >= cycle) begin
          found.push_back(in);
          found_core.push_back(c);
        end
      end
    end
  endfunction

  // Version at which a PTE last held a value, or the newest one when it
  // never did
  function int unsigned version_of(paddr_t addr, bit [63:0] value);
    if (!mem.history.exists(addr)) return mem.version;
    for (int i = mem.history[addr].size() - 1; i >= 0; i--)
      if (mem.history[addr][i].value == value) return mem.history[addr][i].version;
    return mem.version;
  endfunction

  function void check_atomic(ref tb_atomic_t entry);
    bit [63:0] set_bits = entry.swap ^ entry.compare;
    bit        sets_d   = entry.swap[7] && !entry.compare[7];
    longint    since    = reset_cycle;
    tb_instr   found [$];
    int        found_core [$];
    bit        owned = 0;
    string     tried = "";

    // only A, or A and D, on a valid leaf
    if (!entry.compare[0] || !(entry.compare[1] || entry.compare[3]))
      fail($sformatf("AtomicCompare at %h on a PTE %h that is not a valid leaf", entry.addr,
                     entry.compare));
    if (set_bits == 0 || (set_bits & ~64'h0c0) != 0 || !entry.swap[6])
      fail($sformatf("AtomicCompare at %h: compare %h swap %h does not set only A, or A and D",
                     entry.addr, entry.compare, entry.swap));

    // the compare value was read from memory since the oldest request in flight
    head_requesters(found, found_core);
    begin
      longint oldest = cycle;
      foreach (cores[c])
        foreach (cores[c].rob_q[i])
          if (cores[c].rob_q[i].accepted && cores[c].rob_q[i].accept_cycle < oldest)
            oldest = cores[c].rob_q[i].accept_cycle;
      foreach (found[i]) if (found[i].accept_cycle < oldest) oldest = found[i].accept_cycle;
      if (oldest > since) since = oldest;
    end
    if (!axi.returned(entry.addr, entry.compare, since))
      fail($sformatf("AtomicCompare at %h: compare value %h was not read from that address since cycle %0d",
                     entry.addr, entry.compare, since));

    // exact: a request at its retire pointer needs this update
    foreach (found[i]) begin
      int unsigned versions [2];
      if (!ad_modes(found[i])[1]) continue;
      versions[0] = version_of(entry.addr, entry.compare);
      versions[1] = mem.version;
      foreach (versions[v]) begin
        ref_result_t res = ref_translate(mem, found[i].req, found[i].csr, versions[v], 1);
        for (int u = 0; u < res.nupd && u < RefMaxUpdates; u++)
          if (res.upd_addrs[u] == entry.addr && (res.upd_d[u] || !sets_d)) owned = 1;
        if (owned) break;
        if (tried.len() < 200)
          tried = {tried, $sformatf(" [core %0d ROB %0d %s va %h: %0d updates]", found_core[i],
                                    found[i].rob, found[i].req.access.name(), found[i].req.va,
                                    res.nupd)};
      end
      if (owned) begin
        entry.core = found_core[i];
        entry.rob  = found[i].rob;
        break;
      end
    end
    if (!owned)
      fail($sformatf("AtomicCompare at %h (compare %h swap %h) is needed by no request at its retire pointer with A/D on:%s",
                     entry.addr, entry.compare, entry.swap, tried));
  endfunction

  // An AtomicCompare with an error response, made since the request was
  // accepted for a PTE that the request needed updated
  function bit atomic_error_explains(tb_instr in);
    foreach (axi.atomic_log[i]) begin
      tb_atomic_t  entry = axi.atomic_log[i];
      ref_result_t res;
      if (!entry.error || entry.cycle < in.accept_cycle) continue;
      res = ref_translate(mem, in.req, in.csr, version_of(entry.addr, entry.compare), 1);
      for (int u = 0; u < res.nupd && u < RefMaxUpdates; u++)
        if (res.upd_addrs[u] == entry.addr) return 1;
    end
    return 0;
  endfunction

  function void ad_report();
    $display("  AtomicCompare: sent %0d, written %0d, compare failed %0d, error %0d; translations that needed an update %0d; stray B %0d",
             axi.atomics, axi.atomic_ok, axi.atomic_fail, axi.atomic_errors, ad_answers,
             axi.spurious_b_sent);
    ad_wait_report();
  endfunction

  // Every AtomicCompare answered by the end, unless a reset took it
  function void ad_check_end();
    if (axi.aw_taken || axi.w_beats.size() > 0)
      fail($sformatf("an AtomicCompare at %h is still outstanding at the end", axi.aw_req.addr));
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

  // fences with the broadcast table short, so not bounded, and those of
  // them that took longer than the bound
  int unsigned fences_table_short [NumCores];
  int unsigned fences_table_short_late [NumCores];

  function bit fence_in_flight(tb_core self);
    foreach (cores[c])
      foreach (cores[c].rob_q[i])
        if (cores[c] != self && cores[c].rob_q[i].kind == KindFence &&
            cores[c].rob_q[i].accepted && !cores[c].rob_q[i].answered &&
            cores[c].rob_q[i].head_cycle >= 0)
          return 1;
    // a group carrying a remote request
    if (fabric != null && fabric.remote_in_flight(fabric_port)) return 1;
    return 0;
  endfunction

  function void check_fence_bound(tb_core core, tb_instr in, longint latency);
    int bound;
    bit queued_form = in.req.access inside {AccSinvalVma, AccHinvalVvma, AccHinvalGvma};
    if (in.req.access inside {AccSfenceWInval, AccSfenceInvalIr}) bound = fence_bound_addr;
    else if (in.req.access inside {AccHfenceGvma, AccHinvalGvma}) bound = fence_bound_wide;
    else if (!in.req.rs1_zero) bound = fence_bound_addr;
    else bound = fence_bound_wide;
    // With broadcast on, the order fences also wait for other clusters
    if (remote_order && in.req.access inside {AccSfenceWInval, AccSfenceInvalIr}) return;
    // queued SINVAL forms go first, one group each
    if (in.overlapped && bound < fence_bound_group) bound = fence_bound_group;
    if (!queued_form) bound += fence_bound_group * svinval_ahead[core.id];
    // While fewer than four broadcast entries are free, a local fence can
    // wait for a peer's acknowledgment, and that wait has no bound. SINVAL
    // forms are answered from their queue and keep their bound.
    if (!queued_form && fabric != null &&
        fabric.table_short_between(fabric_port, cycle - latency, cycle)) begin
      fences_table_short[core.id]++;
      if (latency > bound) fences_table_short_late[core.id]++;
      return;
    end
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
    bit [1:0]    modes = ad_modes(in);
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
        for (int m = 0; m < 2; m++) begin
          bit unwritten;
          if (!modes[m]) continue;
          res = ref_translate(mem, in.req, in.csr, v, m);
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
          // with A/D on, a translation is legal only from contents in which
          // its leaves already carry the bits it needs
          unwritten = m == 1 && res.cause == CauseNone && res.nupd > 0;
          if (!unwritten && outcome_matches(res, in.rsp)) begin
            if (!legal) matched = res;
            legal = 1;
            if (walk_explains(in, res, disturbed)) walked = 1;
          end
          if (expected.len() < 240)
            expected = {expected, $sformatf(" [v%0d%s %s]", v, m ? " ad" : "",
                                            unwritten ? "translation before its A/D update" :
                                            outcome_name(res))};
        end
      end
    end
    if (!legal && modes[1] && in.rsp.cause == ref_access_fault(in.req.access) &&
        atomic_error_explains(in)) begin
      legal   = 1;
      walked  = 1;
      matched = res;
    end
    if (legal && modes[1] && in.rsp.cause == CauseNone) begin
      ref_result_t at_accept = ref_translate(mem, in.req, in.csr, in.accept_version, 1);
      if (at_accept.nupd > 0) ad_answers++;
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
    // A slice hit for the page in the cycle before makes it an L2 hit,
    // whatever else read its PTEs. An answer that neither the probe nor a
    // walk read explains is still held to 8 + 2k below, so an L2 hit that
    // comes a cycle late cannot pass as a walk answer.
    if (probe_on && probe_explains(core, in)) begin
      probe_l2++;
      if (walked) probe_l2_walked++;
      return check_l2_latency(core, in);
    end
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
    return check_l2_latency(core, in);
  endfunction

  // An L2 answer counts from T of the L2 bound. That is the acceptance,
  // unless the request went back to its lookup after a walk. A request that
  // merged into a walk whose result was then dropped is one such case.
  function path_e check_l2_latency(tb_core core, tb_instr in);
    int latency;
    in.l2_start = l2_bound.start_of(core.id, in);
    latency     = int'(cycle - in.l2_start);
    if (latency < 8 || latency % 2 != 0) begin
      l2_violations++;
      fail($sformatf("core %0d: ROB %0d %s va %h answered from L2 after %0d cycles, not 8 + 2k",
                     core.id, in.rob, in.req.access.name(), in.req.va, latency));
    end
    l2_bound.note_answer(core.id, in);
    if ((latency - 8) / 2 > l2_k_max) l2_k_max = (latency - 8) / 2;
    if (l2_k_limit >= 0 && (latency - 8) / 2 > l2_k_limit)
      fail($sformatf("core %0d: ROB %0d %s va %h answered from L2 after %0d cycles, k %0d over %0d",
                     core.id, in.rob, in.req.access.name(), in.req.va, latency,
                     (latency - 8) / 2, l2_k_limit));
    return PathL2;
  endfunction

  // One cycle of the slice probe: the lookup presented by each core and the
  // slice answer it receives
  function void probe_slice(int core, bit rst_active, bit req_valid, slice_req_t req,
                            bit rsp_valid, slice_rsp_t rsp);
    probe_on = 1;
    if (rst_active) begin
      slice_hits[core].delete();
      lookup_vpn[core].delete();
      return;
    end
    if (slice_hits[core].exists(cycle - 2)) begin
      probe_unused++;
      slice_hits[core].delete(cycle - 2);
    end
    if (req_valid) begin
      if (int'(req.slice) != page_slice(req.vpn))
        fail($sformatf("core %0d: lookup of VPN %h went to slice %0d, its page selects slice %0d",
                       core, req.vpn, req.slice, page_slice(req.vpn)));
      lookup_vpn[core][int'(req.miss)] = req.vpn;
      vpn_slice[core][req.vpn]         = int'(req.slice);
      l2_bound.note_lookup(core, int'(req.miss), req.vpn);
    end
    if (rsp_valid) begin
      slice_answer_t seen;
      seen.vpn   = lookup_vpn[core].exists(int'(rsp.miss)) ? lookup_vpn[core][int'(rsp.miss)] : '0;
      seen.cycle = cycle;
      seen.hit   = rsp.hit;
      seen.entry = int'(rsp.miss);
      if (keep_slice_answers) slice_answers[core].push_back(seen);
      l2_bound.note_slice_answer(core, seen);
      if (rsp.hit) begin
        slice_hits[core][cycle] = rsp;
        probe_hits++;
      end
    end
  endfunction

  bit keep_slice_answers;

  // Walk requests of each core as the scheduler sees them, while a test asks
  bit            keep_walk_requests;
  walk_seen_t    walk_requests [NumCores][$];

  function void probe_walk_request(int core, bit rst_active, bit valid, bit ready, walk_req_t req);
    walk_seen_t seen;
    if (!rst_active && valid && ready) l2_bound.note_walk_request(core, req.vpn);
    if (rst_active || !keep_walk_requests || !valid) return;
    seen.vpn    = req.vpn;
    seen.commit = req.commit;
    seen.taken  = ready;
    seen.cycle  = cycle;
    walk_requests[core].push_back(seen);
  endfunction

  function void probe_sweep(int slice, bit rst_active, bit busy);
    if (!rst_active && busy && !sweep_busy_q[slice]) sweep_starts[slice].push_back(cycle);
    if (sweep_busy_q[slice] && !(!rst_active && busy)) l2_bound.note_sweep_end(slice);
    sweep_busy_q[slice] = !rst_active && busy;
  endfunction

  static function vaddr_t page_mask(level_e level);
    return (64'd1 << (12 + 9 * int'(level))) - 1;
  endfunction

  // The slice hit of the cycle before, when it is the one that answered
  function bit probe_explains(tb_core core, tb_instr in);
    slice_rsp_t rsp;
    vaddr_t     mask;
    paddr_t     pa;
    if (!slice_hits[core.id].exists(cycle - 1)) return 0;
    rsp  = slice_hits[core.id][cycle - 1];
    mask = page_mask(rsp.entry.level);
    if ((vaddr_t'({rsp.entry.vpn, 12'h000}) & ~mask) != (vaddr_t'({in.req.va[49:12], 12'h000}) & ~mask))
      return 0;
    if (rsp.entry.virt != in.req.virt) return 0;
    if (in.rsp.cause == CauseNone) begin
      pa = (paddr_t'({rsp.entry.ppn, 12'h000}) & ~paddr_t'(mask)) | (paddr_t'(in.req.va) & paddr_t'(mask));
      if (pa != in.rsp.pa) return 0;
    end else if (!(in.rsp.cause inside {CauseFetchPage, CauseLoadPage, CauseStorePage})) begin
      return 0;
    end
    slice_hits[core.id].delete(cycle - 1);
    return 1;
  endfunction

  function void sample(bit rst_active);
    axi.sample(rst_active);
    foreach (cores[c]) cores[c].sample(rst_active);
    ad_wait_sample(rst_active);
    l2_bound.step();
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
      $display("  core %0d: accepted %0d answered %0d squashed %0d retired %0d fences %0d, %0d with the broadcast table short (%0d past the bound)",
               c, cores[c].accepted_count, cores[c].answered_count, cores[c].squashed_count,
               cores[c].retired_count, cores[c].fences_done, fences_table_short[c],
               fences_table_short_late[c]);
    $display("  AXI reads %0d (speculative %0d), most outstanding %0d; answers checked %0d",
             axi.reads, axi.reads_spec, axi.max_outstanding, answers_checked);
    $display("  walk answers at a latency of 8 + 2k: %0d; walk answers merged after the last read: %0d",
             walk_or_l2, merged_late);
    l2_bound.report(hist.count(PathL2));
    if (probe_on)
      $display("  slice answer probe: %0d slice hits, %0d answered as L2 hits in the next cycle (%0d of them also explained by a walk read), %0d not answered",
               probe_hits, probe_l2, probe_l2_walked, probe_unused);
    if (axi.atomics > 0 || ad_change_cycles.size() > 0 || ad_hardware) ad_report();
  endfunction

  // A/D wait bound
`include "gdt_tb_ad_wait.svh"
endclass
