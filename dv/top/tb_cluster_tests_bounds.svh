// Cluster tests of the 24-cycle address fence target in the loads the Bounds table leaves out

  localparam int BoundsTarget = 24;
  localparam int BehindMaxGap = 10;
  localparam int BroadcastFences = 8;

  vaddr_t bounds_held_vas [Cores][$];

  // Sixteen loads answered by walks behind the held instruction of a core,
  // and more until the state probe shows its shadow buffer full
  task automatic bounds_fill();
    tb_instr loads [$];
    for (int c = 0; c < Cores; c++) begin
      bounds_held_vas[c].delete();
      for (int i = 0; i < ReleaseCfg.ShadowEntries; i++) begin
        bounds_held_vas[c].push_back(new_page(c));
        loads.push_back(env.cores[c].alloc_mem(bounds_held_vas[c][$] + 64'h40, AccLoad));
      end
    end
    foreach (loads[i]) wait_done(loads[i]);
`ifdef GDT_TB_STATE
    for (int c = 0; c < Cores; c++)
      for (int extra = 0; extra < 8; extra++) begin
        tb_instr in;
        u_state.snapshot(0);
        if (shadow_count(c) == ReleaseCfg.ShadowEntries) break;
        bounds_held_vas[c].push_back(new_page(c));
        in = env.cores[c].alloc_mem(bounds_held_vas[c][$] + 64'h40, AccLoad);
        wait_done(in);
      end
`endif
  endtask

  // Cores 0 and 1 each hold an address-scoped SFENCE.VMA right behind the
  // instruction at their retire pointer, accepted while every shadow buffer
  // is full and eight walk reads wait on a 300-cycle memory. Core 0's
  // pointer reaches its fence in cycle t and core 1's in t + gap.
  task automatic test_shootdown_behind_group();
    int      latency [2][BehindMaxGap + 1];
    tb_instr holds [Cores];
    tb_instr slots [2];
    build_tables(16, 0);
    for (int c = 0; c < Cores; c++) env.cores[c].csr.mstatus_sum = 1;
    reset_cluster();

    for (int gap = 0; gap <= BehindMaxGap; gap++) begin
      vaddr_t  fenced [2];
      tb_instr after [$];

      // held instruction, fence slot, then the loads
      axi_latency(8, 12);
      for (int c = 0; c < Cores; c++) begin
        holds[c] = env.cores[c].alloc_nop();
        holds[c].hold = 1;
        if (c < 2) slots[c] = env.cores[c].alloc_nop();
      end
      bounds_fill();

      // three more misses on every core, eight of them walking
      axi_latency(300, 300);
      for (int c = 0; c < Cores; c++)
        for (int i = 0; i < 3; i++) void'(env.cores[c].alloc_mem(new_page(c) + 64'h80, AccLoad));
      begin
        longint start = cycle;
        while (env.axi.outstanding() < WalkContexts) begin
          if (cycle - start > 200)
            $fatal(1, "gap %0d: only %0d walk reads in flight", gap, env.axi.outstanding());
          tick();
        end
      end
      tick(3);
`ifdef GDT_TB_STATE
      u_state.snapshot(0);
      require(contexts_busy() == WalkContexts,
              $sformatf("gap %0d: %0d walk contexts busy before the fences", gap, contexts_busy()));
      for (int c = 0; c < Cores; c++)
        require(shadow_count(c) == ReleaseCfg.ShadowEntries,
                $sformatf("gap %0d: core %0d shadow buffer holds %0d entries before the fences",
                          gap, c, shadow_count(c)));
`else
      fail("the behind-group test needs the state probe");
