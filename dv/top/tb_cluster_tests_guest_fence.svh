// Guest address fences over a VS-stage superpage built from smaller G-stage pages

  // ---------------------------------------------------------------------------
  // Fence forms
  // ---------------------------------------------------------------------------
  // Packed, because Verilator faults on a constant array of unpacked structs
  typedef struct packed {
    access_e access;
    bit      virt;      // SFENCE.VMA run with V = 1
    bit      rs2_zero;
  } gf_form_t;

  localparam int GfForms = 5;
  localparam gf_form_t GfFormList [GfForms] = '{
    '{AccSfenceVma, 1, 1}, '{AccSfenceVma, 1, 0}, '{AccHfenceVvma, 0, 1},
    '{AccHfenceVvma, 0, 0}, '{AccHinvalVvma, 0, 0}
  };

  function automatic string gf_form_name(gf_form_t form);
    return $sformatf("%s%s rs2 %s", fence_name(form.access), form.virt ? " (V = 1)" : "",
                     form.rs2_zero ? "x0" : "ASID");
  endfunction

  // The fence, or SFENCE.W.INVAL, the HINVAL form and SFENCE.INVAL.IR. The
  // last one is returned, because its answer is the acknowledgment that
  // orders later requests.
  function automatic tb_instr gf_fence(tb_core cm, gf_form_t form, vaddr_t rs1, bit [15:0] asid);
    if (form.access inside {AccHinvalVvma, AccSinvalVma}) begin
      void'(cm.alloc_fence(1, 0, 1, 0, AccSfenceWInval));
      void'(cm.alloc_fence(0, rs1, form.rs2_zero, asid, form.access, form.virt));
      return cm.alloc_fence(1, 0, 1, 0, AccSfenceInvalIr);
    end
    return cm.alloc_fence(0, rs1, form.rs2_zero, asid, form.access, form.virt);
  endfunction

  // ---------------------------------------------------------------------------
  // Checks after the acknowledgment
  // ---------------------------------------------------------------------------
  int unsigned gf_after;
  int unsigned gf_stale;
  int unsigned gf_stale_path [path_e];

  // The model must refuse the translation from before the change, and the
  // answer must not be that translation. In the directed rounds nothing else
  // changed, so the answer must also be the one of the tables as they are
  // now. In the random row an earlier change that no fence covered may still
  // be seen, which the check of every answer judges.
  function automatic void gf_check(tb_instr in, int unsigned old_version, string what,
                                   bit strict = 1);
    ref_result_t now = ref_translate(env.mem, in.req, in.csr, env.mem.version);
    ref_result_t old = ref_translate(env.mem, in.req, in.csr, old_version);
    gf_after++;
    if (old.cause == CauseNone && now.cause == CauseNone && old.pa != now.pa &&
        old_translation_legal(in, old_version))
      fail($sformatf("%s: the reference model still allows the old translation of va %h after the acknowledgment",
                     what, in.req.va));
    if (in.rsp.cause == CauseNone && old.cause == CauseNone && in.rsp.pa == old.pa &&
        old.pa != now.pa) begin
      gf_stale++;
      gf_stale_path[in.path] = gf_stale_path.exists(in.path) ? gf_stale_path[in.path] + 1 : 1;
      fail($sformatf("%s: ROB %0d va %h accepted at %0d got the old pa %h on the %s path, model %s",
                     what, in.rob, in.req.va, in.accept_cycle, in.rsp.pa,
                     tb_histogram::path_name(in.path), tb_env::outcome_name(now)));
    end else if (strict) begin
      expect_model(in, what);
    end
  endfunction

  function automatic void gf_report(string title);
    string line = "";
    foreach (gf_stale_path[p]) line = {line, $sformatf(" %s %0d", tb_histogram::path_name(p),
                                                       gf_stale_path[p])};
    $display("%s: %0d loads after an acknowledgment, %0d answered with the old translation%s",
             title, gf_after, gf_stale, gf_stale > 0 ? {" (", line.substr(1, line.len() - 1), ")"} : "");
  endfunction

  // ---------------------------------------------------------------------------
  // State probe: where the superpage's translations sit before the fence
  // ---------------------------------------------------------------------------
  // A slice way is the entry itself while an entry is 128 bits wide, and the
  // slice format of the package otherwise. Both begin with vpn and level.
  localparam int unsigned GfWayRest = 128 - $bits(vpn_t) - $bits(level_e) - 1 - $bits(asid_t) -
                                      $bits(vmid_t);
  typedef struct packed {
    vpn_t                   vpn;
    level_e                 level;
    logic                   virt;
    asid_t                  asid;
    vmid_t                  vmid;
    logic [GfWayRest-1:0]   rest;
  } gf_way_entry_t;
  typedef struct packed {
    vpn_t                   vpn;
    level_e                 level;
    logic [1:0]             vs_code;
    logic                   virt;
    asid_t                  asid;
    vmid_t                  vmid;
    logic [GfWayRest-3:0]   rest;
  } gf_way_slice_t;

  function automatic bit gf_entry_is(logic valid, logic virt, vmid_t vmid, vpn_t vpn,
                                     vmid_t want_vmid, vpn_t want_vpn);
    return valid === 1'b1 && virt === 1'b1 && vmid === want_vmid && vpn === want_vpn;
  endfunction

