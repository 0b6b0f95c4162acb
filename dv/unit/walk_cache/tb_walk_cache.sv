// Walk cache against a reference model of its lookup, fill and scope rules
module tb_walk_cache;
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;

  localparam int unsigned Entries = 16;
  localparam int unsigned NumLevels = 4;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic      clk;
  logic      rst_n;
  logic      shared_ids;
  logic      lookup_valid;
  logic      lookup_ready;
  wc_entry_t lookup_probe;
  logic      lookup_mxr;
  logic      hit;
  wc_entry_t hit_entry;
  logic      fill_valid;
  logic      fill_ready;
  wc_fill_t  fill;
  epoch_t    epoch;
  logic      scope_valid;
  scope_t    scope;

  gdt_walk_cache #(
      .Entries(Entries)
  ) u_cache (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .shared_ids_i  (shared_ids),
      .lookup_valid_i(lookup_valid),
      .lookup_ready_o(lookup_ready),
      .lookup_probe_i(lookup_probe),
      .lookup_mxr_i  (lookup_mxr),
      .hit_o         (hit),
      .hit_entry_o   (hit_entry),
      .fill_valid_i  (fill_valid),
      .fill_ready_o  (fill_ready),
      .fill_i        (fill),
      .epoch_i       (epoch),
      .scope_valid_i (scope_valid),
      .scope_i       (scope)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference model, from the rules of the design specification
  // ---------------------------------------------------------------------------
  bit        model_valid[Entries];
  wc_entry_t model_entry[Entries];
  int        model_repl;
  bit        expect_pending;
  bit        expect_hit;
  wc_entry_t expect_entry;

  // counters that keep the tests honest
  int        lookups;
  int        level_hits   [NumLevels];
  int        kind_hits    [3];
  int        misses;
  int        fills_landed;
  int        fills_stale;
  int        fills_covered;
  int        fills_slot_dropped;
  int        fills_replacing;
  int        pointer_fills;
  int        cleaned      [8];
  int        errors;

  function automatic bit same_prefix(vpn_t a, vpn_t b, int level);
    return (longint'(a) >> (9 * level)) == (longint'(b) >> (9 * level));
  endfunction

  function automatic bit model_match(wc_entry_t e, wc_entry_t probe, bit shared, bit mxr);
    if (e.kind != probe.kind || e.virt != probe.virt || e.level > probe.level) return 0;
    if (e.kind == WcGpa) begin
      if (e.page != probe.page) return 0;
      if (!(e.gperm.r || (mxr && e.gperm.x))) return 0;
    end else if (!same_prefix(e.page, probe.page, e.level)) begin
      return 0;
    end
    if (e.kind == WcVs && !e.g && e.asid != probe.asid) return 0;
    if (e.virt && e.vmid != probe.vmid) return 0;
    if (!shared && e.core != probe.core) return 0;
    return 1;
  endfunction

  // the core tag never keeps two entries apart
  function automatic bit model_overlap(wc_entry_t a, wc_entry_t b);
    bit same_page;
    if (a.kind != b.kind || a.virt != b.virt) return 0;
    same_page = (a.kind == WcGpa) ? a.page == b.page :
                a.level == b.level && same_prefix(a.page, b.page, a.level);
    if (!same_page) return 0;
    if (a.kind == WcVs && !a.g && !b.g && a.asid != b.asid) return 0;
    return !a.virt || a.vmid == b.vmid;
  endfunction

  // The table of the section "Walk caches"
  function automatic bit model_covered(scope_t sc, wc_entry_t e);
    bit vs;
    bit range;
    bit vmid_ok;
    vs      = e.kind == WcVs;
    range   = same_prefix(e.page, sc.vpn, e.level);
    vmid_ok = !sc.virt || e.vmid == sc.vmid;
    case (sc.kind)
      ScopeAll:      return sc.virt ? e.virt : 1;
      ScopeAsid:     return vs && e.virt == sc.virt && vmid_ok && !e.g && e.asid == sc.asid;
      ScopeAddr:     return vs && e.virt == sc.virt && vmid_ok && range;
      ScopeAddrAsid: return vs && e.virt == sc.virt && vmid_ok && range && !e.g && e.asid == sc.asid;
      ScopeVmid:     return e.virt && e.vmid == sc.vmid;
      ScopeVmidAddr: return vs && e.virt && e.vmid == sc.vmid && range;
      ScopeGpa:      return e.virt && e.vmid == sc.vmid && (vs || range);
      default:       return 1;
    endcase
  endfunction

  function automatic void model_reset();
    foreach (model_valid[i]) model_valid[i] = 0;
    model_repl     = 0;
    expect_pending = 0;
  endfunction

  function automatic void model_lookup(wc_entry_t probe, bit shared, bit mxr);
    int best;
    best = -1;
    for (int i = 0; i < Entries; i++) begin
      if (!model_valid[i] || !model_match(model_entry[i], probe, shared, mxr)) continue;
      if (best < 0 || model_entry[i].level < model_entry[best].level) best = i;
    end
    expect_pending = 1;
    expect_hit     = best >= 0;
    expect_entry   = (best >= 0) ? model_entry[best] : '0;
    lookups++;
    if (best < 0) misses++;
    else begin
      level_hits[model_entry[best].level]++;
      kind_hits[model_entry[best].kind]++;
    end
  endfunction

  // One clock edge of fills and scopes, all judged on the state before it. A
  // fill that the scope of its cycle covers takes its slots (the entries it
  // overlaps, or the pointer's in a full cache) and leaves them invalid.
  function automatic void model_update(bit fill_on, wc_fill_t f, epoch_t own, bit scope_on,
                                       scope_t sc, bit shared);
    bit        clean [Entries];
    bit        dup   [Entries];
    int        victim;
    int        first_free;
    bit        written;
    bit        land;
    wc_entry_t e;
    e = f.entry;
    if (e.kind != WcGpa) e.page = vpn_t'((longint'(e.page) >> (9 * e.level)) << (9 * e.level));
    written = fill_on && !epoch_stale(f.epoch, own);
    land    = written;
    if (fill_on && epoch_stale(f.epoch, own)) begin
      land = 0;
      fills_stale++;
    end else if (fill_on && scope_on && model_covered(sc, f.entry)) begin
      land = 0;
      fills_covered++;
    end
    victim     = -1;
    first_free = -1;
    for (int i = 0; i < Entries; i++) begin
      clean[i] = scope_on && model_valid[i] && model_covered(sc, model_entry[i]);
      dup[i]   = model_valid[i] && model_overlap(e, model_entry[i]);
      if (dup[i] && victim < 0) victim = i;
      if (!model_valid[i] && first_free < 0) first_free = i;
      if (clean[i]) cleaned[sc.kind]++;
    end
    if (land && victim >= 0) fills_replacing++;
    if (victim < 0) victim = first_free;
    if (victim < 0 && land) begin
      victim = model_repl;
      model_repl = (model_repl + 1) % Entries;
      pointer_fills++;
    end
    if (victim < 0 && written) victim = model_repl;
    for (int i = 0; i < Entries; i++) begin
      if (clean[i] || (written && dup[i])) model_valid[i] = 0;
    end
    if (written && !land) begin
      model_valid[victim] = 0;
      fills_slot_dropped++;
    end
    if (land) begin
      model_valid[victim] = 1;
      model_entry[victim] = e;
      fills_landed++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checks at every edge
  // ---------------------------------------------------------------------------
  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      if (fill_ready || lookup_ready) fail("ready in reset");
      model_reset();
    end else begin
      // state after the last edge
      for (int i = 0; i < Entries; i++) begin
        if (u_cache.valid_q[i] != model_valid[i]) begin
          fail($sformatf("slot %0d valid %0d, model %0d", i, u_cache.valid_q[i], model_valid[i]));
        end else if (model_valid[i] && u_cache.entry_q[i] != model_entry[i]) begin
          fail($sformatf("slot %0d holds %h, model %h", i, u_cache.entry_q[i], model_entry[i]));
        end
      end
      if (int'(u_cache.repl_q) != model_repl) begin
        fail($sformatf("replacement pointer %0d, model %0d", u_cache.repl_q, model_repl));
      end

      // answer to the lookup of the last cycle
      if (expect_pending) begin
        if (hit != expect_hit) fail($sformatf("hit %0d, model %0d", hit, expect_hit));
        else if (hit && hit_entry != expect_entry) begin
          fail($sformatf("hit entry %h, model %h", hit_entry, expect_entry));
        end
        expect_pending = 0;
      end
      if (u_cache.running_q && !fill_ready) fail("fill refused");
      if (lookup_ready != (u_cache.running_q && !fill_valid && !scope_valid)) begin
        fail("lookup ready does not give way to fills and scopes");
      end

      if (lookup_valid && lookup_ready) model_lookup(lookup_probe, shared_ids, lookup_mxr);
      model_update(fill_valid && fill_ready, fill, epoch, scope_valid, scope, shared_ids);
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  vpn_t   bases[2];
  epoch_t next_epoch;

  task automatic idle();
    lookup_valid <= 1'b0;
    fill_valid   <= 1'b0;
    scope_valid  <= 1'b0;
    epoch        <= next_epoch;
  endtask

  task automatic step();
    @(negedge clk);
  endtask

  function automatic vpn_t random_page();
    vpn_t page;
    page = bases[$urandom_range(0, 1)];
    for (int l = 0; l < NumLevels; l++) page ^= vpn_t'($urandom_range(0, 1)) << (9 * l);
    return page;
  endfunction

  function automatic wc_entry_t random_entry();
    wc_entry_t e;
    e       = '0;
    e.kind  = wc_kind_e'($urandom_range(0, 2));
    e.level = (e.kind == WcGpa) ? $urandom_range(0, 3) : $urandom_range(1, 3);
    e.page  = random_page();
    e.virt  = (e.kind != WcVs) || $urandom_range(0, 1);
    e.asid  = (e.kind == WcVs) ? asid_t'($urandom_range(1, 2)) : '0;
    e.vmid  = e.virt ? vmid_t'($urandom_range(1, 2)) : '0;
    e.g     = (e.kind == WcVs) && $urandom_range(0, 3) == 0;
    e.core  = core_id_t'($urandom_range(0, 1));
    e.ppn   = ppn_t'({$urandom(), $urandom()});
    e.gperm = (e.kind == WcGpa) ? gperm_t'($urandom_range(1, 7)) : '0;
    if (e.kind != WcGpa) e.page = vpn_t'((longint'(e.page) >> (9 * e.level)) << (9 * e.level));
    return e;
  endfunction

  function automatic wc_entry_t random_probe();
    wc_entry_t p;
    p       = random_entry();
    p.page  = random_page();
    p.level = $urandom_range(0, 3) == 0 ? 2'd2 : 2'd3;
    p.g     = 1'b0;
    return p;
  endfunction

  function automatic scope_t random_scope();
    scope_t sc;
    sc      = '0;
    sc.kind = scope_kind_e'($urandom_range(0, 6));
    sc.virt = $urandom_range(0, 1);
    if (sc.kind inside {ScopeVmid, ScopeVmidAddr, ScopeGpa}) sc.virt = 1'b1;
    sc.vpn  = random_page();
    sc.asid = asid_t'($urandom_range(1, 2));
    sc.vmid = vmid_t'($urandom_range(1, 2));
    return sc;
  endfunction

  task automatic drive_fill(wc_entry_t e, bit stale);
    fill_valid  <= 1'b1;
    fill.entry  <= e;
    fill.epoch  <= stale ? next_epoch - epoch_t'($urandom_range(1, 100)) : next_epoch;
  endtask

  task automatic drive_scope(scope_t sc);
    next_epoch++;
    scope_valid <= 1'b1;
    scope       <= sc;
    epoch       <= next_epoch;
  endtask

  task automatic drive_lookup(wc_entry_t probe, bit mxr);
    lookup_valid <= 1'b1;
    lookup_probe <= probe;
    lookup_mxr   <= mxr;
  endtask

  // One cycle of random traffic
  task automatic random_cycle(int fill_pct, int scope_pct, int stale_pct);
    idle();
    if ($urandom_range(0, 99) < 60) drive_lookup(random_probe(), $urandom_range(0, 1));
    if ($urandom_range(0, 99) < fill_pct) drive_fill(random_entry(), $urandom_range(0, 99) < stale_pct);
    if ($urandom_range(0, 99) < scope_pct) drive_scope(random_scope());
    step();
  endtask

  // Directed: hits at every level of each kind, the longest match, the top
  // level of an Sv39 walk, the MXR check of a GPA entry
  task automatic test_levels();
    wc_entry_t e;
    wc_entry_t probe;
    vpn_t      page;
    page = bases[0];
    for (int kind = 0; kind < 2; kind++) begin
      for (int level = 3; level >= 1; level--) begin
        idle();
        e       = '0;
        e.kind  = wc_kind_e'(kind);
        e.level = level;
        e.page  = vpn_t'((longint'(page) >> (9 * level)) << (9 * level));
        e.virt  = kind != 0;
        e.vmid  = e.virt ? vmid_t'(1) : '0;
        e.asid  = (kind == 0) ? asid_t'(1) : '0;
        e.ppn   = ppn_t'(100 * kind + level);
        drive_fill(e, 0);
        step();
        // every prefix length of the page, deepest first
        for (int probe_level = 0; probe_level < NumLevels; probe_level++) begin
          idle();
          probe       = e;
          probe.level = 2'd3;
          probe.page  = page ^ (vpn_t'(1) << (9 * probe_level));
          drive_lookup(probe, 0);
          step();
        end
        idle();
        probe       = e;
        probe.level = 2'd2;
        probe.page  = page;
        drive_lookup(probe, 0);
        step();
      end
    end
    for (int level = 0; level < NumLevels; level++) begin
      idle();
      e       = '0;
      e.kind  = WcGpa;
      e.level = level;
      e.page  = page ^ vpn_t'(level);
      e.virt  = 1'b1;
      e.vmid  = vmid_t'(1);
      e.ppn   = ppn_t'(200 + level);
      e.gperm = (level == 2) ? 3'b001 : 3'b100;
      drive_fill(e, 0);
      step();
      for (int mxr = 0; mxr < 2; mxr++) begin
        idle();
        probe       = e;
        probe.level = 2'd3;
        probe.gperm = '0;
        drive_lookup(probe, mxr);
        step();
      end
    end
    idle();
    step();
    for (int l = 1; l < NumLevels; l++) begin
      if (level_hits[l] == 0) fail($sformatf("no hit at level %0d", l));
    end
    if (kind_hits[WcVs] == 0 || kind_hits[WcG] == 0 || kind_hits[WcGpa] == 0) fail("a kind never hit");
    if (misses == 0) fail("no miss");
  endtask

  // Directed: a fill that overlaps an entry replaces it, a global fill
  // replaces the entries of every ASID, and replacement moves only on fills
  task automatic test_duplicates();
    wc_entry_t e;
    int        repl_before;
    e       = '0;
    e.kind  = WcVs;
    e.level = 2'd2;
    e.page  = vpn_t'((longint'(bases[1]) >> 18) << 18);
    for (int asid = 1; asid <= 3; asid++) begin
      idle();
      e.asid = asid_t'(asid);
      e.ppn  = ppn_t'(asid);
      drive_fill(e, 0);
      step();
    end
    idle();
    e.ppn = ppn_t'(7);
    drive_fill(e, 0);
    step();
    idle();
    e.g   = 1'b1;
    e.ppn = ppn_t'(9);
    drive_fill(e, 0);
    step();
    idle();
    step();
    if ($countones(u_cache.valid_q) != 1) fail("a global fill left overlapping entries behind");
    // fill up, then only pointer fills move the pointer
    for (int i = 0; i < 3 * Entries; i++) begin
      idle();
      drive_fill(random_entry(), 0);
      step();
    end
    repl_before = model_repl;
    for (int i = 0; i < 200; i++) begin
      idle();
      drive_lookup(random_probe(), 1);
      step();
    end
    idle();
    step();
    if (model_repl != repl_before) fail("replacement moved without a fill");
    if (fills_replacing < 2) fail("no duplicate fill replaced an entry");
    if (pointer_fills == 0) fail("the replacement pointer was never used");
  endtask

  // Directed and random: scopes of every kind, fills in the cycle of a scope
  // and fills with a stale epoch
  task automatic test_scopes();
    for (int round = 0; round < 400; round++) begin
      for (int i = 0; i < Entries; i++) begin
        idle();
        drive_fill(random_entry(), 0);
        step();
      end
      idle();
      drive_scope(random_scope());
      if (round % 2 == 0) drive_fill(random_entry(), 0);
      step();
      idle();
      if (round % 3 == 0) drive_fill(random_entry(), 1);
      step();
    end
    idle();
    step();
    for (int k = 0; k < 7; k++) begin
      if (cleaned[k] == 0) fail($sformatf("scope kind %0d never cleaned an entry", k));
    end
    if (fills_covered == 0) fail("no fill met a scope that covers it");
    if (fills_stale == 0) fail("no stale fill");
    if (fills_slot_dropped == 0) fail("no fill dropped in its slot");
  endtask

  // Directed: a GPA entry is cleaned by a scope by guest physical address at
  // any 4 KiB page of the G-stage leaf it came from, and kept by one at the
  // next page past that leaf
  task automatic test_gpa_scope();
    int cleaned_here;
    int kept_here;
    cleaned_here = 0;
    kept_here    = 0;
    for (int round = 0; round < 24; round++) begin
      wc_entry_t e;
      wc_entry_t probe;
      scope_t    sc;
      int        level;
      bit        in_leaf;
      longint    other;
      level  = round % 3;
      in_leaf = (round / 3) % 2 == 0;
      e       = '0;
      e.kind  = WcGpa;
      e.level = level;
      e.page  = vpn_t'({$urandom(), $urandom()});
      e.virt  = 1'b1;
      e.vmid  = vmid_t'(1);
      e.ppn   = ppn_t'({$urandom(), $urandom()});
      e.gperm = 3'b100;
      // another 4 KiB page under the same leaf, or the first page past it
      if (in_leaf && level > 0) begin
        do other = longint'($urandom()) % (64'd1 << (9 * level));
        while (other == longint'(e.page) % (64'd1 << (9 * level)));
      end
      sc      = '0;
      sc.kind = ScopeGpa;
      sc.virt = 1'b1;
      sc.vmid = vmid_t'(1);
      if (in_leaf && level > 0) begin
        sc.vpn = vpn_t'((longint'(e.page) >> (9 * level) << (9 * level)) | other);
      end else begin
        sc.vpn = vpn_t'(((longint'(e.page) >> (9 * level)) ^ 1) << (9 * level));
        in_leaf = 0;
      end
      idle();
      drive_fill(e, 0);
      step();
      idle();
      drive_scope(sc);
      step();
      probe       = e;
      probe.level = 2'd3;
      probe.gperm = '0;
      idle();
      drive_lookup(probe, 0);
      step();
      if (hit == in_leaf) begin
        fail($sformatf("GPA entry of a level %0d leaf at %h, scope at %h: hit %0d", level, e.page,
                       sc.vpn, hit));
      end
      if (in_leaf) cleaned_here++;
      else kept_here++;
    end
    idle();
    step();
    if (cleaned_here != 8 || kept_here != 16) fail("not every case was made");
  endtask

  task automatic test_random(int cycles);
    for (int i = 0; i < cycles; i++) begin
      if (i % 2000 == 0) shared_ids <= $urandom_range(0, 1);
      random_cycle(30, 5, 10);
    end
    idle();
    step();
    if (lookups < cycles / 4 || fills_landed < cycles / 10) fail("too little traffic");
  endtask

  // Reset while a fill is presented, then a fill and a lookup in the first
  // cycles after reset
  task automatic test_reset();
    for (int round = 0; round < 5; round++) begin
      for (int i = 0; i < 50 + 20 * round; i++) random_cycle(60, 5, 5);
      idle();
      drive_fill(random_entry(), 0);
      rst_n <= 1'b0;
      step();
      for (int i = 0; i < round + 1; i++) begin
        idle();
        drive_fill(random_entry(), 0);
        step();
      end
      if (u_cache.valid_q != '0 || u_cache.repl_q != '0) fail("state left after reset");
      rst_n <= 1'b1;
      idle();
      drive_fill(random_entry(), 0);
      step();
      idle();
      drive_fill(random_entry(), 0);
      drive_lookup(random_probe(), 0);
      step();
      if (fills_landed == 0) fail("no fill after reset");
    end
    for (int i = 0; i < 500; i++) random_cycle(30, 5, 10);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    string test_name;
    int    cycles;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    bases[0]     = vpn_t'({$urandom(), $urandom()});
    bases[1]     = bases[0] ^ (vpn_t'(1) << 30);
    next_epoch   = epoch_t'($urandom());
    shared_ids   = 1'b0;
    lookup_valid = 1'b0;
    lookup_probe = '0;
    lookup_mxr   = 1'b0;
    fill_valid   = 1'b0;
    fill         = '0;
    scope_valid  = 1'b0;
    scope        = '0;
    epoch        = next_epoch;
    errors       = 0;
    model_reset();
    rst_n = 1'b1;
    #0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    step();
    step();

    case (test_name)
      "levels":     test_levels();
      "duplicates": test_duplicates();
      "scopes":     test_scopes();
      "gpa_scope":  test_gpa_scope();
      "random":     test_random(cycles);
      "reset":      test_reset();
      default:      $fatal(1, "unknown test %s", test_name);
    endcase

    $display(
        "%s: %0d lookups (%0d misses, hits by level %0d %0d %0d %0d), %0d fills landed (%0d replacing, %0d by pointer), %0d stale, %0d covered (%0d left their slots invalid)",
        test_name, lookups, misses, level_hits[0], level_hits[1], level_hits[2], level_hits[3],
        fills_landed, fills_replacing, pointer_fills, fills_stale, fills_covered,
        fills_slot_dropped);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "watchdog");
  end

endmodule
