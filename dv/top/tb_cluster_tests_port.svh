// Cluster tests of squash and retire at the core port

  // ---------------------------------------------------------------------------
  // AXI transfers by bench cycle
  // ---------------------------------------------------------------------------
  typedef struct {
    longint cycle;
    paddr_t addr;
    bit     user;
  } port_read_t;

  bit         port_log_axi;
  port_read_t port_reads [$];
  longint     port_aw_first [paddr_t];

  // The ports are sampled at the edge and logged once the cycle loop has
  // counted that edge, so the cycle numbers match the core models'
  bit     port_ar_taken;
  paddr_t port_ar_addr;
  bit     port_ar_user;
  bit     port_aw_seen;
  paddr_t port_aw_addr;

  always @(posedge clk) begin
    port_ar_taken = rst_ni === 1'b1 && axi_if.ar_valid === 1'b1 && axi_if.ar_ready === 1'b1;
    port_ar_addr  = paddr_t'(axi_if.ar.addr) & ~paddr_t'(7);
    port_ar_user  = axi_if.ar.user[0];
    port_aw_seen  = rst_ni === 1'b1 && axi_if.aw_valid === 1'b1;
    port_aw_addr  = paddr_t'(axi_if.aw.addr) & ~paddr_t'(7);
    #1;
    if (port_log_axi && port_ar_taken) port_reads.push_back('{cycle, port_ar_addr, port_ar_user});
    if (port_log_axi && port_aw_seen && !port_aw_first.exists(port_aw_addr))
      port_aw_first[port_aw_addr] = cycle;
  end

  // PTE addresses of the walk of an accepted request
  function automatic void port_path(tb_instr in, bit ad, ref bit on_path [paddr_t]);
    ref_result_t res = ref_translate(env.mem, in.req, in.csr, env.mem.version, ad);
    for (int a = 0; a < res.naddr && a < RefMaxReads; a++) on_path[res.addrs[a]] = 1;
  endfunction

  // Reads of a request's walk path that went out without the speculative
  // mark, from a cycle on
  function automatic int port_unmarked(tb_instr in, bit ad, longint from, longint upto = -1);
    bit on_path [paddr_t];
    int count = 0;
    port_path(in, ad, on_path);
    foreach (port_reads[i])
      if (!port_reads[i].user && on_path.exists(port_reads[i].addr) && port_reads[i].cycle >= from &&
          (upto < 0 || port_reads[i].cycle <= upto))
        count++;
    return count;
  endfunction

  // First read of a request's walk path at or after a cycle, -1 for none
  function automatic longint port_first_read(tb_instr in, bit ad, longint from, int nth = 0);
    bit on_path [paddr_t];
    int seen = 0;
    port_path(in, ad, on_path);
    foreach (port_reads[i])
      if (on_path.exists(port_reads[i].addr) && port_reads[i].cycle >= from) begin
        if (seen == nth) return port_reads[i].cycle;
        seen++;
      end
    return -1;
  endfunction

  function automatic int port_slice(vaddr_t va);
    return page_slice(vpn_t'(va >> 12));
  endfunction

  // Pages in core 0's DTLB: walked by a load and promoted
  vaddr_t port_hot [$];

  task automatic port_hot_pages(int count);
    for (int i = 0; i < count; i++) begin
      vaddr_t va = new_page(0, PteLeafRw);
      port_hot.push_back(va);
      void'(env.cores[0].alloc_mem(va, AccLoad));
    end
    drain(20000, 60);
  endtask

  // Pages that only the slices hold for loads: a fetch walked each one and
  // promoted it into the ITLB and its slice
  task automatic port_l2_pages(int count, ref vaddr_t pool [$]);
    tb_instr last;
    for (int i = 0; i < count; i++) begin
      vaddr_t va = new_page(0, PteLeafRwx);
      pool.push_back(va);
      last = env.cores[0].alloc_mem(va + 64'h100, AccFetch);
    end
    wait_done(last);
    drain(20000, 60);
  endtask

  // ---------------------------------------------------------------------------
  // RV-2: a younger wrong-path access makes a superpage entry, and an older
  // access at another page of the superpage, whose lookup goes to another
  // slice, is turned away from that entry. Its own slice lacks the
  // translation, so it walks. Run with and without the younger access,
  // arrays compared.
  // ---------------------------------------------------------------------------
  typedef struct {
    vaddr_t base;
    vaddr_t younger;
    vaddr_t older;
  } rv2_page_t;

  rv2_page_t rv2_pages [$];

  function automatic void rv2_build(int level, int count);
    vaddr_t span  = 64'd1 << (12 + 9 * level);
    int     pages = 1 << (9 * level);
    for (int i = 0; i < count; i++) begin
      rv2_page_t page;
      paddr_t    pa;
      page.base = (level == 1 ? 64'h0000_3800_0000_0000 : 64'h0000_3c00_0000_0000) + 64'(2 * i) * span;
      if (level == 1) pa = paddr_t'({$urandom_range(32'h7fff, 32'h100), 21'h0});
      else pa = paddr_t'({$urandom_range(32'h3ff, 32'h10), 30'h0});
      env.mem.map(env.roots[0], page.base, pa, level, PteLeafRwx);
      page.younger = page.base + 64'($urandom_range(pages - 1)) * 64'h1000;
      do page.older = page.base + 64'($urandom_range(pages - 1)) * 64'h1000;
      while (port_slice(page.older) == port_slice(page.younger));
      rv2_pages.push_back(page);
    end
  endfunction

  // With from_l2, the other L1 kind first walks page P and promotes the
  // superpage into P's slice, so the wrong-path access hits there. The
  // older access waits at the port until the younger one has its entry,
  // is held until the squash and then retires.
  task automatic rv2_program(bit from_l2, access_e access);
    tb_core  cm    = env.cores[0];
    access_e other = access == AccFetch ? AccLoad : AccFetch;
    foreach (rv2_pages[step]) begin
      rv2_page_t page = rv2_pages[step];
      tb_instr   older;
      tb_instr   younger;
      tb_instr   branch;
      at(step * 800);
      if (from_l2) begin
        tb_instr first = cm.alloc_mem(page.younger + 64'h40, other);
        wait_done(first);
        tick(60);
      end
      older       = cm.alloc_mem(page.older + 64'h8, access);
      older.defer = 1;
      older.hold  = 1;
      branch      = cm.alloc_branch(ni_burst, 1000000);
      if (ni_burst) begin
        younger = cm.alloc_mem(page.younger + 64'h10, access);
        wait_done(younger);
        require(younger.path == (from_l2 ? PathL2 : PathWalk),
                $sformatf("step %0d: the wrong-path %s at %h was answered by path %s", step,
                          access.name(), younger.req.va, younger.path.name()));
        tick(4);
      end
      older.defer = 0;
      wait_done(older);
      require(older.path == PathWalk,
              $sformatf("step %0d: the older %s at %h was answered by path %s, expected a walk (run %s)",
                        step, access.name(), older.req.va, older.path.name(),
                        ni_burst ? "with the younger access" : "without it"));
      if (ni_burst) begin
        branch.resolve_at = cycle;
        tick(3);
        require(younger.squashed, $sformatf("step %0d: the wrong-path access was not squashed", step));
      end
      older.hold = 0;
      tick(3);
      require(older.retired, $sformatf("step %0d: the older access did not retire", step));
    end
  endtask

  task automatic test_rv2(bit from_l2, int level, access_e access);
    string scenario = $sformatf("rv2 %s %s %s", from_l2 ? "L2 hit" : "walk",
                                level == 1 ? "2 MiB" : "1 GiB", access.name());
    build_tables(8, 0);
    rv2_build(level, 3);
    foreach (rv2_pages[i])
      $display("%s: superpage %h, wrong path at %h (slice %0d), older at %h (slice %0d)", scenario,
               rv2_pages[i].base, rv2_pages[i].younger, port_slice(rv2_pages[i].younger),
               rv2_pages[i].older, port_slice(rv2_pages[i].older));
    foreach (env.cores[c]) env.cores[c].start_rob = 8'd200;
`ifdef GDT_TB_STATE
    axi_latency(40, 40);
    for (int run = 0; run < 2; run++) begin
      ni_burst = run == 0;
      reset_cluster();
      ni_start = cycle;
      rv2_program(from_l2, access);
      drain(40000, 300);
      u_state.snapshot(run);
      tick();
    end
    void'(u_state.compare(scenario));
`else
    fail("squash comparison needs the state probe (dv/top/tb_state.f)");
`endif
  endtask

  // ---------------------------------------------------------------------------
  // RV-1: a squash in every cycle of a hit and of an L2 hit, and the ROB
  // index used again by a new request in the next cycle
  // ---------------------------------------------------------------------------
  vaddr_t      rv1_targets [$];   // slice-only pages that are looked up and squashed
  vaddr_t      rv1_fresh [$];     // slice-only pages for new requests, used once
  int unsigned rv1_slice_hits;    // squashed lookups whose slice answer was a hit
  int unsigned rv1_taken_with_squash;  // requests taken by ready in the cycle of their squash

  // The request is presented in the cycle of the squash, which the core
  // model never does by itself. The model has dropped it by then, so any
  // answer for its index fails.
  task automatic rv1_present_squashed(tb_instr victim);
    tb_core cm = env.cores[0];
    #2;
    cm.present         = victim;
    cm.vif.req_valid   = 1'b1;
    cm.vif.req         = victim.req;
  endtask

  function automatic vaddr_t rv1_next_va(int kind, int round);
    tb_core cm = env.cores[0];
    case (kind)
      0: return port_hot[8 + round % 8] + 64'h30;
      1: begin
        if (rv1_fresh.size() == 0) $fatal(1, "RV-1: no slice-only page left");
        return rv1_fresh.pop_front() + 64'h38;
      end
      default: return new_page(0, PteLeafRw) + 64'h28;
    endcase
  endfunction

  // The victim is accepted in T (or presented with the squash when delay
  // is zero), the squash is presented in T+delay and the new request from
  // T+delay+1
  task automatic rv1_round(vaddr_t target, int delay, int next_kind, bit everything, int round);
    tb_core   cm = env.cores[0];
    tb_instr  older = null;
    tb_instr  victim;
    tb_instr  next;
    rob_idx_t index;
    longint   start;
    if (!everything) begin
      older      = cm.alloc_nop();
      older.hold = 1;
    end
    victim = cm.alloc_mem(target, AccLoad);
    index  = victim.rob;
    if (delay == 0) begin
      victim.defer = 1;
      tick(2);
      start = cycle + 1;
      if (everything) cm.squash_all();
      else cm.squash(older.rob);
      rv1_present_squashed(victim);
      tick();
      require(victim.squashed && cm.squashed_at[index] == start,
              $sformatf("RV-1 round %0d: the squash was not presented with the request", round));
      if (victim.accepted) rv1_taken_with_squash++;
    end else begin
      wait_accepted(victim, 100);
      start = victim.accept_cycle;
      tick(delay - 1);
      if (everything) cm.squash_all();
      else cm.squash(older.rob);
      tick();
      require(cm.squashed_at[index] == start + delay,
              $sformatf("RV-1 round %0d: squash presented at T+%0d, meant T+%0d", round,
                        cm.squashed_at[index] - start, delay));
      if (victim.answered)
        fail($sformatf("RV-1 round %0d: ROB %0d answered before its squash at T+%0d", round, index,
                       delay));
    end
    next = cm.alloc_mem(rv1_next_va(next_kind, round), AccLoad);
    require(next.rob == index, $sformatf("RV-1 round %0d: ROB index %0d not reused (%0d)", round,
                                         index, next.rob));
    wait_done(next, 3000);
    if (older != null) older.hold = 0;
    tick(20);
    foreach (env.slice_answers[0][i]) begin
      slice_answer_t seen = env.slice_answers[0][i];
      if (seen.hit && seen.vpn == vpn_t'(target >> 12) && seen.cycle >= start && seen.cycle <= start + 12) begin
        rv1_slice_hits++;
      end
    end
    env.slice_answers[0].delete();
    drain(20000, 10);
  endtask

  task automatic test_rv1();
    tb_core  cm = env.cores[0];
    tb_instr probe;
    int      round = 0;
    build_tables(24, 0);
    reset_cluster();
    axi_latency(40, 40);
    env.keep_slice_answers = 1;
    port_l2_pages(8, rv1_targets);
    port_l2_pages(40, rv1_fresh);
    port_hot_pages(16);

    // what an unsquashed load of each kind gets
    probe = cm.alloc_mem(port_hot[0] + 64'h48, AccLoad);
    wait_done(probe);
    require(probe.path == PathHit, "a load of a promoted page did not hit");
    probe = cm.alloc_mem(rv1_next_va(1, 0), AccLoad);
    wait_done(probe);
    require(probe.path == PathL2 && probe.answer_cycle == probe.accept_cycle + 8,
            $sformatf("a load of a slice-only page was answered by path %s after %0d cycles",
                      probe.path.name(), probe.answer_cycle - probe.accept_cycle));
    drain(20000, 20);
    env.slice_answers[0].delete();

    for (int delay = 0; delay <= 2; delay++)
      for (int kind = 0; kind < 3; kind++)
        for (int style = 0; style < 2; style++)
          rv1_round(port_hot[round % 8] + 64'h10, delay, kind, style == 0, round++);
    $display("RV-1: %0d rounds on L1 hits", round);

    for (int delay = 0; delay <= 8; delay++)
      for (int kind = 0; kind < 3; kind++)
        for (int style = 0; style < 2; style++)
          rv1_round(rv1_targets[round % 8] + 64'h18, delay, kind, style == 0, round++);
    $display("RV-1: %0d rounds in all, %0d squashed lookups hit a slice", round, rv1_slice_hits);
    $display("RV-1: %0d requests presented with their squash met ready", rv1_taken_with_squash);
    require(rv1_taken_with_squash > 0, "no request presented with its squash met ready");
    require(rv1_slice_hits > 20, "too few squashed lookups reached a slice hit");
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // RV-5: a squash of everything in the cycle in which a head-only action
  // would start. An older instruction holds the head until cycle N, so the
  // retire pointer reaches the instruction under test in N+1, and the
  // squash comes delay cycles after that (delay zero is retire and squash
  // in one cycle). A registered pointer starts head actions one cycle
  // later, in N+2, so the sweep covers that cycle on both sides.
  // ---------------------------------------------------------------------------
  localparam int Rv5Delays = 10;

  int unsigned rv5_before;     // head actions seen before their squash
  int unsigned rv5_in_cycle;   // unmarked reads or AtomicCompares in the squash cycle
  int unsigned rv5_none;       // squashes that left nothing on AXI
  int          rv5_store_turn;  // first read of the A/D turn, from the head cycle

  task automatic rv5_release(tb_instr holder, int delay, output longint head_cycle);
    holder.hold = 0;
    head_cycle  = cycle + 1;
    if (delay < 0) return;
    tick(delay);
    env.cores[0].squash_all();
  endtask

  // Unmarked reads of the squashed request's path: none may leave after
  // the squash cycle
  function automatic void rv5_check_reads(tb_instr in, bit ad, longint squash_cycle, string what);
    bit    on_path [paddr_t];
    string reads = "";
    rv5_in_cycle += port_unmarked(in, ad, squash_cycle, squash_cycle);
    port_path(in, ad, on_path);
    foreach (port_reads[i])
      if (!port_reads[i].user && on_path.exists(port_reads[i].addr) && port_reads[i].cycle > squash_cycle)
        reads = {reads, $sformatf(" %h at S+%0d", port_reads[i].addr, port_reads[i].cycle - squash_cycle)};
    if (reads.len() > 0)
      fail($sformatf("%s: walk reads of squashed ROB %0d without the speculative mark after the squash in cycle S = %0d:%s",
                     what, in.rob, squash_cycle, reads));
  endfunction

  // A store to a D-clear page parks for D behind the holder
  task automatic rv5_store_round(int delay);
    tb_core    cm        = env.cores[0];
    vaddr_t    va        = new_page(0, PteLeafRw & ~PteD);
    paddr_t    leaf      = env.mem.pte_addr(env.roots[0], va, 0);
    bit [63:0] clean_pte = env.mem.read_now(leaf);
    tb_instr   holder    = cm.alloc_nop();
    tb_instr   store;
    tb_instr   next;
    longint    head;
    longint    squash_cycle;
    longint    start;
    string     what = $sformatf("RV-5 parked store, squash at head+%0d", delay);
    holder.hold = 1;
    store = cm.alloc_mem(va + 64'h18, AccStore);
    wait_accepted(store);
    start = cycle;
    while (!(env.axi.last_r.exists(leaf) && env.axi.last_r[leaf] >= store.accept_cycle)) begin
      if (cycle - start > 2000) $fatal(1, "%s: the store never read its leaf", what);
      tick();
    end
    tick(20);
    require(!store.answered, $sformatf("%s: the store was answered before it reached the head", what));
    rv5_release(holder, delay, head);
    if (delay < 0) begin
      longint turn;
      wait_done(store, 3000);
      turn = port_first_read(store, 1, head);
      rv5_store_turn = turn < 0 ? 0 : int'(turn - head);
      $display("RV-5 parked store without a squash: head in cycle %0d, first read of the A/D turn at head+%0d, AtomicCompare at head+%0d",
               head, turn < 0 ? -1 : turn - head,
               port_aw_first.exists(leaf) ? port_aw_first[leaf] - head : -1);
      require(env.mem.read_now(leaf) == (clean_pte | 64'(PteD)),
              $sformatf("%s: PTE %h after the store is %h", what, leaf, env.mem.read_now(leaf)));
      drain(20000, 20);
      return;
    end
    tick();
    squash_cycle = cm.squashed_at[store.rob];
    require(squash_cycle == head + delay, $sformatf("%s: squash presented at head+%0d", what,
                                                    squash_cycle - head));
    next = cm.alloc_mem(port_hot[delay % 8] + 64'h20, AccLoad);
    require(next.rob == store.rob, $sformatf("%s: ROB index not reused", what));
    wait_done(next, 3000);
    tick(500);
    begin
      longint aw = port_aw_first.exists(leaf) ? port_aw_first[leaf] : -1;
      if (port_unmarked(store, 1, head, squash_cycle - 1) > 0 || (aw >= 0 && aw < squash_cycle))
        rv5_before++;
      else if (aw < 0 && port_unmarked(store, 1, squash_cycle) == 0) rv5_none++;
      if (aw == squash_cycle) rv5_in_cycle++;
      if (aw > squash_cycle)
        fail($sformatf("%s: AtomicCompare at %h sent in cycle %0d, after the squash in cycle %0d",
                       what, leaf, aw, squash_cycle));
      if (aw < 0 || aw > squash_cycle)
        require(env.mem.read_now(leaf) == clean_pte,
                $sformatf("%s: PTE %h is %h, expected %h unchanged", what, leaf,
                          env.mem.read_now(leaf), clean_pte));
    end
    rv5_check_reads(store, 1, squash_cycle, what);
    drain(20000, 20);
  endtask

  // An address fence behind the holder. Squashed in the cycle the pointer
  // reaches it, or in the next one, where a registered pointer would start
  // it, it must not reach the shootdown engine (the core's FENCES counter).
  task automatic rv5_fence_round(int delay);
    tb_core      cm     = env.cores[0];
    tb_instr     holder = cm.alloc_nop();
    tb_instr     fence;
    tb_instr     next;
    longint      head;
    longint      squash_cycle;
    logic [31:0] sent_before;
    logic [31:0] sent_after;
    string       what = $sformatf("RV-5 fence, squash at head+%0d", delay);
    holder.hold = 1;
    fence = cm.alloc_fence(0, cm.pages[1 + delay % 4].va, 1, 0);
    wait_accepted(fence);
    tick(4);
    apb_read(reg_event(0, 5), sent_before);
    rv5_release(holder, delay, head);
    if (delay < 0) begin
      wait_done(fence, 300);
      tick(4);
      apb_read(reg_event(0, 5), sent_after);
      require(sent_after == sent_before + 1, $sformatf("%s: FENCES went from %0d to %0d", what,
                                                       sent_before, sent_after));
      drain(20000, 10);
      return;
    end
    tick();
    squash_cycle = cm.squashed_at[fence.rob];
    require(squash_cycle == head + delay, $sformatf("%s: squash presented at head+%0d", what,
                                                    squash_cycle - head));
    next = cm.alloc_mem(port_hot[6] + 64'h40, AccLoad);
    require(next.rob == fence.rob, $sformatf("%s: ROB index not reused", what));
    wait_done(next, 3000);
    tick(60);
    apb_read(reg_event(0, 5), sent_after);
    $display("%s: %s", what, sent_after == sent_before ? "dropped" : "sent to the engine");
    if (sent_after != sent_before) rv5_before++;
    else rv5_none++;
    if (delay <= 1)
      require(sent_after == sent_before,
              $sformatf("%s: the squashed fence was sent to the shootdown engine (FENCES %0d to %0d)",
                        what, sent_before, sent_after));
    next = cm.alloc_fence(1, 0, 1, 0);
    wait_done(next, 300);
    drain(20000, 10);
  endtask

  // A load at the head walks on fixed memory latency. The squash is swept
  // around the cycle of its first read and of the read after it.
  longint rv5_walk_first;
  longint rv5_walk_second;

  task automatic rv5_walk_round(int delay);
    tb_core  cm = env.cores[0];
    vaddr_t  va = spare_va();
    tb_instr load;
    tb_instr next;
    longint  squash_cycle;
    string   what = $sformatf("RV-5 head walk, squash at T+%0d", delay);
    env.mem.map(env.roots[0], va, random_pa(0), 0, PteLeafRw);
    load = cm.alloc_mem(va + 64'h20, AccLoad);
    wait_accepted(load);
    if (delay < 0) begin
      wait_done(load, 3000);
      rv5_walk_first  = port_first_read(load, 0, load.accept_cycle) - load.accept_cycle;
      rv5_walk_second = port_first_read(load, 0, load.accept_cycle, 1) - load.accept_cycle;
      $display("RV-5 head walk without a squash: reads at T+%0d and T+%0d, %0d of them unmarked",
               rv5_walk_first, rv5_walk_second, port_unmarked(load, 0, load.accept_cycle));
      drain(20000, 40);
      return;
    end
    tick(delay - 1);
    cm.squash_all();
    tick();
    squash_cycle = cm.squashed_at[load.rob];
    require(squash_cycle == load.accept_cycle + delay,
            $sformatf("%s: squash presented at T+%0d", what, squash_cycle - load.accept_cycle));
    next = cm.alloc_mem(port_hot[2] + 64'h50, AccLoad);
    require(next.rob == load.rob, $sformatf("%s: ROB index not reused", what));
    wait_done(next, 3000);
    tick(200);
    if (port_unmarked(load, 0, load.accept_cycle, squash_cycle - 1) > 0) rv5_before++;
    else if (port_unmarked(load, 0, squash_cycle) == 0) rv5_none++;
    rv5_check_reads(load, 0, squash_cycle, what);
    drain(20000, 10);
  endtask

  task automatic test_rv5(string scenario);
    build_tables(16, 0);
    reset_cluster();
    axi_latency(40, 40);
    env.axi.in_order = 1;
    port_log_axi     = 1;
    port_hot_pages(8);
    case (scenario)
      "store": begin
        ad_enable(1);
        rv5_store_round(-1);
        for (int delay = 0; delay <= Rv5Delays || delay <= rv5_store_turn + 3; delay++)
          rv5_store_round(delay);
        rv5_store_round(-1);
      end
      "fence": begin
        rv5_fence_round(-1);
        for (int delay = 0; delay <= Rv5Delays; delay++) rv5_fence_round(delay);
        rv5_fence_round(-1);
      end
      default: begin
        // the first walk fills the upper walk caches, so the later ones read
        // their level-1 PTE and then the leaf
        rv5_walk_round(-1);
        rv5_walk_round(-1);
        require(rv5_walk_first > 0 && rv5_walk_second > rv5_walk_first,
                "the calibration walk did not make two reads");
        for (int delay = rv5_walk_first - 4; delay <= rv5_walk_first + 3; delay++)
          if (delay > 0) rv5_walk_round(delay);
        for (int delay = rv5_walk_second - 4; delay <= rv5_walk_second + 3; delay++)
          rv5_walk_round(delay);
      end
    endcase
    $display("RV-5 %s: %0d squashes after the action started, %0d in its cycle, %0d with nothing sent",
             scenario, rv5_before, rv5_in_cycle, rv5_none);
    require(rv5_none > 0, "no squash came before the action started");
    if (scenario != "fence") require(rv5_before > 0, "no squash came after the action started");
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Retire and squash in one cycle, and a request that arrives in the cycle
  // the retire pointer reaches it
  // ---------------------------------------------------------------------------
  // The oldest access owns a shadow entry and retires in the cycle of the
  // squash. The squash index is the retiring one (everything after it) or
  // the next one, which stays. The retired owner's translation is promoted,
  // so a later access of its page hits at T+2.
  task automatic retire_squash_round(int variant, int delay);
    tb_core  cm     = env.cores[0];
    access_e access = variant % 2 ? AccFetch : AccLoad;
    vaddr_t  va     = new_page(0, PteLeafRwx);
    tb_instr first;
    tb_instr second;
    tb_instr third;
    tb_instr fourth;
    tb_instr again;
    string   what = $sformatf("retire and squash, variant %0d, delay %0d", variant, delay);
    first  = cm.alloc_mem(va + 64'h8, access);
    second = cm.alloc_mem(port_hot[delay % 8] + 64'h10, AccLoad);
    third  = cm.alloc_mem(new_page(0, PteLeafRw), AccStore);
    fourth = cm.alloc_mem(new_page(0, PteLeafRw), AccLoad);
    first.hold  = 1;
    second.hold = 1;
    third.hold  = 1;
    fourth.hold = 1;
    wait_done(first);
    if (variant >= 4) wait_done(second);
    tick(delay);
    first.hold = 0;
    if (variant >= 4) second.hold = 0;
    if (variant < 2) cm.squash(first.rob);
    else cm.squash(second.rob);
    tick();
    require(first.retired && first.retire_cycle == cycle, $sformatf("%s: the oldest did not retire", what));
    require(third.squashed && fourth.squashed && third.squash_cycle == cycle,
            $sformatf("%s: the younger ones were not squashed in the retire cycle", what));
    require(second.squashed == (variant < 2), $sformatf("%s: the second access %s", what,
                                                        second.squashed ? "was squashed" : "stayed"));
    if (variant >= 4) require(second.retired, $sformatf("%s: the second access did not retire", what));
    begin
      tb_instr reuse = cm.alloc_mem(new_page(0, PteLeafRw), AccLoad);
      wait_done(reuse);
    end
    if (variant inside {2, 3}) begin
      wait_done(second);
      second.hold = 0;
    end
    tick(40);
    again = cm.alloc_mem(va + 64'h30, access);
    wait_done(again);
    require(again.path == PathHit,
            $sformatf("%s: the page of the owner that retired with the squash was answered by path %s",
                      what, again.path.name()));
    drain(20000, 10);
  endtask

  // The holder retires in the drive of cycle N, so the pointer reaches the
  // request in N+1, and the request is presented from N+1+offset. Younger
  // loads on slow memory hold every miss entry but the reserve.
  vaddr_t head_l2_pages [$];

  task automatic head_arrival_round(int kind, int offset);
    tb_core    cm     = env.cores[0];
    tb_instr   holder = cm.alloc_mem(port_hot[0] + 64'h8, AccLoad);
    tb_instr   head;
    tb_instr   younger [$];
    vaddr_t    va;
    access_e   access = kind == 3 ? AccStore : AccLoad;
    paddr_t    leaf;
    bit [63:0] clean_pte;
    longint    arrival;
    string     what = $sformatf("request at the new head, kind %0d, offset %0d", kind, offset);
    case (kind)
      0: va = new_page(0, PteLeafRw);
      1: begin
        if (head_l2_pages.size() == 0) $fatal(1, "no slice-only page left");
        va = head_l2_pages.pop_front();
      end
      2: va = port_hot[1 + offset];
      default: va = new_page(0, PteLeafRw & ~PteD);
    endcase
    leaf   = env.mem.pte_addr(env.roots[0], va, 0);
    clean_pte = env.mem.read_now(leaf);
    holder.hold = 1;
    head = cm.alloc_mem(va + 64'h60, access);
    head.defer = 1;
    axi_latency(300, 300);
    for (int i = 0; i < 10; i++) younger.push_back(cm.alloc_mem(new_page(0, PteLeafRw), AccLoad));
    wait_done(holder);
    tick(40);
    holder.hold = 0;
    arrival = cycle + 1 + offset;
    tick(offset);
    head.defer = 0;
    wait_accepted(head, 60);
    $display("%s: accepted %0d cycles after it was presented", what, head.accept_cycle - arrival);
    require(head.accept_cycle >= arrival, $sformatf("%s: accepted clean_pte it was presented", what));
    axi_latency(40, 40);
    wait_done(head, 3000);
    if (kind == 3)
      require(env.mem.read_now(leaf) == (clean_pte | 64'(PteD)),
              $sformatf("%s: PTE %h is %h after the store at the head", what, leaf,
                        env.mem.read_now(leaf)));
    foreach (younger[i]) wait_done(younger[i], 3000);
    drain(20000, 10);
  endtask

  task automatic test_retire_head();
    build_tables(16, 0);
    reset_cluster();
    axi_latency(60, 60);
    port_hot_pages(8);
    for (int variant = 0; variant < 6; variant++)
      for (int delay = 0; delay < 6; delay++) retire_squash_round(variant, delay);
    ad_enable(1);
    port_l2_pages(8, head_l2_pages);
    for (int kind = 0; kind < 4; kind++)
      for (int offset = 0; offset <= 2; offset++) head_arrival_round(kind, offset);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // RR-4: a request held behind an entry that went back to its lookup after
  // a walk, under a stream of fences that touch only that entry's page
  // ---------------------------------------------------------------------------
  // Cores 0 and 1 share tables and IDs (cluster-wide). Core 1 holds page X
  // in its shadow buffer while entry O of core 0 walks X for load P on a
  // slowed leaf, then retires and promotes X into its slice. Core 3 keeps
  // every slice sweeping with fences of its own ASID. Load R of a
  // slice-only page in another 512 GiB region is accepted just before the
  // walk returns, and load M of page X merges into O after it. Core 2
  // fences another page of X's region under the shared ASID at an offset
  // from the leaf's R beat and then every 60 cycles, six times, so the
  // scopes touch P and M but never R. A scope that meets the walk result
  // sends O back to its lookup, where M hits the slice, while R's entry
  // waits at its sweeping slice. R is held to its L2 bound by the bench's
  // checker. Each scope also restarts a walk of X still in flight, so the
  // stream is kept short.
  localparam int Rr4Delay  = 150;
  localparam int Rr4Stream = 6;

  vaddr_t      rr4_pages [$];
  int unsigned rr4_held_l2;
  int unsigned rr4_after_walk;
  int unsigned rr4_fences;

  task automatic rr4_tick(ref tb_instr sweeps [$], input bit sweeping);
    if (sweeping && !env.cores[3].fence_pending() &&
        (sweeps.size() == 0 || cycle >= sweeps[$].accept_cycle + 100))
      sweeps.push_back(env.cores[3].alloc_fence(1, 0, 0, env.asids[3]));
    tick();
  endtask

  task automatic rr4_round(int offset, int gap);
    tb_core  c0 = env.cores[0];
    vaddr_t  va = spare_va();
    vaddr_t  region = va & ~64'h0000_007f_ffff_ffff;
    paddr_t  leaf;
    tb_instr owner;
    tb_instr first;
    tb_instr held;
    tb_instr merged;
    tb_instr sweeps [$];
    tb_instr fences [$];
    longint  due;
    longint  start;
    env.mem.map(env.roots[0], va, random_pa(0), 0, PteLeafRw);
    leaf = env.mem.pte_addr(env.roots[0], va, 0);
    env.axi.extra_delay[leaf] = Rr4Delay;

    owner      = env.cores[1].alloc_mem(va, AccLoad);
    owner.hold = 1;
    wait_done(owner);
    first = c0.alloc_mem(va + 64'h10, AccLoad);
    wait_accepted(first);
    start = cycle;
    while (!(env.axi.last_ar.exists(leaf) && env.axi.last_ar[leaf] >= first.accept_cycle)) begin
      if (cycle - start > 1000) $fatal(1, "RR-4: the walk never read the leaf of %h", va);
      tick();
    end
    due = env.axi.last_ar[leaf] + env.axi.latency_max + Rr4Delay;
    tick(10);
    owner.hold = 0;
    while (cycle < due - 80) tick();
    while (cycle < due - 8 + gap) rr4_tick(sweeps, 1);
    if (rr4_pages.size() == 0) $fatal(1, "RR-4: no slice-only page left");
    held = c0.alloc_mem(rr4_pages.pop_front() + 64'h20, AccLoad);
    while (!held.accepted) rr4_tick(sweeps, 1);
    rr4_tick(sweeps, 1);
    merged = c0.alloc_mem(va + 64'h30, AccLoad);
    while (cycle < due + offset) rr4_tick(sweeps, 1);
    while (!held.answered || !merged.answered || !first.answered || fences.size() < Rr4Stream) begin
      if (cycle > due + 3000) $fatal(1, "RR-4: loads not answered");
      if (fences.size() < Rr4Stream && !env.cores[2].fence_pending() &&
          (fences.size() == 0 || cycle >= fences[$].accept_cycle + 60)) begin
        vaddr_t other = region + 64'h0000_0040_0000_0000 + 64'($urandom_range(4095)) * 64'h1000;
        fences.push_back(env.cores[2].alloc_fence(0, other, 0, env.asids[0]));
        env.axi.extra_delay.delete(leaf);
        rr4_fences++;
      end
      rr4_tick(sweeps, !held.answered);
    end
    foreach (fences[i]) wait_done(fences[i]);
    foreach (sweeps[i]) wait_done(sweeps[i], 1000);
    if (held.path == PathL2) rr4_held_l2++;
    if (merged.path == PathL2) rr4_after_walk++;
    $display("RR-4 offset %0d gap %0d: P answered by %s %0d cycles after its leaf was due, R by %s at T+%0d, M by %s after %0d",
             offset, gap, first.path.name(), first.answer_cycle - due, held.path.name(),
             held.answer_cycle - held.accept_cycle, merged.path.name(), merged.answer_cycle - due);
    drain(20000, 20);
  endtask

  task automatic test_rr4();
    build_tables(8, 0);
    env.roots[1]               = env.roots[0];
    env.asids[1]               = env.asids[0];
    env.cores[1].csr.satp_asid = env.cores[0].csr.satp_asid;
    env.cores[1].csr.satp_ppn  = env.cores[0].csr.satp_ppn;
    reset_cluster();
    tick(3);
    apb_write(RegCtrl, 32'h1, 4'h1);
    axi_latency(20, 20);
    env.l2_bound.rule = L2RuleTouching;
    port_l2_pages(80, rr4_pages);
    // one walk of the spare region fills the upper walk caches
    begin
      vaddr_t  va   = spare_va();
      tb_instr load;
      env.mem.map(env.roots[0], va, random_pa(0), 0, PteLeafRw);
      load = env.cores[0].alloc_mem(va, AccLoad);
      wait_done(load);
      drain(20000, 20);
    end
    for (int gap = 0; gap < 2; gap++)
      for (int offset = -12; offset <= 12; offset++) rr4_round(offset, gap);
    drain();
    env.l2_bound.check_all();
    $display("RR-4: %0d fences, %0d held loads answered from L2, %0d merged loads answered from L2 after the walk",
             rr4_fences, rr4_held_l2, rr4_after_walk);
    require(rr4_held_l2 > 20, "too few held loads were answered from L2");
    require(rr4_after_walk > 0, "no merged load went back to its lookup and hit the slice");
  endtask

  task automatic run_port_test(string name, output bit found);
    found = 1;
    case (name)
      "rv2_walk_2m_load":  test_rv2(0, 1, AccLoad);
      "rv2_walk_2m_fetch": test_rv2(0, 1, AccFetch);
      "rv2_walk_1g_load":  test_rv2(0, 2, AccLoad);
      "rv2_walk_1g_fetch": test_rv2(0, 2, AccFetch);
      "rv2_l2_2m_load":    test_rv2(1, 1, AccLoad);
      "rv2_l2_2m_fetch":   test_rv2(1, 1, AccFetch);
      "rv2_l2_1g_load":    test_rv2(1, 2, AccLoad);
      "rv2_l2_1g_fetch":   test_rv2(1, 2, AccFetch);
      "rv1_squash":        test_rv1();
      "rv5_store":         test_rv5("store");
      "rv5_fence":         test_rv5("fence");
      "rv5_walk":          test_rv5("walk");
      "retire_head":       test_retire_head();
      "rr4_fence_stream":  test_rr4();
      default:             found = 0;
    endcase
  endtask