`ifdef GDT_TB_STATE
  function automatic int gf_in_dtlb(int core, vmid_t vmid, vpn_t vpn);
    int n = 0;
    for (int i = 0; i < ReleaseCfg.DtlbEntries; i++)
      n += gf_entry_is(u_state.dtlb_valid[0][core][i], u_state.dtlb_entry[0][core][i].virt,
                       u_state.dtlb_entry[0][core][i].vmid, u_state.dtlb_entry[0][core][i].vpn,
                       vmid, vpn);
    return n;
  endfunction

  function automatic int gf_in_shadow(int core, vmid_t vmid, vpn_t vpn);
    int n = 0;
    for (int i = 0; i < ReleaseCfg.ShadowEntries; i++)
      n += gf_entry_is(u_state.shadow_valid[0][core][i], u_state.shadow_entry[0][core][i].virt,
                       u_state.shadow_entry[0][core][i].vmid,
                       u_state.shadow_entry[0][core][i].vpn, vmid, vpn);
    return n;
  endfunction

  function automatic int gf_in_slices(vmid_t vmid, vpn_t vpn);
    int n = 0;
    for (int s = 0; s < ReleaseCfg.NumSlices; s++)
      for (int set = 0; set < ReleaseCfg.SliceSets; set++)
        for (int w = 0; w < ReleaseCfg.SliceWays; w++) begin
          logic [127:0] way = u_state.slice_way[0][s][set][w];
          if ($bits(tlb_entry_t) == 128) begin
            gf_way_entry_t e = gf_way_entry_t'(way);
            n += gf_entry_is(u_state.slice_valid[0][s][set][w], e.virt, e.vmid, e.vpn, vmid, vpn);
          end else begin
            gf_way_slice_t e = gf_way_slice_t'(way);
            n += gf_entry_is(u_state.slice_valid[0][s][set][w], e.virt, e.vmid, e.vpn, vmid, vpn);
          end
        end
    return n;
  endfunction
`endif

  // ---------------------------------------------------------------------------
  // Directed rounds
  // ---------------------------------------------------------------------------
  // A 2 MiB VS-stage leaf over 4 KiB G-stage pages (vs_level 1), or a 1 GiB
  // one over 2 MiB pages (vs_level 2). Both GPA windows are mapped piece by
  // piece, so the rewritten leaf translates every piece a load uses.
  localparam int GfCoreA   = 24;  // core 0: L1 and slices
  localparam int GfCoreB   = 16;  // core 1: slices only
  localparam int GfShadow  = 8;   // cores 2 and 3: shadow buffers
  localparam int GfFresh   = 4;   // every core: pieces no core loaded before

  vaddr_t gf_base_va;
  int     gf_piece_level;
  int     gf_list_a [$];
  int     gf_list_b [$];
  int     gf_list_evict [$];
  int     gf_list_shadow [Cores][$];
  int     gf_list_fresh [Cores][$];

  function automatic vaddr_t gf_piece_va(int piece, vaddr_t offset);
    return gf_base_va + (vaddr_t'(piece) << (12 + 9 * gf_piece_level)) + offset;
  endfunction

  function automatic vpn_t gf_piece_vpn(int piece);
    return vpn_t'(gf_piece_va(piece, 0) >> 12);
  endfunction

  task automatic gf_load_all(int core, int pieces [$], vaddr_t offset, output tb_instr loads [$]);
    loads.delete();
    foreach (pieces[i]) loads.push_back(env.cores[core].alloc_guest(gf_piece_va(pieces[i], offset),
                                                                    AccLoad));
    foreach (loads[i]) wait_done(loads[i]);
  endtask

  task automatic gf_round(int vs_level, bit at_base, gf_form_t form);
    guest_space  sp      = new_guest_space(0);
    int          g_level = vs_level - 1;
    guest_pa_t   old_gpa = sp.fresh_gpa() & ~page_mask(vs_level);
    guest_pa_t   new_gpa = sp.fresh_gpa() & ~page_mask(vs_level);
    int          order [$];
    int          used [$];
    int          fence_piece;
    vaddr_t      rs1;
    csr_t        csr;
    tb_instr     holds [Cores];
    tb_instr     loads [$];
    tb_instr     fence;
    int unsigned old_version;
    string       what;

    gf_base_va     = guest_va(0) & ~vaddr_t'(page_mask(vs_level));
    gf_piece_level = g_level;
    for (int k = 1; k < 512; k++) order.push_back(k);
    order.shuffle();
    gf_list_a.delete();
    gf_list_b.delete();
    gf_list_evict.delete();
    gf_list_a.push_back(0);
    repeat (GfCoreA - 1) gf_list_a.push_back(order.pop_front());
    repeat (GfCoreB) gf_list_b.push_back(order.pop_front());
    repeat (ReleaseCfg.DtlbEntries) gf_list_evict.push_back(order.pop_front());
    for (int c = 0; c < Cores; c++) begin
      gf_list_shadow[c].delete();
      gf_list_fresh[c].delete();
      if (c >= 2) repeat (GfShadow) gf_list_shadow[c].push_back(order.pop_front());
      repeat (GfFresh) gf_list_fresh[c].push_back(order.pop_front());
    end
    fence_piece = at_base ? 0 : order.pop_front();
    rs1 = at_base ? gf_base_va : gf_piece_va(fence_piece, vaddr_t'($urandom_range(511)) << 3);
    what = $sformatf("%s VS-stage leaf over %s G-stage pages, %s at %s %h",
                     vs_level == 1 ? "2 MiB" : "1 GiB", g_level == 0 ? "4 KiB" : "2 MiB",
                     gf_form_name(form), at_base ? "the base" : "piece", rs1);
    $display("%0d: round: %s", cycle, what);

    // tables: the leaf over the old window, both windows mapped piece by piece
    used = {gf_list_a, gf_list_b, gf_list_evict};
    for (int c = 0; c < Cores; c++) used = {used, gf_list_shadow[c], gf_list_fresh[c]};
    foreach (used[i]) begin
      guest_pa_t offset = guest_pa_t'(used[i]) << (12 + 9 * g_level);
      sp.map_g(old_gpa + offset, data_hpa(g_level), g_level, GuestLeafFlags);
      sp.map_g(new_gpa + offset, data_hpa(g_level), g_level, GuestLeafFlags);
    end
    sp.map_vs(gf_base_va, old_gpa, vs_level, VsLeafFlags);
    csr = sp.csr(host_csr[0]);
    for (int c = 0; c < Cores; c++) env.cores[c].csr = csr;

    // L1 and slices on core 0, slices alone on core 1, whose L1 the
    // eviction pieces then fill
    fork
      gf_load_all(0, gf_list_a, 64'h40, loads);
      begin
        tb_instr first [$];
        gf_load_all(1, gf_list_b, 64'h40, first);
        tick(40);
        gf_load_all(1, gf_list_evict, 64'h40, first);
      end
    join
    drain(20000, 40);

    // shadow buffers of cores 2 and 3, owners held
    for (int c = 2; c < Cores; c++) begin
      holds[c] = env.cores[c].alloc_nop();
      holds[c].hold = 1;
    end
    for (int c = 2; c < Cores; c++) begin
      tb_instr held [$];
      gf_load_all(c, gf_list_shadow[c], 64'h48, held);
    end
    tick(10);

`ifdef GDT_TB_STATE
    begin
      int in_l1 = 0;
      int in_slices = 0;
      int slice_only = 0;
      int in_shadow [Cores];
      u_state.snapshot(0);
      foreach (gf_list_a[i]) begin
        in_l1     += gf_in_dtlb(0, sp.vmid, gf_piece_vpn(gf_list_a[i])) > 0;
        in_slices += gf_in_slices(sp.vmid, gf_piece_vpn(gf_list_a[i])) > 0;
      end
      foreach (gf_list_b[i])
        slice_only += gf_in_dtlb(1, sp.vmid, gf_piece_vpn(gf_list_b[i])) == 0 &&
                      gf_in_slices(sp.vmid, gf_piece_vpn(gf_list_b[i])) > 0;
      for (int c = 2; c < Cores; c++) begin
        in_shadow[c] = 0;
        foreach (gf_list_shadow[c][i])
          in_shadow[c] += gf_in_shadow(c, sp.vmid, gf_piece_vpn(gf_list_shadow[c][i])) > 0;
      end
      $display("  before the fence: core 0 L1 %0d and slices %0d of %0d pieces, core 1 slices alone %0d of %0d, shadow buffers of cores 2 and 3: %0d and %0d of %0d",
               in_l1, in_slices, GfCoreA, slice_only, GfCoreB, in_shadow[2], in_shadow[3],
               GfShadow);
      require(in_l1 > GfCoreA / 2, {what, ": core 0's DTLB holds too few pieces before the fence"});
      require(in_slices > GfCoreA / 2, {what, ": the slices hold too few pieces before the fence"});
      require(slice_only > 0, {what, ": no piece sits in the slices alone before the fence"});
      for (int c = 2; c < Cores; c++)
        require(in_shadow[c] == GfShadow,
                $sformatf("%s: core %0d's shadow buffer holds %0d of %0d pieces before the fence",
                          what, c, in_shadow[c], GfShadow));
    end
`else
    fail("the guest fence tests need the state probe");
`endif

    // the leaf moves to the new window, then core 0 fences
    old_version = env.mem.version;
    env.mem.write(sp.vs_pte(gf_base_va, vs_level),
                  {10'b0, 44'(new_gpa >> 12), 2'b0, VsLeafFlags});
    fence = gf_fence(env.cores[0], form, rs1, sp.asid);
    wait_done(fence);

    // shadow hits first, with the owners still held
    for (int c = 2; c < Cores; c++) begin
      gf_load_all(c, gf_list_shadow[c], 64'h50, loads);
      foreach (loads[i]) gf_check(loads[i], old_version, {what, ", shadow buffer"});
    end
    for (int c = 2; c < Cores; c++) holds[c].hold = 0;
    drain(20000, 40);

    // then every piece again from every place it was held
    gf_load_all(0, {gf_list_a, gf_list_fresh[0]}, 64'h58, loads);
    foreach (loads[i]) gf_check(loads[i], old_version, {what, ", core 0"});
    gf_load_all(1, {gf_list_b, gf_list_evict, gf_list_fresh[1]}, 64'h58, loads);
    foreach (loads[i]) gf_check(loads[i], old_version, {what, ", core 1"});
    for (int c = 2; c < Cores; c++) begin
      gf_load_all(c, {gf_list_shadow[c], gf_list_fresh[c]}, 64'h58, loads);
      foreach (loads[i]) gf_check(loads[i], old_version, $sformatf("%s, core %0d", what, c));
    end
    drain(20000, 20);
  endtask

  task automatic test_guest_fence(int vs_level, bit at_base);
    guest_setup();
    axi_latency(10, 20);
    foreach (GfFormList[f]) gf_round(vs_level, at_base, GfFormList[f]);
    drain();
    gf_report($sformatf("guest fences over a %s VS-stage leaf at %s", vs_level == 1 ? "2 MiB" : "1 GiB",
                        at_base ? "the base" : "another page"));
    require(gf_after == GfForms * (GfCoreA + GfCoreB + ReleaseCfg.DtlbEntries + Cores * GfFresh +
                                   4 * GfShadow),
            "not every load after an acknowledgment was made");
  endtask

  // ---------------------------------------------------------------------------
  // Random row: every pair of stage sizes, fences anywhere in the VS leaves
  // ---------------------------------------------------------------------------
  // Each VS-stage leaf has two GPA windows with the same G-stage pieces, so
  // moving the leaf between them changes every translation it makes.
  guest_space gr_space;
  vaddr_t     gr_va [$];
  int         gr_vs_level [$];
  int         gr_g_level [$];
  guest_pa_t  gr_gpa [2][$];
  int         gr_window [$];
  guest_pa_t  gr_pieces [int][$];  // GPA offsets of the G-stage leaves in a leaf
  int unsigned gr_changes;
  int unsigned gr_fences;
  int unsigned gr_checked;

  // Every leaf has a 1 GiB region of its own in one 512 GiB region of VA,
  // and every GPA window one in one 512 GiB region of GPA, so the leaves
  // share their upper tables and the walk caches stay warm.
  function automatic void gr_build(int per_pair);
    vaddr_t    va_region  = guest_va(0) & ~vaddr_t'(page_mask(3));
    guest_pa_t gpa_region = gr_space.fresh_gpa() & ~page_mask(3);
    for (int vs = 0; vs <= 2; vs++)
      for (int g = 0; g <= 2; g++)
        for (int n = 0; n < per_pair; n++) begin
          int        leaf  = gr_va.size();
          vaddr_t    va;
          guest_pa_t inner;
          va = va_region + (vaddr_t'(leaf) << 30) +
               ((vaddr_t'($urandom_range(511)) << 21) & ~vaddr_t'(page_mask(vs)));
          gr_va.push_back(va);
          gr_vs_level.push_back(vs);
          gr_g_level.push_back(g);
          gr_window.push_back(0);
          // a VS leaf inside a larger G-stage leaf sits at a random place in it
          inner = g > vs ? guest_pa_t'($urandom_range(511)) << (12 + 9 * vs) : '0;
          if (g < vs) begin
            int order [$];
            for (int k = 0; k < 512; k++) order.push_back(k);
            order.shuffle();
            repeat (6) gr_pieces[leaf].push_back(guest_pa_t'(order.pop_front()) << (12 + 9 * g));
          end else begin
            gr_pieces[leaf].push_back('0);
          end
          for (int w = 0; w < 2; w++) begin
            guest_pa_t base = gpa_region + (guest_pa_t'(2 * leaf + w) << 30) + inner;
            gr_gpa[w].push_back(base);
            foreach (gr_pieces[leaf][p])
              gr_space.map_g((base + gr_pieces[leaf][p]) & ~page_mask(g), data_hpa(g), g,
                             GuestLeafFlags);
          end
          gr_space.map_vs(va, gr_gpa[0][leaf], vs, VsLeafFlags);
          foreach (gr_pieces[leaf][p])
            for (int c = 0; c < Cores; c++)
              env.cores[c].guest_pages.push_back('{va + vaddr_t'(gr_pieces[leaf][p]),
                                                   vs < g ? vs : g});
        end
  endfunction

  // One leaf of a random pair changes. The VS-stage leaf moves to its other
  // window or loses W, or a G-stage piece gets a new host page.
  function automatic void gr_change(output int leaf, output bit vs_side, output int piece);
    leaf    = $urandom_range(gr_va.size() - 1);
    vs_side = $urandom_range(2) != 0;
    piece   = $urandom_range(gr_pieces[leaf].size() - 1);
    gr_changes++;
    if (vs_side) begin
      bit [7:0] flags = $urandom_range(4) == 0 ? VsLeafFlags & ~PteW : VsLeafFlags;
      gr_window[leaf] ^= 1;
      env.mem.write(gr_space.vs_pte(gr_va[leaf], gr_vs_level[leaf]),
                    {10'b0, 44'(gr_gpa[gr_window[leaf]][leaf] >> 12), 2'b0, flags});
    end else begin
      int        g   = gr_g_level[leaf];
      guest_pa_t gpa = gr_gpa[gr_window[leaf]][leaf] + gr_pieces[leaf][piece];
      env.mem.write(gr_space.g_leaf(gpa), {10'b0, 44'(data_hpa(g) >> 12), 2'b0, GuestLeafFlags});
    end
  endfunction

  // Waits for an instruction the random traffic may squash
  task automatic gr_wait(tb_core cm, tb_instr in, output bit answered);
    longint start = cycle;
    while (!in.answered && !in.squashed) begin
      if (cycle - start > 20000) begin
        foreach (cm.rob_q[i])
          $display("  core %0d ROB %0d %s va %h accepted %0d at %0d, answered %0d", cm.id,
                   cm.rob_q[i].rob, cm.rob_q[i].req.access.name(), cm.rob_q[i].req.va,
                   cm.rob_q[i].accepted, cm.rob_q[i].accept_cycle, cm.rob_q[i].answered);
        $display("  %0d AXI reads outstanding", env.axi.outstanding());
        $fatal(1, "core %0d: ROB %0d %s not answered within 20000 cycles, retire pointer %0d",
               cm.id, in.rob, in.req.access.name(), cm.retire_ptr);
      end
      tick();
    end
    // an answer stands even when a trap squashes the request later
    answered = in.answered;
  endtask

  task automatic test_guest_fence_random(int changes);
    guest_setup();
    axi_latency(10, 40, 90, 10);
    gr_space = new_guest_space(0);
    for (int c = 0; c < Cores; c++) begin
      env.cores[c].guest_pages.delete();
      env.cores[c].pages.delete();
    end
    gr_build(2);
    for (int c = 0; c < Cores; c++) begin
      tb_core cm = env.cores[c];
      cm.csr             = gr_space.csr(host_csr[c]);
      cm.random_on       = 1;
      cm.guest_pct       = 100;
      cm.hyper_pct       = 10;
      cm.fence_pct       = 0;
      cm.user_pct        = 0;
      cm.machine_pct     = 0;
      cm.fetch_pct       = 10;
      cm.store_pct       = 20;
      cm.interrupt_pct   = 0;
      cm.branch_pct      = 6;
      cm.trap_pct        = 2;
      cm.odd_va_pct      = 1;
      cm.page_window     = 0;
    end

    for (int n = 0; n < changes; n++) begin
      int          leaf;
      bit          vs_side;
      int          piece;
      int          fencer = $urandom_range(Cores - 1);
      tb_core      cm     = env.cores[fencer];
      tb_instr     fence;
      bit          done;
      int unsigned old_version;
      tick($urandom_range(150, 20));
      // off a wrong path, so a misprediction does not take the fence
      while (cm.on_wrong_path()) tick();
      if (n % 10 == 0) $display("%0d: change %0d, %0d answers checked", cycle, n, env.answers_checked);
      old_version = env.mem.version;
      gr_change(leaf, vs_side, piece);
      // now and then a change waits for a later fence of the same leaf
      if ($urandom_range(5) == 0) continue;
      if (vs_side) begin
        vaddr_t rs1 = gr_va[leaf] + (vaddr_t'({$urandom, $urandom}) & vaddr_t'(page_mask(gr_vs_level[leaf])));
        fence = gf_fence(cm, GfFormList[$urandom_range(GfForms - 1)], rs1, gr_space.asid);
      end else begin
        int        g   = gr_g_level[leaf];
        guest_pa_t gpa = ((gr_gpa[gr_window[leaf]][leaf] + gr_pieces[leaf][piece]) & ~page_mask(g)) |
                         (guest_pa_t'({$urandom, $urandom}) & page_mask(g));
        fence = cm.alloc_fence(0, vaddr_t'(gpa) >> 2, $urandom_range(1), 16'(gr_space.vmid),
                               $urandom_range(3) == 0 ? AccHinvalGvma : AccHfenceGvma);
        if (fence.req.access == AccHinvalGvma) fence = cm.alloc_fence(1, 0, 1, 0, AccSfenceInvalIr);
      end
      gr_wait(cm, fence, done);
      if (!done) continue;
      gr_fences++;

      // loads of the changed leaf from every core, checked against the
      // translation from before the change
      for (int c = 0; c < Cores; c++) begin
        tb_instr in;
        bit      answered;
        vaddr_t  va = gr_va[leaf] + vaddr_t'(gr_pieces[leaf][$urandom_range(gr_pieces[leaf].size() - 1)]) +
                      (vaddr_t'($urandom_range(511)) << 3);
        while (env.cores[c].on_wrong_path()) tick();
        in = env.cores[c].alloc_guest(va, AccLoad);
        gr_wait(env.cores[c], in, answered);
        if (!answered) continue;
        gr_checked++;
        gf_check(in, old_version, $sformatf("random row, change %0d (%s side)", n,
                                            vs_side ? "VS" : "G"), 0);
      end
    end
    drain(40000, 50);
    env.print_coverage();
    gf_report("random guest fences");
    $display("  %0d table changes, %0d fences acknowledged, %0d loads checked after them", gr_changes,
             gr_fences, gr_checked);
    for (int vs = 0; vs <= 2; vs++)
      for (int g = 0; g <= 2; g++) begin
        string key = {ref_size_name(vs, 0), " x ", ref_size_name(g, 0)};
        require(env.combo_seen.exists(key), $sformatf("no guest translation of size pair %s", key));
      end
    require(gr_fences > changes / 2, "too few fences were acknowledged");
    require(gr_checked > changes, "too few loads were checked after a fence");
    require(env.answers_checked > 2000, "too few answers");
  endtask

  // ---------------------------------------------------------------------------
  task automatic run_guest_fence_test(string name, output bit found);
    found = 1;
    case (name)
      "guest_fence_2m_base":   test_guest_fence(1, 1);
      "guest_fence_2m_inside": test_guest_fence(1, 0);
      "guest_fence_1g_base":   test_guest_fence(2, 1);
      "guest_fence_1g_inside": test_guest_fence(2, 0);
      "guest_fence_random":    test_guest_fence_random(45);
      default:                 found = 0;
    endcase
  endtask
