  // Wait of an access at the retire pointer with A/D update on, against the interface bound

  localparam int AdStepCycles  = 32;
  localparam int AdFenceCycles = 668;
  localparam int AdContexts    = 8;

  // Kept in members of tb_env rather than in objects, because creating an
  // object draws from the thread's random generator and would change the
  // traffic of every run.

  // access waiting on each core, and its cycles so far
  tb_instr     ad_wait_in [NumCores];
  longint      ad_wait_start [NumCores];
  int unsigned ad_wait_own [NumCores];       // a read or AtomicCompare of its own at the memory
  int unsigned ad_wait_excused [NumCores];   // every walk context may be taken, or the memory stalls
  int unsigned ad_wait_cluster [NumCores];   // the rest: the cluster's own cycles
  bit          ad_wait_path [NumCores][paddr_t];
  bit          ad_wait_updates [NumCores][paddr_t];
  bit          ad_wait_fences [NumCores][string];
  int unsigned ad_wait_version [NumCores];
  int          ad_wait_walk_reads [NumCores];
  int          ad_wait_update_count [NumCores];
  int          ad_wait_write_reads [NumCores];
  bit          ad_wait_parked [NumCores];

  // reads at the memory in the cycle before, by ID, and the cycles of read
  // and AtomicCompare responses
  longint      ad_wait_read_due [int];
  paddr_t      ad_wait_read_addr [int];
  bit          ad_wait_atomic_before;
  longint      ad_wait_responses [$];

  // answer floor of the random rows: cycles of answered waits that the row's
  // memory and the cluster account for, and what observed traffic adds
  int          ad_floor_walk_reads;
  int          ad_floor_updates;
  int          ad_floor_table_reads;
  int unsigned ad_floor_counted [NumCores];
  bit          ad_floor_ops [NumCores][string];
  longint      ad_floor_cycles;
  longint      ad_floor_extra;
  int unsigned ad_floor_waits;

  int unsigned ad_wait_checked;
  int unsigned ad_wait_checked_updates;
  int          ad_wait_worst_slack = 1 << 30;
  string       ad_wait_worst;

  function void ad_wait_clear();
    foreach (ad_wait_in[c]) ad_wait_in[c] = null;
    ad_wait_read_due.delete();
    ad_wait_read_addr.delete();
    ad_wait_responses.delete();
    ad_wait_atomic_before = 0;
  endfunction

  // Addresses, reads and updates of the access's walks at one version
  function void ad_wait_learn(int c, int unsigned ver);
    ref_result_t res = ref_translate(mem, ad_wait_in[c].req, ad_wait_in[c].csr, ver, 1);
    for (int i = 0; i < res.naddr && i < RefMaxReads; i++) ad_wait_path[c][res.addrs[i]] = 1;
    for (int i = 0; i < res.nupd && i < RefMaxUpdates; i++) begin
      ad_wait_path[c][res.upd_addrs[i]]    = 1;
      ad_wait_updates[c][res.upd_addrs[i]] = 1;
    end
    for (int i = 0; i < res.nwrite && i < 4; i++) ad_wait_path[c][res.write_addrs[i]] = 1;
    if (res.naddr > ad_wait_walk_reads[c]) ad_wait_walk_reads[c] = res.naddr;
    if (res.nupd > ad_wait_update_count[c]) ad_wait_update_count[c] = res.nupd;
    if (res.nwrite > 0 && res.nwrite + 1 > ad_wait_write_reads[c]) ad_wait_write_reads[c] = res.nwrite + 1;
    if (res.nupd > 0) ad_wait_parked[c] = 1;
    ad_wait_version[c] = ver;
  endfunction

  function void ad_wait_begin(int c, tb_instr head);
    ad_wait_in[c]    = head;
    ad_wait_start[c] = head.accept_cycle > head.head_cycle ? head.accept_cycle : head.head_cycle;
    ad_wait_own[c]          = 0;
    ad_wait_excused[c]      = 0;
    ad_wait_cluster[c]      = 0;
    ad_wait_walk_reads[c]   = 0;
    ad_wait_update_count[c] = 0;
    ad_wait_write_reads[c]  = 0;
    ad_wait_parked[c]       = 0;
    ad_wait_path[c].delete();
    ad_wait_updates[c].delete();
    ad_wait_fences[c].delete();
    ad_floor_counted[c] = 0;
    ad_floor_ops[c].delete();
    ad_wait_learn(c, head.accept_version);
    ad_wait_learn(c, mem.version);
  endfunction

  function tb_instr ad_wait_owed_head(tb_core cm);
    tb_instr head;
    if (cm.rob_q.size() == 0) return null;
    head = cm.rob_q[0];
    if (head.kind != KindMem || !head.accepted || head.answered || head.squashed) return null;
    if (head.head_cycle < 0 || head.head_cycle > cycle) return null;
    return head;
  endfunction

  // An operation at one of the access's PTEs that the memory has not yet
  // made due, so its cycles fall within the memory's stated latency
  function bit ad_floor_latency(int c);
    bit found = 0;
    foreach (axi.pending[i])
      if (axi.pending[i].due > cycle && ad_wait_path[c].exists(axi.pending[i].addr)) begin
        ad_floor_ops[c][$sformatf("r %0d %0d", axi.pending[i].id, axi.pending[i].due)] = 1;
        found = 1;
      end
    if (axi.atomic_complete && !axi.atomic_written && ad_wait_path[c].exists(axi.aw_req.addr)) begin
      ad_floor_ops[c][$sformatf("a %0d", axi.log_index)] = 1;
      found = 1;
    end
    return found;
  endfunction

  // One edge: the cycle that ends here is sorted for every waiting access
  function void ad_wait_sample(bit rst_active);
    int     busy;
    bit     atomic_now;
    bit     atomic_known;
    paddr_t atomic_addr;
    bit     ar_waiting;
    paddr_t ar_addr;
    longint due_now [int];
    paddr_t addr_now [int];

    if (rst_active) begin
      ad_wait_clear();
      return;
    end

    atomic_now   = axi.aw_taken || axi.w_beats.size() > 0 || axi.vif.aw_valid === 1'b1 ||
                   axi.vif.w_valid === 1'b1;
    atomic_known = axi.aw_taken || axi.vif.aw_valid === 1'b1;
    atomic_addr  = axi.aw_taken ? axi.aw_req.addr : paddr_t'({axi.vif.aw.addr[55:3], 3'b000});
    ar_waiting   = axi.vif.ar_valid === 1'b1;
    ar_addr      = paddr_t'({axi.vif.ar.addr[55:3], 3'b000});
    while (ad_wait_responses.size() > 0 && ad_wait_responses[0] + AdStepCycles <= cycle)
      void'(ad_wait_responses.pop_front());
    busy = ad_wait_read_due.size() + (ar_waiting ? 1 : 0) + (ad_wait_atomic_before || atomic_now ? 1 : 0) +
           ad_wait_responses.size();

    foreach (cores[c]) begin
      tb_instr head   = ad_wait_owed_head(cores[c]);
      int      others = 0;
      bit      own    = 0;
      bit      excused;
      if (ad_wait_in[c] != null && ad_wait_in[c] != head &&
          !(ad_wait_in[c].answered && ad_wait_in[c].answer_cycle == cycle))
        ad_wait_in[c] = null;
      if (ad_wait_in[c] == null) begin
        if (head != null && ad_hardware) ad_wait_begin(c, head);
        continue;
      end
      if (ad_wait_version[c] != mem.version) ad_wait_learn(c, mem.version);

      // fences of any core in flight during the wait
      foreach (cores[f])
        foreach (cores[f].rob_q[i])
          if (cores[f].rob_q[i].kind == KindFence && cores[f].rob_q[i].accepted &&
              !cores[f].rob_q[i].answered)
            ad_wait_fences[c][$sformatf("%0d %0d %0d", f, cores[f].rob_q[i].rob,
                                    cores[f].rob_q[i].accept_cycle)] = 1;

      foreach (cores[o]) if (o != c && ad_wait_owed_head(cores[o]) != null) others++;
      foreach (ad_wait_read_addr[id]) if (ad_wait_path[c].exists(ad_wait_read_addr[id])) own = 1;
      if (ar_waiting && ad_wait_path[c].exists(ar_addr)) own = 1;
      if ((ad_wait_atomic_before || atomic_now) && atomic_known &&
          (ad_wait_updates[c].exists(atomic_addr) || ad_wait_path[c].exists(atomic_addr)))
        own = 1;
      excused = ad_wait_atomic_before || atomic_now || axi.prev_ar_wait || busy + others >= AdContexts;
      if (own) ad_wait_own[c]++;
      else if (excused) ad_wait_excused[c]++;
      else ad_wait_cluster[c]++;

      // cycles toward the answer floor
      if (!own && !excused) ad_floor_counted[c]++;
      else if (ad_floor_latency(c)) ad_floor_counted[c]++;

      if (ad_wait_in[c].answered) begin
        ad_wait_finish(c);
        ad_wait_in[c] = null;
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
    foreach (ad_wait_read_due[id])
      if (!due_now.exists(id) || due_now[id] != ad_wait_read_due[id]) ad_wait_responses.push_back(cycle);
    if (ad_wait_atomic_before && !axi.aw_taken) ad_wait_responses.push_back(cycle);
    ad_wait_read_due      = due_now;
    ad_wait_read_addr     = addr_now;
    ad_wait_atomic_before = axi.aw_taken;
  endfunction

  // The cluster's own cycles of one wait against the bound
  function void ad_wait_finish(int c);
    tb_instr in      = ad_wait_in[c];
    int      failed  = 0;
    int      fences  = ad_wait_fences[c].size();
    int      reads;
    int      atomics = 0;
    int      limit;
    int      slack;
    string   what;
    foreach (axi.atomic_log[i])
      if (axi.atomic_log[i].cycle >= ad_wait_start[c] && !axi.atomic_log[i].success &&
          !axi.atomic_log[i].error && ad_wait_updates[c].exists(axi.atomic_log[i].addr))
        failed++;
    if (ad_modes(in) != 2'b10) return;
    ad_floor_add(c, fences, failed);

    // a hit-lane answer keeps to T+2 and is checked there
    if (in.path == PathHit) return;
    reads = ad_wait_walk_reads[c] * (1 + fences);
    if (ad_wait_parked[c]) begin
      reads += (ad_wait_walk_reads[c] + ad_wait_update_count[c] + ad_wait_write_reads[c]) * (1 + failed + fences);
      atomics = ad_wait_update_count[c] + failed;
    end
    limit = AdStepCycles * (reads + atomics + 2) + 20 + fences * (1 + AdFenceCycles);
    slack = limit - int'(ad_wait_cluster[c]);
    what  = $sformatf("core %0d ROB %0d %s va %h, at the retire pointer from %0d to %0d: own %0d, context waits %0d, cluster %0d, bound %0d (r %0d, a %0d, u %0d, f %0d, fences %0d)",
                      c, in.rob, in.req.access.name(), in.req.va, ad_wait_start[c], cycle, ad_wait_own[c],
                      ad_wait_excused[c], ad_wait_cluster[c], limit, reads, atomics, ad_wait_update_count[c],
                      failed, fences);
    ad_wait_checked++;
    if (ad_wait_parked[c]) ad_wait_checked_updates++;
    if (slack < ad_wait_worst_slack) begin
      ad_wait_worst_slack = slack;
      ad_wait_worst       = what;
    end
    if (trace) $display("%0d A/D wait %s", cycle, what);
    if (slack < 0) fail({"A/D wait bound: ", what});
  endfunction

  // Bound on the counted cycles of one wait, with the row's deepest walk and
  // memory latency, the given fences and failed compares, and the operations
  // seen within their latency (reads and AtomicCompares)
  function longint ad_floor_bound(int fences, int failed, int op_reads, int op_atomics);
    int w      = ad_floor_walk_reads;
    int u      = ad_floor_updates;
    int g      = ad_floor_table_reads;
    int reads  = w * (1 + fences) + (w + u + g) * (1 + failed + fences);
    int atomic = u + failed;
    if (op_reads < 0) op_reads = reads;
    if (op_atomics < 0) op_atomics = atomic;
    return longint'(AdStepCycles) * (reads + atomic + 2) + 20 + longint'(fences) * (1 + AdFenceCycles) +
           longint'(op_reads) * (axi.latency_max + 1) + longint'(op_atomics) * (axi.atomic_latency_max + 1);
  endfunction

  function longint ad_floor_worst();
    return ad_floor_bound(0, 0, -1, -1);
  endfunction

  // Only answered waits count, because a squashed one gives no answer
  function void ad_floor_add(int c, int fences, int failed);
    int     op_reads   = 0;
    int     op_atomics = 0;
    longint over;
    string  key;
    if (ad_floor_ops[c].first(key))
      do
        if (key[0] == "r") op_reads++;
        else op_atomics++;
      while (ad_floor_ops[c].next(key));
    over = ad_floor_bound(fences, failed, op_reads, op_atomics) - ad_floor_worst();
    ad_floor_waits++;
    ad_floor_cycles += ad_floor_counted[c];
    if (over > 0) ad_floor_extra += over;
  endfunction

  // Every answered wait keeps to its bound, which exceeds the worst access of
  // the row only by what was seen (fences, failed compares, operations of
  // other walks at its PTEs), so this many answers at least were given
  function longint ad_floor();
    longint worst = ad_floor_worst();
    longint rest  = ad_floor_cycles - ad_floor_extra;
    if (ad_floor_walk_reads == 0) $fatal(1, "answer floor used without the row's walk depth");
    if (rest <= 0) return 0;
    return (rest + worst - 1) / worst;
  endfunction

  function void ad_floor_report();
    $display("  answers %0d, floor %0d: %0d cycles in %0d answered waits at the retire pointer, less %0d for fences, failed compares and other operations, over %0d cycles per access",
             answers_checked, ad_floor(), ad_floor_cycles, ad_floor_waits, ad_floor_extra, ad_floor_worst());
  endfunction

  function void ad_wait_report();
    if (ad_wait_checked == 0) return;
    $display("  A/D wait at the retire pointer: %0d accesses checked, %0d with an update; worst slack %0d cycles: %s",
             ad_wait_checked, ad_wait_checked_updates, ad_wait_worst_slack, ad_wait_worst);
  endfunction
