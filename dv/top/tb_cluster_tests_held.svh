// Cluster tests for walk requests withdrawn while the scheduler holds them

  // ---------------------------------------------------------------------------
  // Held walk requests of squashed work
  // ---------------------------------------------------------------------------
  // Each step fills the eight walk contexts with nine misses of cores 1 to 3
  // whose leaf reads return late, so a new walk request waits for a context. Core 0 then
  // makes walk requests that the scheduler holds back and squashes them:
  // wrong-path loads behind a mispredicted branch (plain), or a store at the
  // retire pointer whose commit walk waits, squashed with everything at the
  // head (commit). The run without the squashed work must end with the same
  // arrays, and the AXI reads issued from each fill on must be the same
  // addresses, so a withdrawn request never reads memory. The probe on the
  // walk request port also shows each request held when its squash came and
  // never taken after it.
  localparam int HeldSteps = 6;
  localparam int HeldStepCycles = 2500;
  int        held_delays [HeldSteps] = '{1, 4, 10, 25, 50, 90};
  vaddr_t    held_wrong [$];
  vaddr_t    held_store [$];
  vaddr_t    held_fill [Cores][$];
  paddr_t    held_reads [2][$];
  int        held_seen;
  int        held_taken_late;

  task automatic held_fill_contexts(int step);
    longint start = cycle;
    env.axi.keep_ar_log = 1;
    for (int c = 1; c < Cores; c++)
      for (int i = 0; i < 3; i++) void'(env.cores[c].alloc_mem(held_fill[c][step * 3 + i], AccLoad));
    while (env.axi.outstanding() < 8) begin
      if (cycle - start > 200) $fatal(1, "held walks: the fills never had eight reads outstanding");
      tick();
    end
  endtask

  // The first cycle a walk request of core 0 for a page was held back
  task automatic held_wait(vaddr_t va, bit commit, output longint held_cycle);
    longint start = cycle;
    held_cycle = -1;
    while (held_cycle < 0) begin
      foreach (env.walk_requests[0][i]) begin
        walk_seen_t seen = env.walk_requests[0][i];
        if (seen.vpn == va[49:12] && seen.commit == commit && !seen.taken && seen.cycle >= start - 20)
          held_cycle = seen.cycle;
      end
      if (held_cycle < 0 && cycle - start > 300) begin
        fail($sformatf("held walks: no held %s walk request for %h", commit ? "commit" : "plain", va));
        return;
      end
      if (held_cycle < 0) tick();
    end
  endtask

  // No walk request of core 0 for the page is taken after the squash
  function automatic void held_check_taken(vaddr_t va, longint squash_cycle);
    foreach (env.walk_requests[0][i]) begin
      walk_seen_t seen = env.walk_requests[0][i];
      if (seen.vpn == va[49:12] && seen.taken && seen.cycle > squash_cycle) begin
        held_taken_late++;
        fail($sformatf("held walks: walk request for %h taken at cycle %0d, after the squash of every waiter at %0d",
                       va, seen.cycle, squash_cycle));
      end
    end
  endfunction

  task automatic held_program(bit commit);
    tb_core cm = env.cores[0];
    for (int step = 0; step < HeldSteps; step++) begin
      longint  held_cycle;
      longint  squash_cycle;
      at(step * HeldStepCycles);
      env.axi.keep_ar_log = 0;
      if (!commit) begin
        tb_instr branch;
        tb_instr wrong [$];
        void'(cm.alloc_mem(cm.pages[step].va, AccLoad));
        at(step * HeldStepCycles + 100);
        held_fill_contexts(step);
        at(step * HeldStepCycles + 300);
        branch = cm.alloc_branch(ni_burst, 1000000);
        if (ni_burst) begin
          for (int i = 0; i < 3; i++)
            wrong.push_back(cm.alloc_mem(held_wrong[step * 3 + i] + 64'(8 * i), i == 1 ? AccFetch : AccLoad));
          held_wait(held_wrong[step * 3], 0, held_cycle);
          if (held_cycle >= 0) held_seen++;
          tick(held_delays[step]);
          branch.resolve_at = cycle;
          tick(2);
          squash_cycle = cm.last_squash;
          foreach (wrong[i]) require(!wrong[i].answered, "a wrong-path load was answered before its squash");
        end
        at(step * HeldStepCycles + 2000);
        if (ni_burst) for (int i = 0; i < 3; i++) held_check_taken(held_wrong[step * 3 + i], squash_cycle);
      end else begin
        tb_instr holder = cm.alloc_nop();
        tb_instr store  = null;
        paddr_t  leaf;
        holder.hold = 1;
        if (ni_burst) begin
          store = cm.alloc_mem(held_store[step] + 64'h20, AccStore);
          leaf  = env.mem.pte_addr(env.roots[0], held_store[step], 0);
          store.hold = 1;
        end
        // the store walks, finds D clear and parks behind the holder
        at(step * HeldStepCycles + 700);
        require(store == null || !store.answered, "the store was answered before its commit walk");
        held_fill_contexts(step);
        at(step * HeldStepCycles + 900);
        holder.hold = 0;
        if (ni_burst) begin
          held_wait(held_store[step], 1, held_cycle);
          if (held_cycle >= 0) held_seen++;
          tick(held_delays[step]);
          cm.squash_all();
          tick(2);
          squash_cycle = cm.last_squash;
          require(!store.answered, "the store was answered before its squash");
        end
        at(step * HeldStepCycles + 2000);
        if (ni_burst) held_check_taken(held_store[step], squash_cycle);
      end
      env.axi.keep_ar_log = 0;
    end
  endtask

  function automatic void held_compare_reads(string scenario);
    int count [paddr_t];
    int differences = 0;
    foreach (held_reads[0][i]) count[held_reads[0][i]] = count.exists(held_reads[0][i]) ? count[held_reads[0][i]] + 1 : 1;
    foreach (held_reads[1][i]) count[held_reads[1][i]] = count.exists(held_reads[1][i]) ? count[held_reads[1][i]] - 1 : -1;
    foreach (count[addr])
      if (count[addr] != 0) begin
        differences++;
        fail($sformatf("%s: AXI reads of %h differ by %0d between the run with the squashed work and the run without",
                       scenario, addr, count[addr]));
      end
    $display("%s: %0d AXI reads after the fills with the squashed work, %0d without, %0d addresses differ",
             scenario, held_reads[0].size(), held_reads[1].size(), differences);
  endfunction

  task automatic test_squash_held(bit commit);
    string scenario = commit ? "squash_held_commit" : "squash_held_walk";
    build_tables(24, 0);
    for (int i = 0; i < HeldSteps * 3; i++) held_wrong.push_back(new_page(0, PteLeafRwx));
    for (int i = 0; i < HeldSteps; i++) held_store.push_back(new_page(0, PteLeafRw & ~PteD));
    // the leaves of the fills return late, so the contexts stay taken
    for (int c = 1; c < Cores; c++)
      for (int i = 0; i < HeldSteps * 3; i++) begin
        held_fill[c].push_back(new_page(c, PteLeafRw));
        env.axi.extra_delay[env.mem.pte_addr(env.roots[c], held_fill[c][i], 0)] = 700;
      end
    foreach (env.cores[c]) env.cores[c].start_rob = 8'd200;
    if (commit) ad_save_image();
`ifdef GDT_TB_STATE
    axi_latency(150, 150);
    env.axi.in_order = 1;
    env.keep_walk_requests = 1;
    for (int run = 0; run < 2; run++) begin
      if (commit) ad_restore_image();
      ni_burst = run == 0;
      reset_cluster();
      if (commit) ad_enable(1);
      env.axi.ar_log.delete();
      foreach (env.walk_requests[c]) env.walk_requests[c].delete();
      ni_start = cycle;
      held_program(commit);
      drain(40000, 300);
      u_state.snapshot(run);
      held_reads[run] = env.axi.ar_log;
      if (run == 0 && commit)
        require(env.axi.atomics == 0, $sformatf("%0d AtomicCompare sent for squashed stores", env.axi.atomics));
      tick();
    end
    void'(u_state.compare(scenario));
    held_compare_reads(scenario);
    $display("%s: %0d of %0d squashed walk requests seen held before their squash, %0d taken after it",
             scenario, held_seen, HeldSteps, held_taken_late);
    require(held_seen == HeldSteps, "a squashed walk request was not held back when its squash came");
`else
    fail("squash comparison needs the state probe (dv/top/tb_state.f)");
`endif
  endtask
