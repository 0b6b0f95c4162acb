  // ---------------------------------------------------------------------------
  // L2 answers under a stream of remote fences
  // ---------------------------------------------------------------------------
  // Peers send address-scoped fences for pages that no core uses, one group
  // every 20 to 40 cycles, while cores 1 to 3 load pages that only the slices
  // hold. Each spacing runs for several hundred cycles, so the scopes reach
  // the slices and the cores at every phase of the lookups, also while an
  // answer is on its way from a slice to its core. Core 0 fences its own ASID
  // a few times in every spacing, so the slices sweep for part of it and are
  // idle for the rest. No scope touches a loading core, so by the rule of
  // touching scopes none may cost a lookup a presentation.
  int unsigned stream_idle_cycles = 200;

  // Only the mask, so the peers' requests come in while the cluster's own
  // fences stay local and keep their bounds
  task automatic fabric_join();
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
  endtask

  // Address scopes, half of them with the ASID of a loading core, on pages
  // that no core maps
  function automatic void stream_unrelated_scopes();
    for (int i = 0; i < 16; i++) begin
      scope_t scope = '0;
      scope.vpn  = vpn_t'((64'h0000_5000_0000_0000 + 64'(i) * 64'h0000_0000_0011_3000) >> 12);
      scope.kind = i % 2 ? ScopeAddrAsid : ScopeAddr;
      scope.asid = env.asids[1 + i % 3];
      fabric.stream_scopes.push_back(scope);
    end
  endfunction

  // Slice hits of cores 1 to 3 seen while a remote fence was between the
  // port and its acknowledgment, so somewhere in the cluster
  function automatic int unsigned hits_under_scope(output int unsigned hits);
    int unsigned under = 0;
    hits = 0;
    for (int c = 1; c < Cores; c++)
      foreach (env.slice_answers[c][i]) begin
        longint at = env.slice_answers[c][i].cycle;
        if (!env.slice_answers[c][i].hit) continue;
        hits++;
        foreach (env.l2_bound.remote[w])
          if (env.l2_bound.remote[w].from <= at && env.l2_bound.remote[w].to >= at) begin
            under++;
            break;
          end
      end
    return under;
  endfunction

  // A fence in flight in some cycle from eight cycles before a slice
  // answer to the cycle after it that touches a request of the core still
  // open at the answer
  function automatic bit touched_near(int core, longint at, ref tb_instr by_page [vpn_t][$]);
    fence_record_t near [$];
    foreach (env.l2_bound.fences[k])
      foreach (env.l2_bound.fences[k][i]) begin
        longint stop = env.l2_bound.local_end(k, i);
        if (env.l2_bound.fences[k][i].accept_cycle <= at + 1 && (stop < 0 || stop >= at - 8))
          near.push_back(tb_l2_bound::local_scope(env.l2_bound.fences[k][i]));
      end
    foreach (env.l2_bound.remote[i])
      if (env.l2_bound.remote[i].from <= at + 1 && (env.l2_bound.remote[i].to < 0 || env.l2_bound.remote[i].to >= at - 8))
        near.push_back(env.l2_bound.remote[i].scope);
    if (near.size() == 0) return 0;
    foreach (by_page[v])
      foreach (by_page[v][j])
        if (by_page[v][j].accept_cycle <= at && env.l2_bound.open_at(by_page[v][j], at))
          foreach (near[f]) if (tb_l2_bound::touches(near[f], by_page[v][j])) return 1;
    return 0;
  endfunction

  // A slice hit that no L2 answer used while a request of its page still
  // waited is a dropped answer. By the rule of touching scopes each one
  // needs a touching fence near it. Pages with a squashed request in the
  // last 200 cycles are left out, because a squashed lookup can still be
  // answered and the probe knows lookups by page only.
  function automatic int unsigned untouched_drops(output int unsigned drops, output string example);
    int unsigned bad = 0;
    drops   = 0;
    example = "";
    for (int c = 1; c < Cores; c++) begin
      tb_core  cm = env.cores[c];
      bit      l2_at [longint];
      tb_instr by_page [vpn_t][$];
      foreach (cm.mem_log[i]) begin
        tb_instr q = cm.mem_log[i];
        if (q.answered && q.path == PathL2) l2_at[q.answer_cycle] = 1;
        by_page[q.req.va[49:12]].push_back(q);
      end
      foreach (env.slice_answers[c][i]) begin
        slice_answer_t answer = env.slice_answers[c][i];
        bit            live = 0;
        bit            squash_near = 0;
        if (!answer.hit || l2_at.exists(answer.cycle + 1) || !by_page.exists(answer.vpn)) continue;
        foreach (by_page[answer.vpn][j]) begin
          tb_instr q = by_page[answer.vpn][j];
          if (q.accept_cycle >= answer.cycle) continue;
          if (q.squashed && q.squash_cycle + 200 >= answer.cycle) squash_near = 1;
          if (!q.squashed && q.missed && q.answered && q.answer_cycle > answer.cycle + 1) live = 1;
        end
        if (squash_near || !live) continue;
        drops++;
        if (touched_near(c, answer.cycle, by_page)) continue;
        bad++;
        if (example.len() < 200)
          example = {example, $sformatf(" core %0d page %h at %0d;", c, answer.vpn, answer.cycle)};
      end
    end
    return bad;
  endfunction

  // Every spacing first with sweeps, core 0 fencing its ASID at a different
  // offset from the stream each time, then with the slices idle
  task automatic test_fence_stream_l2();
    tb_core      c0 = env.cores[0];
    int unsigned l2_before;
    int unsigned hits;
    int unsigned under;
    int unsigned unused_before;
    int unsigned drops;
    int unsigned untouched;
    string       example;
    env.setup_contexts();
    for (int c = 1; c < Cores; c++) begin
      tb_core cm = env.cores[c];
      cm.csr.mstatus_sum = 1;
      for (int i = 0; i < 200; i++) cm.pages.push_back('{new_page(c, PteLeafRw), 0});
      cm.store_pct   = 0;
      cm.fetch_pct   = 0;
      cm.machine_pct = 0;
      cm.user_pct    = 0;
      cm.odd_va_pct  = 0;
      cm.branch_pct  = 2;
      cm.nop_pct     = 5;
      cm.trap_pct    = 0;
      cm.page_window = 200;
      cm.keep_log    = 1;
    end
    foreach (FabricPeerIds[i]) fabric.add_peer(FabricPeerIds[i]);
    // a fixed link delay keeps the spacing at the port that of the peers
    fabric.delay_min = 3;
    fabric.delay_max = 3;
    env.keep_slice_answers = 1;
    env.l2_bound.rule        = L2RuleTouching;
    env.l2_bound.keep_fences = 1;
    reset_cluster();
    tick(3);
    fabric_join();
    axi_latency(30, 50);
    sweep_warm();

    fabric.stream_port = ClusterId;
    stream_unrelated_scopes();
    l2_before     = env.hist.count(PathL2);
    unused_before = env.probe_unused;
    for (int gap = 20; gap <= 40; gap++) begin
      for (int c = 1; c < Cores; c++) begin
        env.cores[c].max_in_flight = gap % 2 ? 24 : 3;
        env.cores[c].random_on     = 1;
      end
      fabric.stream_gap  = gap;
      fabric.stream_next = cycle + 1;
      // a spacing of one or two sweep windows meets every window at the
      // same phase, so there the fences start at every offset
      for (int round = 0; round < (gap % 20 == 0 ? 20 : 3); round++) begin
        tb_instr fence;
        longint  start = cycle;
        while (cycle + 1 != fabric.stream_next && cycle - start < 100) tick();
        tick(gap % 20 == 0 ? round : (round * 7 + gap - 20) % gap);
        fence = c0.alloc_fence(1, 0, 0, env.asids[0]);
        tick(100);
        wait_done(fence);
      end
      tick(stream_idle_cycles);
    end
    fabric.stream_gap = 0;
    drain(20000, 100);
    fabric_settle();
    env.l2_bound.check_all();

    under     = hits_under_scope(hits);
    untouched = untouched_drops(drops, example);
    $display("fence stream: %0d remote fences (%0d waited for a free tag), %0d L2 answers, %0d during a sweep; %0d of %0d slice hits came while a remote fence was being applied, %0d slice hits were not used",
             fabric.stream_sent, fabric.stream_full, env.hist.count(PathL2) - l2_before,
             env.l2_bound.in_sweep, under, hits, env.probe_unused - unused_before);
    require(fabric.stream_sent >= 21 * (300 + stream_idle_cycles) / 40, "too few remote fences were sent");
    require(fabric.peer_acked == fabric.stream_sent, $sformatf("%0d remote fences sent but %0d acknowledged",
                                                               fabric.stream_sent, fabric.peer_acked));
    require(env.hist.count(PathL2) - l2_before > 2000, "too few L2 answers under the fence stream");
    require(env.l2_bound.in_sweep > 500, "too few L2 answers during a sweep");
    require(env.l2_bound.checked - env.l2_bound.in_sweep > 1000, "too few L2 answers while no slice swept");
    require(under > 1000, "too few slice hits while a remote fence was applied");
    $display("fence stream: %0d slice hits dropped while their request waited, %0d of them with no touching fence near",
             drops, untouched);
    require(untouched == 0, $sformatf("%0d slice answers were dropped with no touching fence in flight:%s",
                                      untouched, example));
  endtask

  task automatic run_l2bound_test(string name, output bit found);
    found = 1;
    case (name)
      "fence_stream_l2": test_fence_stream_l2();
      default:           found = 0;
    endcase
  endtask