`endif

      // Each fence names a page that another core's buffer holds, after the
      // page moves. Core 0 names the ASID and core 1 gives rs2 x0.
      for (int c = 0; c < 2; c++) begin
        fence_form_t form;
        int          owner = c + 2;
        fenced[c] = bounds_held_vas[owner][gap % bounds_held_vas[owner].size()];
        change_pte(owner, fenced[c], 0, random_pa(0), PteLeafRw | PteU);
        form.access   = AccSfenceVma;
        form.rs1_zero = 0;
        form.rs2_zero = c == 1;
        make_fence(env.cores[c], slots[c], form, fenced[c], env.asids[owner]);
      end
      for (int c = 0; c < 2; c++) wait_accepted(slots[c], 100);
      tick(2);
      require(env.axi.outstanding() == WalkContexts,
              $sformatf("gap %0d: %0d walk reads in flight when the fences were accepted", gap,
                        env.axi.outstanding()));

      // the pointers move on to the fences
      holds[0].hold = 0;
      tick(gap);
      holds[1].hold = 0;
      foreach (slots[c]) wait_done(slots[c], 2000);
      require(slots[1].head_cycle - slots[0].head_cycle == gap,
              $sformatf("gap %0d: the pointers reached the fences %0d cycles apart", gap,
                        slots[1].head_cycle - slots[0].head_cycle));
      foreach (slots[c]) latency[c][gap] = fence_latency(slots[c]);
      $display("gap %0d: core 0 fence %0d cycles, core 1 fence %0d cycles, %0d reads in flight (target %0d)",
               gap, latency[0][gap], latency[1][gap], env.axi.outstanding(), BoundsTarget);
      foreach (slots[c])
        require(latency[c][gap] <= BoundsTarget,
                $sformatf("gap %0d: core %0d %s acknowledged %0d cycles after its pointer reached it, target %0d",
                          gap, c, fence_kind(slots[c]), latency[c][gap], BoundsTarget));

      // release everything, then load the moved pages again
      axi_latency(8, 12);
      drain(20000, 20);
      for (int c = 0; c < 2; c++)
        after.push_back(env.cores[c + 2].alloc_mem(fenced[c] + 64'h18, AccLoad));
      foreach (after[i]) wait_done(after[i]);
      drain(20000, 5);
    end

    $display("address fences behind a group, cycles from the retire pointer to the acknowledgment:");
    $display("  gap   core 0   core 1");
    for (int gap = 0; gap <= BehindMaxGap; gap++)
      $display("  %3d   %6d   %6d", gap, latency[0][gap], latency[1][gap]);
  endtask

  // Broadcast on, two peers that acknowledge each request 400 cycles after
  // taking it, and eight address fences from cores 0 to 3 in turn, each
  // issued once the one before is answered
  task automatic test_shootdown_broadcast();
    int latency [BroadcastFences];
    fabric.add_peer(FabricPeerIds[0]);
    fabric.add_peer(FabricPeerIds[1]);
    fabric.ack_min      = 400;
    fabric.ack_max      = 400;
    fabric.delay_min    = 2;
    fabric.delay_max    = 2;
    fabric.tx_ready_pct = 100;
    build_tables(16, 0);
    reset_cluster();
    tick(3);
    fabric_enable();
    axi_latency(20, 20);

    for (int i = 0; i < BroadcastFences; i++) begin
      tb_core      cm  = env.cores[i % Cores];
      int unsigned out = fabric.requests_out[ClusterId] - fabric.acks_in[ClusterId];
      tb_instr     fence;
      fence = cm.alloc_fence(0, cm.pages[i].va, 0, env.asids[cm.id]);
      wait_done(fence, 2000);
      latency[i] = fence_latency(fence);
      $display("fence %0d from core %0d: %0d cycles, %0d broadcast requests unacknowledged before it (target %0d)",
               i + 1, cm.id, latency[i], out, BoundsTarget);
      require(latency[i] <= BoundsTarget,
              $sformatf("fence %0d from core %0d acknowledged %0d cycles after its pointer reached it, target %0d",
                        i + 1, cm.id, latency[i], BoundsTarget));
    end
    drain(20000, 5);
    fabric_settle();
    require(fabric.seen.size() == 2 * BroadcastFences,
            $sformatf("%0d broadcasts reached the peers, expected %0d", fabric.seen.size(),
                      2 * BroadcastFences));
  endtask

  task automatic run_bounds_test(string name, output bit found);
    found = 1;
    case (name)
      "shootdown_behind_group": test_shootdown_behind_group();
      "shootdown_broadcast":    test_shootdown_broadcast();
      default:                  found = 0;
    endcase
  endtask
