// Cluster tests of L2 answers after a walk and in acceptance order, and of fences on 512 GiB guest pages

  // ---------------------------------------------------------------------------
  // L2 answers timed from the end of a walk
  // ---------------------------------------------------------------------------
  // Cores 0 and 1 share one table and one ASID, with the IDs declared
  // cluster-wide. Core 1 walks a page and holds its instruction, so the
  // translation waits in its shadow buffer. Core 0 then misses the page in
  // every array and walks, with its leaf read slowed, and core 1 retires
  // meanwhile and promotes the page into the slice. Core 2 fences another
  // page of the same 512 GiB region under the shared ASID, at an offset from
  // the leaf's R beat. A scope that reaches core 0 as the walk result arrives,
  // or while the result waits for the refill lane, sends the miss entry back
  // to its lookup, which now hits the slice.
  localparam int AfterWalkDelay = 150;

  int unsigned after_walk_built;
  int unsigned after_walk_fenced;
  int unsigned after_walk_walked;

  // First lookup after a cycle by the miss entry of core 0 whose slice hit
  // answered a load, from the slice probe
  function automatic longint lookup_after(tb_instr in, longint from);
    vpn_t vpn   = in.req.va[49:12];
    int   entry = -1;
    foreach (env.l2_bound.seen[0][i])
      if (env.l2_bound.seen[0][i].hit && env.l2_bound.seen[0][i].vpn == vpn &&
          env.l2_bound.seen[0][i].cycle == in.answer_cycle - 1)
        entry = env.l2_bound.seen[0][i].entry;
    foreach (env.l2_bound.presented[0][i])
      if (env.l2_bound.presented[0][i].entry == entry && env.l2_bound.presented[0][i].vpn == vpn &&
          env.l2_bound.presented[0][i].cycle > from)
        return env.l2_bound.presented[0][i].cycle;
    return -1;
  endfunction

  // An L2 answer of a load whose walk returned while it waited comes at
  // 8 + 2k from two cycles before its next lookup and within the bound from
  // there. Its n counts the other loads of the round accepted before it and
  // still open then, and its c the fence if it was still in flight.
  function automatic void after_walk_judge(tb_instr in, tb_instr loads [$], tb_instr fence,
                                           paddr_t leaf, string what);
    longint returned = env.axi.last_r.exists(leaf) ? env.axi.last_r[leaf] : -1;
    longint again;
    longint start;
    longint bound;
    int     n = 0;
    int     c;
    if (in.path != PathL2 || returned < in.accept_cycle || returned > in.answer_cycle) return;
    again = lookup_after(in, returned);
    if (again < 0 || again >= in.answer_cycle) begin
      fail($sformatf("%s: ROB %0d answered from L2 at %0d with no lookup after the walk returned at %0d",
                     what, in.rob, in.answer_cycle, returned));
      return;
    end
    start = again - 2;
    foreach (loads[j])
      if (loads[j] != in && loads[j].accept_cycle < in.accept_cycle && env.l2_bound.open_at(loads[j], start))
        n++;
    c = fence.accept_cycle <= in.answer_cycle && (!fence.answered || fence.answer_cycle >= start);
    bound = tb_l2_bound::limit(L2RuleTouching, start, n, c);
    after_walk_built++;
    $display("%s: ROB %0d accepted at %0d, walk returned at %0d, answered from L2 at T+%0d (T %0d, n %0d, c %0d, bound T+%0d)",
             what, in.rob, in.accept_cycle, returned, in.answer_cycle - start, start, n, c,
             bound - start);
    if (in.answer_cycle - start < 8 || (in.answer_cycle - start) % 2 != 0)
      fail($sformatf("%s: ROB %0d answered from L2 %0d cycles after T %0d, not 8 + 2k", what, in.rob,
                     in.answer_cycle - start, start));
    if (in.answer_cycle > bound)
      fail($sformatf("%s: ROB %0d accepted at %0d, walk returned at %0d, T %0d, n %0d, c %0d, answered from L2 at %0d, bound %0d",
                     what, in.rob, in.accept_cycle, returned, start, n, c, in.answer_cycle, bound));
  endfunction

  task automatic after_walk_round(int offset, int waiters);
    vaddr_t  va    = spare_va();
    vaddr_t  other = spare_va();
    paddr_t  pa    = random_pa(0);
    paddr_t  leaf;
    tb_instr owner;
    tb_instr loads [$];
    tb_instr fence;
    longint  start;
    longint  due;
    string   what;
    what = $sformatf("after walk, %0d loads, fence at offset %0d", waiters, offset);
    env.mem.map(env.roots[0], va, pa, 0, PteLeafRw);
    leaf = env.mem.pte_addr(env.roots[0], va, 0);

    owner      = env.cores[1].alloc_mem(va, AccLoad);
    owner.hold = 1;
    wait_done(owner);

    env.axi.extra_delay[leaf] = AfterWalkDelay;
    for (int i = 0; i < waiters; i++)
      loads.push_back(env.cores[0].alloc_mem(va + 64'(8 * (i + 1)), AccLoad));
    wait_accepted(loads[0]);
    start = cycle;
    while (!(env.axi.last_ar.exists(leaf) && env.axi.last_ar[leaf] >= loads[0].accept_cycle)) begin
      if (cycle - start > 1000) $fatal(1, "%s: core 0 never read the leaf of %h", what, va);
      tick();
    end
    due = env.axi.last_ar[leaf] + env.axi.latency_max + AfterWalkDelay;
    tick(10);
    owner.hold = 0;
    while (cycle < due + offset) tick();
    fence = env.cores[2].alloc_fence(0, other, 0, env.asids[0]);

    foreach (loads[i]) wait_done(loads[i]);
    wait_done(fence);
    env.axi.extra_delay.delete(leaf);
    foreach (loads[i]) begin
      expect_pa(0, loads[i], pa, 0, what);
      if (loads[i].path == PathWalk) after_walk_walked++;
      after_walk_judge(loads[i], loads, fence, leaf, what);
    end
    if (fence.accept_cycle < loads[0].answer_cycle) after_walk_fenced++;
    drain(20000, 40);
  endtask

  task automatic test_l2_after_walk();
    int unsigned bench_before;
    build_tables(8, 0);
    env.roots[1]               = env.roots[0];
    env.asids[1]               = env.asids[0];
    env.cores[1].csr.satp_asid = env.cores[0].csr.satp_asid;
    env.cores[1].csr.satp_ppn  = env.cores[0].csr.satp_ppn;
    env.cores[1].pages         = env.cores[0].pages;
    reset_cluster();
    tick(3);
    apb_write(RegCtrl, 32'h1, 4'h1);
    axi_latency(20, 20);
    tick(4);
    bench_before = env.l2_bound.after_walk;

    for (int waiters = 1; waiters <= 4; waiters += 3)
      for (int offset = -24; offset <= 12; offset++) after_walk_round(offset, waiters);
    drain();
    env.l2_bound.check_all();
    $display("after walk: %0d loads answered from L2 after their walk returned, %0d by the bench; %0d walk answers; %0d rounds fenced before the first answer",
             after_walk_built, env.l2_bound.after_walk - bench_before, after_walk_walked,
             after_walk_fenced);
    require(after_walk_built > 0, "no L2 answer followed a walk of its own request");
    require(env.l2_bound.after_walk > bench_before, "the bench timed no L2 answer from after a walk");
    require(after_walk_walked > 0, "no load was answered by its walk");
  endtask

  // ---------------------------------------------------------------------------
  // Lookups accepted out of program order under fence streams
  // ---------------------------------------------------------------------------
  // Core 0 holds back an older load while younger loads of its own are
  // accepted, then presents it, so its lookup queues behind theirs. Every
  // page is held by the slices but not by core 0's L1. Core 3 keeps the
  // slices sweeping with fences of its own ASID, which touch no load of core
  // 0, and core 2 sends address fences into core 0's 512 GiB region under
  // core 0's ASID, which touch every load and remove none of its pages. In
  // the last two passes up to seven younger loads go first, a sweep starts
  // just before each round and core 1 (and core 2 while it sends no fences)
  // loads pages of its own from the slices, so the windows of a sweep are
  // shared.
  int          order_sweep_gap;
  int          order_touch_gap;
  longint      order_sweep_next;
  longint      order_touch_next;
  tb_instr     order_touching [$];
  int          order_next_page;
  int unsigned order_built;
  int unsigned order_swept;
  int unsigned order_touched;
  int unsigned order_past_program;
  longint      order_margin = -1000000;
  longint      order_program_margin = -1000000;
  bit          order_sync;

  task automatic order_tick(int cycles = 1);
    repeat (cycles) begin
      if (order_sweep_gap > 0 && cycle >= order_sweep_next && !env.cores[3].fence_pending()) begin
        void'(env.cores[3].alloc_fence(1, 0, 0, env.asids[3]));
        order_sweep_next = cycle + order_sweep_gap;
      end
      if (order_touch_gap > 0 && cycle >= order_touch_next && !env.cores[2].fence_pending()) begin
        vaddr_t va = 64'h0000_2000_8000_0000 + 64'($urandom_range(4095)) * 64'h1000;
        order_touching.push_back(env.cores[2].alloc_fence(0, va, 0, env.asids[0]));
        order_touch_next = cycle + $urandom_range(order_touch_gap, order_touch_gap / 2);
      end
      tick();
    end
  endtask

  task automatic order_wait(tb_instr in, bit answer);
    longint start = cycle;
    while (answer ? !in.answered : !in.accepted) begin
      if (in.squashed) $fatal(1, "l2 order: ROB %0d was squashed", in.rob);
      if (cycle - start > 3000)
        $fatal(1, "l2 order: ROB %0d va %h not %s within 3000 cycles", in.rob, in.req.va,
               answer ? "answered" : "accepted");
      order_tick();
    end
  endtask

  task automatic order_idle();
    longint start = cycle;
    while (!env.cores[0].idle()) begin
      if (cycle - start > 3000) $fatal(1, "l2 order: core 0 still busy after 3000 cycles");
      order_tick();
    end
    order_tick(20);
  endtask

  // Every page of cores 0 to 2 once, so the slices hold all of them and
  // the DTLBs only the last ones
  task automatic order_warm();
    longint start = cycle;
    for (int c = 1; c < 3; c++) env.cores[c].random_on = 0;
    while (!env.cores[1].idle() || !env.cores[2].idle()) begin
      if (cycle - start > 3000) $fatal(1, "l2 order: cores 1 and 2 still busy after 3000 cycles");
      order_tick();
    end
    for (int i = 0; i < env.cores[0].pages.size(); i += 8) begin
      tb_instr last [3];
      for (int c = 0; c < 3; c++)
        for (int j = 0; j < 8; j++) last[c] = env.cores[c].alloc_mem(env.cores[c].pages[i + j].va, AccLoad);
      for (int c = 0; c < 3; c++) order_wait(last[c], 1);
    end
    order_idle();
    order_next_page = 0;
  endtask

  // The older load, when the slice answered it behind a younger load
  // accepted earlier, against the bound with n in acceptance order
  function automatic void order_judge(tb_instr older, tb_instr young [$]);
    vpn_t   vpn = older.req.va[49:12];
    int     n   = 0;
    int     c   = 0;
    longint start;
    longint bound;
    longint program_bound;
    if (older.path != PathL2) return;
    foreach (young[i])
      if (young[i].accept_cycle < older.accept_cycle && young[i].missed &&
          (!young[i].answered || young[i].answer_cycle > older.accept_cycle))
        n++;
    if (n == 0) return;
    order_built++;
    start = env.l2_bound.start_of(0, older);
    foreach (order_touching[i]) begin
      tb_instr f = order_touching[i];
      if (f.accepted && f.accept_cycle <= older.answer_cycle && (!f.answered || f.answer_cycle >= start)) c++;
    end
    if (c > 0) order_touched++;
    if (env.vpn_slice[0].exists(vpn) &&
        env.l2_bound.swept(env.vpn_slice[0][vpn], older.accept_cycle, older.answer_cycle))
      order_swept++;
    bound         = tb_l2_bound::limit(L2RuleTouching, start, n, c);
    program_bound = tb_l2_bound::limit(L2RuleTouching, start, 0, c);
    if (older.answer_cycle - bound > order_margin) order_margin = older.answer_cycle - bound;
    if (older.answer_cycle - program_bound > order_program_margin)
      order_program_margin = older.answer_cycle - program_bound;
    if (older.answer_cycle > program_bound) order_past_program++;
    if (older.answer_cycle > bound)
      fail($sformatf("l2 order: ROB %0d va %h accepted at %0d behind %0d younger loads, T %0d, c %0d, answered from L2 at %0d, bound %0d",
                     older.rob, older.req.va, older.accept_cycle, n, start, c, older.answer_cycle, bound));
  endfunction

  // A held nop keeps the loads away from the retire pointer, so the core
  // may present the younger ones first
  task automatic order_round(int younger, int delay);
    tb_core  cm   = env.cores[0];
    tb_instr head = cm.alloc_nop();
    tb_instr older;
    tb_instr young [$];
    if (order_sync) begin
      tb_instr sweep = env.cores[3].alloc_fence(1, 0, 0, env.asids[3]);
      order_wait(sweep, 0);
      order_tick(10);
    end
    head.hold   = 1;
    older       = cm.alloc_mem(cm.pages[order_next_page++].va + 64'h10, AccLoad);
    older.defer = 1;
    for (int i = 0; i < younger; i++)
      young.push_back(cm.alloc_mem(cm.pages[order_next_page++].va + 64'h18, AccLoad));
    foreach (young[i]) order_wait(young[i], 0);
    order_tick(delay);
    older.defer = 0;
    order_wait(older, 1);
    foreach (young[i]) order_wait(young[i], 1);
    head.hold = 0;
    order_idle();
    order_judge(older, young);
  endtask

  task automatic test_l2_order();
    int     sweep_gaps [5] = '{250, 120, 400, 0, 0};
    int     touch_gaps [5] = '{60, 0, 35, 0, 60};
    int     fewest [5] = '{1, 1, 1, 5, 5};
    int     most [5] = '{3, 3, 3, 7, 7};
    int     delays [10] = '{0, 1, 2, 3, 5, 8, 12, 16, 24, 32};
    int unsigned bench_before;
    env.setup_contexts();
    for (int c = 0; c < 3; c++)
      for (int i = 0; i < 200; i++) env.cores[c].pages.push_back('{new_page(c, PteLeafRw), 0});
    for (int c = 1; c < 3; c++) begin
      tb_core cm = env.cores[c];
      cm.store_pct   = 0;
      cm.fetch_pct   = 0;
      cm.machine_pct = 0;
      cm.user_pct    = 0;
      cm.odd_va_pct  = 0;
      cm.branch_pct  = 2;
      cm.nop_pct     = 5;
      cm.trap_pct    = 0;
      cm.page_window = 200;
    end
    reset_cluster();
    axi_latency(30, 50);
    tick(4);
    bench_before = env.l2_bound.out_of_order;

    foreach (sweep_gaps[pass]) begin
      order_sweep_gap = 0;
      order_touch_gap = 0;
      order_warm();
      order_sweep_gap  = sweep_gaps[pass];
      order_touch_gap  = touch_gaps[pass];
      order_sweep_next = cycle;
      order_touch_next = cycle + 7;
      env.cores[1].random_on = pass >= 3;
      env.cores[2].random_on = pass == 3;
      order_sync             = pass >= 3;
      for (int younger = fewest[pass]; younger <= most[pass]; younger++)
        for (int d = 0; d < $size(delays); d += pass >= 3 ? 2 : 1) order_round(younger, delays[d]);
    end
    order_sweep_gap = 0;
    order_touch_gap = 0;
    drain();
    env.l2_bound.check_all();
    $display("l2 order: %0d older loads answered from L2 behind younger loads accepted earlier (%0d by the bench), %0d of them during a sweep of their slice, %0d with a touching fence in flight, %0d past the bound with n counted in program order (closest %0d cycles); closest to the bound %0d cycles",
             order_built, env.l2_bound.out_of_order - bench_before, order_swept, order_touched,
             order_past_program, order_program_margin, order_margin);
    require(order_built >= 20, "too few older loads were answered from L2 behind younger ones");
    require(env.l2_bound.out_of_order > bench_before, "the bench saw no L2 answer behind a younger request");
    require(order_swept > 0, "no older load waited at a sweeping slice");
    require(order_touched > 0, "no older load waited under a touching fence");
  endtask

  // ---------------------------------------------------------------------------
  // Fences on a 512 GiB guest page
  // ---------------------------------------------------------------------------
  // A guest page whose VS-stage and G-stage leaves are both at level 3, or a
  // level-3 G-stage leaf under vsatp Bare, is never cached, so every access
  // walks. Each round loads two 1 GiB parts of such a page on core 0 and
  // starts a load of a third part on core 1 whose last read is slowed. At an
  // offset from that read one leaf moves and a fence names a fourth part of
  // the page. After the acknowledgment, loads on three cores must walk and
  // get the new translation.
  // Packed, because Verilator faults on a constant array of unpacked structs
  typedef struct packed {
    bit      vs_bare;
    bit      move_g;
    access_e access;
    bit      rs1_zero;
    bit      rs2_zero;
    int      fencer;
  } huge_form_t;

  localparam int HugeForms = 10;
  localparam huge_form_t HugeFormList [HugeForms] = '{
    '{0, 0, AccHfenceVvma, 0, 0, 2}, '{0, 0, AccHfenceVvma, 0, 1, 0},
    '{0, 0, AccHfenceVvma, 1, 0, 2}, '{0, 0, AccHinvalVvma, 0, 1, 2},
    '{0, 1, AccHfenceGvma, 0, 0, 2}, '{0, 1, AccHfenceGvma, 0, 1, 0},
    '{0, 1, AccHfenceGvma, 1, 0, 2}, '{0, 1, AccHinvalGvma, 0, 0, 2},
    '{1, 1, AccHfenceGvma, 0, 0, 2}, '{1, 1, AccHfenceGvma, 1, 1, 0}
  };
  localparam int HugeDelay = 80;

  int unsigned huge_old_in_flight;
  int unsigned huge_after;

  function automatic vaddr_t huge_va(guest_case gc, int part, vaddr_t offset);
    return (gc.va & ~vaddr_t'(page_mask(3))) | (vaddr_t'(part) << 30) | offset;
  endfunction

  function automatic guest_pa_t huge_gpa(guest_case gc, int part, vaddr_t offset);
    return (gc.gpa & ~page_mask(3)) | (guest_pa_t'(part) << 30) | guest_pa_t'(offset);
  endfunction

  function automatic core_req_t huge_req(vaddr_t va);
    core_req_t req = '0;
    req.va     = va;
    req.virt   = 1;
    req.priv   = PrivS;
    req.access = AccLoad;
    return req;
  endfunction

  // The leaf moves to a new 512 GiB host page, through a new GPA region when
  // the VS-stage leaf moves
  function automatic void huge_move(guest_case gc, bit move_g);
    paddr_t old_pa = ref_translate(env.mem, huge_req(gc.va), gc.csr, env.mem.version).pa;
    paddr_t hpa;
    do hpa = data_hpa(3); while (hpa[55:39] == old_pa[55:39]);
    if (move_g) begin
      env.mem.write(gc.space.g_leaf(gc.gpa), {10'b0, 44'(hpa >> 12), 2'b0, GuestLeafFlags});
    end else begin
      guest_pa_t base = gc.space.fresh_gpa() & ~page_mask(3);
      gc.space.map_g(base, hpa, 3, GuestLeafFlags);
      env.mem.write(gc.space.vs_pte(gc.va, 3), {10'b0, 44'(base >> 12), 2'b0, VsLeafFlags});
    end
  endfunction

  // The fence that orders the move, the SFENCE.INVAL.IR after a HINVAL form
  function automatic tb_instr huge_fence(guest_case gc, huge_form_t form);
    tb_core    cm   = env.cores[form.fencer];
    bit        gvma = form.access inside {AccHfenceGvma, AccHinvalGvma};
    vaddr_t    rs1  = gvma ? vaddr_t'(huge_gpa(gc, 7, 64'h123)) >> 2 : huge_va(gc, 7, 64'h123);
    bit [15:0] rs2  = gvma ? 16'(gc.space.vmid) : gc.space.asid;
    if (form.access inside {AccHinvalVvma, AccHinvalGvma}) begin
      void'(cm.alloc_fence(1, 0, 1, 0, AccSfenceWInval));
      void'(cm.alloc_fence(form.rs1_zero, rs1, form.rs2_zero, rs2, form.access));
      return cm.alloc_fence(1, 0, 1, 0, AccSfenceInvalIr);
    end
    return cm.alloc_fence(form.rs1_zero, rs1, form.rs2_zero, rs2, form.access);
  endfunction

  // A load of the page must walk and match the model now, and after the
  // fence it must not carry the translation from before the move
  function automatic void huge_check(tb_instr in, int unsigned old_version, bit after_fence, string what);
    ref_result_t old = ref_translate(env.mem, in.req, in.csr, old_version);
    void'(guest_check(in, what, ExpectOk, 0));
    if (in.path != PathWalk)
      fail($sformatf("%s: ROB %0d va %h answered by %s at T+%0d, but a 512 GiB guest page is never cached",
                     what, in.rob, in.req.va, tb_histogram::path_name(in.path),
                     in.answer_cycle - in.accept_cycle));
    if (after_fence && in.rsp.cause == CauseNone && in.rsp.pa == old.pa)
      fail($sformatf("%s: ROB %0d va %h accepted at %0d after the acknowledgment got the old pa %h",
                     what, in.rob, in.req.va, in.accept_cycle, in.rsp.pa));
  endfunction

  task automatic huge_round(huge_form_t form, int offset);
    guest_case   gc;
    tb_instr     in_flight;
    tb_instr     fence;
    tb_instr     after [$];
    ref_result_t walk;
    paddr_t      last_read;
    int unsigned old_version;
    longint      start;
    longint      due;
    string       what;
    what = $sformatf("%s, %s moved, %s rs1 %s rs2 %s from core %0d, offset %0d",
                     form.vs_bare ? "vsatp Bare" : "both leaves at level 3",
                     form.move_g ? "G-stage leaf" : "VS-stage leaf", fence_name(form.access),
                     form.rs1_zero ? "x0" : "part 7", form.rs2_zero ? "x0" : "set", form.fencer,
                     offset);
    if (form.vs_bare) gc = new_bare_vs_case(3, GuestLeafFlags, AccLoad, PrivS, ExpectOk, what);
    else gc = new_guest_case(0, 3, VsLeafFlags, 3, GuestLeafFlags, AccLoad, PrivS, ExpectOk, what);
    for (int c = 0; c < 3; c++) env.cores[c].csr = gc.csr;

    for (int part = 1; part <= 2; part++) begin
      tb_instr in = env.cores[0].alloc_guest(huge_va(gc, part, 64'h40), AccLoad);
      wait_done(in);
      huge_check(in, env.mem.version, 0, {what, ", before the move"});
    end

    walk      = ref_translate(env.mem, huge_req(huge_va(gc, 3, 64'h48)), gc.csr, env.mem.version);
    last_read = walk.addrs[walk.naddr - 1];
    env.axi.extra_delay[last_read] = HugeDelay;
    in_flight = env.cores[1].alloc_guest(huge_va(gc, 3, 64'h48), AccLoad);
    wait_accepted(in_flight);
    start = cycle;
    while (!(env.axi.last_ar.exists(last_read) && env.axi.last_ar[last_read] >= in_flight.accept_cycle)) begin
      if (cycle - start > 2000) $fatal(1, "%s: no read of the last PTE %h", what, last_read);
      tick();
    end
    due = env.axi.last_ar[last_read] + env.axi.latency_max + HugeDelay;
    while (cycle < due + offset) tick();

    old_version = env.mem.version;
    huge_move(gc, form.move_g);
    fence = huge_fence(gc, form);
    wait_done(fence);
    env.axi.extra_delay.delete(last_read);

    for (int c = 0; c < 3; c++) after.push_back(env.cores[c].alloc_guest(huge_va(gc, 4 + c, 64'h50), AccLoad));
    after.push_back(env.cores[1].alloc_guest(huge_va(gc, 3, 64'h58), AccLoad));
    foreach (after[i]) begin
      wait_done(after[i]);
      huge_check(after[i], old_version, 1, {what, ", after the acknowledgment"});
      huge_after++;
    end
    wait_done(in_flight);
    if (in_flight.rsp.cause == CauseNone &&
        in_flight.rsp.pa == ref_translate(env.mem, in_flight.req, in_flight.csr, old_version).pa)
      huge_old_in_flight++;
    drain(20000, 20);
  endtask

  task automatic test_guest_512g_fence();
    int offsets [5] = '{-40, -8, -2, 2, 10};
    guest_setup();
    axi_latency(20, 20);
    for (int f = 0; f < HugeForms; f++)
      foreach (offsets[o]) huge_round(HugeFormList[f], offsets[o]);
    drain();
    $display("512 GiB guest page: %0d loads after an acknowledgment, %0d loads in flight answered with the old translation",
             huge_after, huge_old_in_flight);
    require(huge_after == HugeForms * $size(offsets) * 4, "not every load after an acknowledgment was made");
    require(huge_old_in_flight > 0, "no load in flight read the leaf before the move");
    require(env.guest_hist.count(PathHit) == 0 && env.guest_hist.count(PathL2) == 0,
            "a 512 GiB guest page was answered from a TLB");
  endtask

  // ---------------------------------------------------------------------------
  task automatic run_order_test(string name, output bit found);
    found = 1;
    case (name)
      "l2_after_walk":    test_l2_after_walk();
      "l2_order":         test_l2_order();
      "guest_512g_fence": test_guest_512g_fence();
      default:            found = 0;
    endcase
  endtask
