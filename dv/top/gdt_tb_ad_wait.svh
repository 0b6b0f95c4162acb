  // ---------------------------------------------------------------------------
  // Wait of an access at the retire pointer with A/D update on, against the
  // bound of the interface specification (A/D update). Part of tb_env; it
  // creates no objects, so the random stream of a run stays as it was.
  // ---------------------------------------------------------------------------
  localparam int AdStepCycles  = 32;
  localparam int AdFenceCycles = 668;
  localparam int AdContexts    = 8;

  // the access waiting on each core, and its cycles so far
  tb_instr     adw_in [NumCores];
  longint      adw_start [NumCores];
  int unsigned adw_own [NumCores];       // a read or AtomicCompare of its own at the memory
  int unsigned adw_excused [NumCores];   // every walk context may be taken, or the memory stalls
  int unsigned adw_cluster [NumCores];   // the rest: the cluster's own cycles
  bit          adw_path [NumCores][paddr_t];
  bit          adw_updates [NumCores][paddr_t];
  bit          adw_fences [NumCores][string];
  int unsigned adw_version [NumCores];
  int          adw_walk_reads [NumCores];
  int          adw_update_count [NumCores];
  int          adw_write_reads [NumCores];
  bit          adw_parked [NumCores];

  // reads at the memory in the cycle before, by ID, and the cycles of read
  // and AtomicCompare responses
  longint      adw_read_due [int];
  paddr_t      adw_read_addr [int];
  bit          adw_atomic_before;
  longint      adw_responses [$];

  int unsigned adw_checked;
  int unsigned adw_checked_updates;
  int          adw_worst_slack = 1 << 30;
  string       adw_worst;

  function void adw_clear();
    foreach (adw_in[c]) adw_in[c] = null;
    adw_read_due.delete();
    adw_read_addr.delete();
    adw_responses.delete();
    adw_atomic_before = 0;
  endfunction

  // Addresses, reads and updates of the access's walks at one version
  function void adw_learn(int c, int unsigned ver);
    ref_result_t res = ref_translate(mem, adw_in[c].req, adw_in[c].csr, ver, 1);
    for (int i = 0; i < res.naddr && i < RefMaxReads; i++) adw_path[c][res.addrs[i]] = 1;
    for (int i = 0; i < res.nupd && i < RefMaxUpdates; i++) begin
      adw_path[c][res.upd_addrs[i]]    = 1;
      adw_updates[c][res.upd_addrs[i]] = 1;
    end
    for (int i = 0; i < res.nwrite && i < 4; i++) adw_path[c][res.write_addrs[i]] = 1;
    if (res.naddr > adw_walk_reads[c]) adw_walk_reads[c] = res.naddr;
    if (res.nupd > adw_update_count[c]) adw_update_count[c] = res.nupd;
    if (res.nwrite > 0 && res.nwrite + 1 > adw_write_reads[c]) adw_write_reads[c] = res.nwrite + 1;
    if (res.nupd > 0) adw_parked[c] = 1;
    adw_version[c] = ver;
  endfunction

  function void adw_begin(int c, tb_instr head);
    adw_in[c]    = head;
    adw_start[c] = head.accept_cycle > head.head_cycle ? head.accept_cycle : head.head_cycle;
    adw_own[c]          = 0;
    adw_excused[c]      = 0;
    adw_cluster[c]      = 0;
    adw_walk_reads[c]   = 0;
    adw_update_count[c] = 0;
    adw_write_reads[c]  = 0;
    adw_parked[c]       = 0;
    adw_path[c].delete();
    adw_updates[c].delete();
    adw_fences[c].delete();
    adw_learn(c, head.accept_version);
    adw_learn(c, mem.version);
  endfunction

  function tb_instr adw_owed_head(tb_core cm);
    tb_instr head;
    if (cm.rob_q.size() == 0) return null;
    head = cm.rob_q[0];
    if (head.kind != KindMem || !head.accepted || head.answered || head.squashed) return null;
    if (head.head_cycle < 0 || head.head_cycle > cycle) return null;
    return head;
  endfunction

  // One edge: the cycle that ends here is sorted for every waiting access
  function void adw_sample(bit rst_active);
    int     busy;
    bit     atomic_now;
    bit     atomic_known;
    paddr_t atomic_addr;
    bit     ar_waiting;
    paddr_t ar_addr;
    longint due_now [int];
    paddr_t addr_now [int];

    if (rst_active) begin
      adw_clear();
      return;
    end

    atomic_now   = axi.aw_taken || axi.w_beats.size() > 0 || axi.vif.aw_valid === 1'b1 ||
                   axi.vif.w_valid === 1'b1;
    atomic_known = axi.aw_taken || axi.vif.aw_valid === 1'b1;
    atomic_addr  = axi.aw_taken ? axi.aw_req.addr : paddr_t'({axi.vif.aw.addr[55:3], 3'b000});
    ar_waiting   = axi.vif.ar_valid === 1'b1;
    ar_addr      = paddr_t'({axi.vif.ar.addr[55:3], 3'b000});
    while (adw_responses.size() > 0 && adw_responses[0] + AdStepCycles <= cycle)
      void'(adw_responses.pop_front());
    busy = adw_read_due.size() + (ar_waiting ? 1 : 0) + (adw_atomic_before || atomic_now ? 1 : 0) +
           adw_responses.size();

    foreach (cores[c]) begin
      tb_instr head   = adw_owed_head(cores[c]);
      int      others = 0;
      bit      own    = 0;
      if (adw_in[c] != null && adw_in[c] != head &&
          !(adw_in[c].answered && adw_in[c].answer_cycle == cycle))
        adw_in[c] = null;
      if (adw_in[c] == null) begin
        if (head != null && ad_hardware) adw_begin(c, head);
        continue;
      end
      if (adw_version[c] != mem.version) adw_learn(c, mem.version);

      // fences of any core in flight during the wait
      foreach (cores[f])
        foreach (cores[f].rob_q[i])
          if (cores[f].rob_q[i].kind == KindFence && cores[f].rob_q[i].accepted &&
              !cores[f].rob_q[i].answered)
            adw_fences[c][$sformatf("%0d %0d %0d", f, cores[f].rob_q[i].rob,
                                    cores[f].rob_q[i].accept_cycle)] = 1;

      foreach (cores[o]) if (o != c && adw_owed_head(cores[o]) != null) others++;
      foreach (adw_read_addr[id]) if (adw_path[c].exists(adw_read_addr[id])) own = 1;
      if (ar_waiting && adw_path[c].exists(ar_addr)) own = 1;
      if ((adw_atomic_before || atomic_now) && atomic_known &&
          (adw_updates[c].exists(atomic_addr) || adw_path[c].exists(atomic_addr)))
        own = 1;
      if (own) adw_own[c]++;
      else if (adw_atomic_before || atomic_now || axi.prev_ar_wait || busy + others >= AdContexts)
        adw_excused[c]++;
      else adw_cluster[c]++;

      if (adw_in[c].answered) begin
        adw_finish(c);
        adw_in[c] = null;
      end
    end

    // the memory's reads after this edge
    if (axi.r_active && !axi.r_atomic) begin
      due_now[int'(axi.r_beat.id)]  = axi.r_beat.due;
      addr_now[int'(axi.r_beat.id)] = axi.r_beat.addr;
    end
    foreach (axi.pending[i]) begin
      due_now[int'(axi.pending[i].id)]  = axi.pending[i].due;
      addr_now[int'(axi.pending[i].id)] = axi.pending[i].addr;
    end
    foreach (adw_read_due[id])
      if (!due_now.exists(id) || due_now[id] != adw_read_due[id]) adw_responses.push_back(cycle);
    if (adw_atomic_before && !axi.aw_taken) adw_responses.push_back(cycle);
    adw_read_due      = due_now;
    adw_read_addr     = addr_now;
    adw_atomic_before = axi.aw_taken;
  endfunction

  // The cluster's own cycles of one wait against the bound
  function void adw_finish(int c);
    tb_instr in      = adw_in[c];
    int      failed  = 0;
    int      fences  = adw_fences[c].size();
    int      reads;
    int      atomics = 0;
    int      limit;
    int      slack;
    string   what;
    // a hit-lane answer keeps to T+2 and is checked there
    if (ad_modes(in) != 2'b10 || in.path == PathHit) return;
    foreach (axi.atomic_log[i])
      if (axi.atomic_log[i].cycle >= adw_start[c] && !axi.atomic_log[i].success &&
          !axi.atomic_log[i].error && adw_updates[c].exists(axi.atomic_log[i].addr))
        failed++;
    reads = adw_walk_reads[c] * (1 + fences);
    if (adw_parked[c]) begin
      reads += (adw_walk_reads[c] + adw_update_count[c] + adw_write_reads[c]) * (1 + failed + fences);
      atomics = adw_update_count[c] + failed;
    end
    limit = AdStepCycles * (reads + atomics + 2) + 20 + fences * (1 + AdFenceCycles);
    slack = limit - int'(adw_cluster[c]);
    what  = $sformatf("core %0d ROB %0d %s va %h, at the retire pointer from %0d to %0d: own %0d, context waits %0d, cluster %0d, bound %0d (r %0d, a %0d, u %0d, f %0d, fences %0d)",
                      c, in.rob, in.req.access.name(), in.req.va, adw_start[c], cycle, adw_own[c],
                      adw_excused[c], adw_cluster[c], limit, reads, atomics, adw_update_count[c],
                      failed, fences);
    adw_checked++;
    if (adw_parked[c]) adw_checked_updates++;
    if (slack < adw_worst_slack) begin
      adw_worst_slack = slack;
      adw_worst       = what;
    end
    if (trace) $display("%0d A/D wait %s", cycle, what);
    if (slack < 0) fail({"A/D wait bound: ", what});
  endfunction

  function void adw_report();
    if (adw_checked == 0) return;
    $display("  A/D wait at the retire pointer: %0d accesses checked, %0d with an update; worst slack %0d cycles: %s",
             adw_checked, adw_checked_updates, adw_worst_slack, adw_worst);
  endfunction
