// Directed and random tests of tb_l1_shadow

// Looks a page up and checks the answer of one unit in T+2, besides the
// model's check of every unit.
task automatic lookup_expect(int unit, vpn_t vpn, tlb_ctx_t ctx, access_e access,
                             bit hit, tlb_entry_t entry, string what);
  logic       got_hit;
  tlb_entry_t got_entry;
  drive_lookup(vpn, ctx, access, retire_ptr);
  step();
  got_hit   = (unit == UnitItlb) ? itlb_hit : (unit == UnitDtlb) ? dtlb_hit : shadow_hit;
  got_entry = (unit == UnitItlb) ? itlb_entry : (unit == UnitDtlb) ? dtlb_entry : shadow_entry;
  if (got_hit !== hit) fail($sformatf("%s: hit %b, expected %b", what, got_hit, hit));
  else if (hit && got_entry !== entry) fail($sformatf("%s: wrong entry", what));
endtask

function automatic int count_valid(int unit);
  int count;
  count = 0;
  if (unit == UnitItlb) foreach (u_itlb.valid_q[i]) count += u_itlb.valid_q[i];
  if (unit == UnitDtlb) foreach (u_dtlb.valid_q[i]) count += u_dtlb.valid_q[i];
  if (unit == UnitShadow) foreach (u_shadow.valid_q[i]) count += u_shadow.valid_q[i];
  return count;
endfunction

// distinct 4 KiB pages for filling a structure
function automatic vpn_t fill_vpn(int index);
  return (pool[6] ^ vpn_t'(1 << 27)) + vpn_t'(index * 5);
endfunction

task automatic fill_l1(int unit, int entries);
  for (int i = 0; i < entries; i++) begin
    promote(unit, make_entry(fill_vpn(i), Level4K, 1, 1'b0, 1'b0, '0));
  end
  expect_true(count_valid(unit) == entries, "L1 not full after filling");
endtask

// ---------------------------------------------------------------------------
task automatic test_pages();
  tlb_ctx_t   ctx;
  tlb_entry_t small_page;
  tlb_entry_t mid_page;
  tlb_entry_t huge_page;
  tlb_entry_t user_page;
  tlb_entry_t exec_page;
  ctx        = make_ctx(1, 1'b0, '0);
  small_page = make_entry(pool[0], Level4K, 1, 1'b0, 1'b0, '0);
  mid_page   = make_entry(pool[4], Level2M, 1, 1'b0, 1'b0, '0);
  huge_page  = make_entry(pool[6], Level1G, 1, 1'b0, 1'b0, '0);
  promote(UnitDtlb, small_page);
  promote(UnitDtlb, mid_page);
  promote(UnitDtlb, huge_page);
  promote(UnitItlb, small_page);
  promote(UnitShadow, mid_page);

  lookup_expect(UnitDtlb, pool[0], ctx, AccLoad, 1, small_page, "4 KiB page");
  lookup_expect(UnitDtlb, pool[0] ^ vpn_t'(1), ctx, AccLoad, 0, small_page, "next 4 KiB page");
  lookup_expect(UnitDtlb, pool[4] ^ vpn_t'(9'h0ab), ctx, AccStore, 1, mid_page, "inside 2 MiB");
  lookup_expect(UnitDtlb, pool[4] ^ vpn_t'(1 << 9), ctx, AccLoad, 0, mid_page, "next 2 MiB");
  lookup_expect(UnitDtlb, pool[6] ^ vpn_t'(18'h2_3456), ctx, AccAmo, 1, huge_page, "inside 1 GiB");
  lookup_expect(UnitDtlb, pool[6] ^ vpn_t'(1 << 18), ctx, AccLoad, 0, huge_page, "next 1 GiB");
  lookup_expect(UnitItlb, pool[0], ctx, AccFetch, 1, small_page, "fetch 4 KiB");
  lookup_expect(UnitItlb, pool[4], ctx, AccFetch, 0, mid_page, "fetch misses the ITLB");

  // permissions: user page from S-mode with and without SUM, MXR on execute-only
  user_page        = make_entry(pool[1], Level4K, 1, 1'b0, 1'b0, '0);
  user_page.perm.u = 1'b1;
  exec_page        = make_entry(pool[3], Level4K, 1, 1'b0, 1'b0, '0);
  exec_page.perm   = '{r: 1'b0, w: 1'b0, x: 1'b1, u: 1'b0, a: 1'b1, d: 1'b0};
  promote(UnitDtlb, user_page);
  promote(UnitDtlb, exec_page);
  lookup_expect(UnitDtlb, pool[1], ctx, AccLoad, 1, user_page, "user page");
  expect_true(!dtlb_perm_ok, "S-mode load of a user page without SUM");
  lk_sum = 1'b1;
  lookup_expect(UnitDtlb, pool[1], ctx, AccLoad, 1, user_page, "user page, SUM");
  expect_true(dtlb_perm_ok, "S-mode load of a user page with SUM");
  lk_mxr = 1'b1;
  lookup_expect(UnitDtlb, pool[3], ctx, AccLoad, 1, exec_page, "execute-only, MXR");
  expect_true(dtlb_perm_ok, "load of an execute-only page with MXR");
  lookup_expect(UnitDtlb, pool[3], ctx, AccLoad, 1, exec_page, "execute-only");
  expect_true(!dtlb_perm_ok, "load of an execute-only page");
  lookup_expect(UnitDtlb, pool[3], ctx, AccStore, 0, exec_page, "store to a clean page misses");
endtask

// ---------------------------------------------------------------------------
task automatic test_contexts();
  tlb_entry_t private_page;
  tlb_entry_t global_page;
  tlb_entry_t guest_page;
  tlb_entry_t other_core;
  private_page = make_entry(pool[0], Level4K, 1, 1'b0, 1'b0, '0);
  global_page  = make_entry(pool[4], Level2M, 1, 1'b1, 1'b0, '0);
  guest_page   = make_entry(pool[2], Level4K, 1, 1'b0, 1'b1, 4);
  other_core   = make_entry(pool[3], Level4K, 1, 1'b0, 1'b0, '0);
  other_core.core = core_id_t'(CoreId + 1);
  promote(UnitDtlb, private_page);
  promote(UnitDtlb, global_page);
  promote(UnitDtlb, guest_page);
  promote(UnitDtlb, other_core);

  lookup_expect(UnitDtlb, pool[0], make_ctx(1, 0, 0), AccLoad, 1, private_page, "own ASID");
  lookup_expect(UnitDtlb, pool[0], make_ctx(2, 0, 0), AccLoad, 0, private_page, "other ASID");
  lookup_expect(UnitDtlb, pool[5], make_ctx(2, 0, 0), AccLoad, 1, global_page, "global page");
  lookup_expect(UnitDtlb, pool[5], make_ctx(2, 1, 4), AccLoad, 0, global_page, "global page, V=1");
  lookup_expect(UnitDtlb, pool[2], make_ctx(1, 1, 4), AccLoad, 1, guest_page, "own VMID");
  lookup_expect(UnitDtlb, pool[2], make_ctx(1, 1, 5), AccLoad, 0, guest_page, "other VMID");
  lookup_expect(UnitDtlb, pool[2], make_ctx(1, 0, 0), AccLoad, 0, guest_page, "guest page, V=0");
  lookup_expect(UnitDtlb, pool[3], make_ctx(1, 0, 0), AccLoad, 0, other_core, "other core");
  lk_shared = 1'b1;
  lookup_expect(UnitDtlb, pool[3], make_ctx(1, 0, 0), AccLoad, 1, other_core, "shared IDs");
endtask

// ---------------------------------------------------------------------------
task automatic test_inv_port();
  tlb_ctx_t   ctx;
  tlb_entry_t page;
  ctx  = make_ctx(1, 1'b0, '0);
  page = make_entry(pool[0], Level4K, 1, 1'b0, 1'b0, '0);
  promote(UnitDtlb, page);

  // a lookup in the cycle a fence cleans its entry misses
  drive_lookup(pool[0], ctx, AccLoad, retire_ptr);
  drive_inv(ScopeAddr, 1'b0, pool[0], '0, '0);
  step();
  expect_true(!dtlb_hit, "hit on an entry cleaned in T+1");

  // a lookup one cycle snapshot the fence answers in the fence cycle
  promote(UnitDtlb, page);
  drive_lookup(pool[0], ctx, AccLoad, retire_ptr);
  step();
  drive_inv(ScopeAll, 1'b0, '0, '0, '0);
  expect_true(dtlb_hit && dtlb_entry == page, "T+2 answer in the fence cycle");
  step();
  expect_true(count_valid(UnitDtlb) == 0, "DTLB not empty after a full fence");

  // lookups every cycle while fences of every kind run
  for (int i = 0; i < 8; i++) begin
    promote(i % 2 ? UnitItlb : UnitDtlb, random_entry());
  end
  for (int i = 0; i < 200; i++) begin
    drive_lookup(pool[$urandom_range(0, 7)], make_ctx(asid_t'($urandom_range(1, 2)),
                 $urandom_range(0, 3) == 0, vmid_t'($urandom_range(4, 5))), random_access(),
                 retire_ptr);
    if (i % 3 == 0) begin
      drive_inv(scope_kind_e'($urandom_range(0, 5)), $urandom_range(0, 1),
                pool[$urandom_range(0, 7)], asid_t'($urandom_range(1, 2)),
                vmid_t'($urandom_range(4, 5)));
    end
    if (i % 5 == 0) begin
      drive_insert(random_entry(), 1'b1, retire_ptr - 1'b1, 1'b1, retire_ptr - 1'b1);
    end
    step();
  end
endtask

// ---------------------------------------------------------------------------
// DR-01 in the L1: a staged promotion writes the slot that a lookup matches
// in the same cycle. The victim is the replacement pointer, whatever the
// lookup matched, and the lookup answers with the old entry.
task automatic test_dr01_l1();
  tlb_ctx_t   ctx;
  tlb_entry_t old_page;
  tlb_entry_t new_page;
  tlb_entry_t covering;
  ctx = make_ctx(1, 1'b0, '0);
  fill_l1(UnitDtlb, DtlbEntries);
  expect_true(u_dtlb.rr_ptr_q == 0, "pointer moved while filling free slots");

  for (int round = 0; round < 3; round++) begin
    int victim;
    victim   = m_l1_rr[UnitDtlb];
    old_page = m_l1_entry[UnitDtlb][victim];
    new_page = make_entry(pool[round], Level4K, 1, 1'b0, 1'b0, '0);
    drive_insert(new_page, 1'b0, '0, 1'b1, retire_ptr - 1'b1);
    step();
    step();
    expect_true(dtlb_ins_valid && dtlb_ins_entry == new_page, "promotion not staged");
    drive_lookup(old_page.vpn, ctx, AccLoad, retire_ptr);
    step();
    expect_true(dtlb_hit && dtlb_entry == old_page, "lookup lost the entry it matched");
    expect_true(u_dtlb.entry_q[victim] == new_page, "promotion did not take the pointer slot");
    expect_true(int'(u_dtlb.rr_ptr_q) == victim + 1, "pointer did not move");
    lookup_expect(UnitDtlb, old_page.vpn, ctx, AccLoad, 0, old_page, "evicted page");
  end

  // a promotion that overlaps the matched entry takes its slot
  old_page = make_entry(pool[5], Level4K, 2, 1'b0, 1'b0, '0);
  promote(UnitDtlb, old_page);
  covering = make_entry(pool[5], Level2M, 2, 1'b0, 1'b0, '0);
  drive_insert(covering, 1'b0, '0, 1'b1, retire_ptr - 1'b1);
  step();
  step();
  drive_lookup(pool[5], make_ctx(2, 1'b0, '0), AccLoad, retire_ptr);
  step();
  expect_true(dtlb_hit && dtlb_entry == old_page, "overlap replacement changed the T+2 answer");
  lookup_expect(UnitDtlb, pool[5], make_ctx(2, 1'b0, '0), AccLoad, 1, covering, "covering page");
endtask

// ---------------------------------------------------------------------------
// DR-01 in the shadow buffer: a full buffer replaces the slot a lookup
// matches in that cycle, and the lookup's claim does not save it.
task automatic test_dr01_shadow();
  tlb_ctx_t   ctx;
  tlb_entry_t pages [ShadowEntries];
  tlb_entry_t fresh;
  int         youngest;
  ctx = make_ctx(1, 1'b0, '0);
  head = retire_ptr + rob_idx_t'(ShadowEntries + 40);
  for (int i = 0; i < ShadowEntries; i++) begin
    pages[i] = make_entry(fill_vpn(i), Level4K, 1, 1'b0, 1'b0, '0);
    drive_insert(pages[i], 1'b0, '0, 1'b1, retire_ptr + rob_idx_t'(10 + i));
    step();
  end
  expect_true(count_valid(UnitShadow) == ShadowEntries, "shadow buffer not full");
  youngest = -1;
  foreach (m_se[i]) if (m_sv[i] && m_se[i] == pages[ShadowEntries-1]) youngest = i;

  fresh = make_entry(pool[0], Level4K, 1, 1'b0, 1'b0, '0);
  drive_lookup(pages[ShadowEntries-1].vpn, ctx, AccLoad, retire_ptr + 1'b1);
  drive_insert(fresh, 1'b0, '0, 1'b1, retire_ptr + 5);
  step();
  expect_true(shadow_hit && shadow_entry == pages[ShadowEntries-1],
              "shadow lookup lost the entry it matched");
  expect_true(youngest >= 0 && u_shadow.entry_q[youngest] == fresh,
              "new entry did not replace the youngest");
  expect_true(u_shadow.dtlb_owner_q[youngest].rob == retire_ptr + 5,
              "claim of the replaced entry reached the new one");
  lookup_expect(UnitShadow, pages[ShadowEntries-1].vpn, ctx, AccLoad, 0, fresh, "replaced page");
endtask

// ---------------------------------------------------------------------------
task automatic test_duplicate();
  tlb_ctx_t   ctx;
  tlb_entry_t small_page;
  tlb_entry_t mid_page;
  tlb_entry_t inner;
  tlb_entry_t again;
  tlb_entry_t global_page;
  ctx        = make_ctx(1, 1'b0, '0);
  small_page = make_entry(pool[0], Level4K, 1, 1'b0, 1'b0, '0);
  mid_page   = make_entry(pool[0], Level2M, 1, 1'b0, 1'b0, '0);
  inner      = make_entry(pool[1], Level4K, 1, 1'b0, 1'b0, '0);
  again      = make_entry(pool[1], Level4K, 1, 1'b0, 1'b0, '0);
  promote(UnitDtlb, make_entry(pool[6], Level4K, 1, 1'b0, 1'b0, '0));
  promote(UnitDtlb, small_page);
  promote(UnitDtlb, make_entry(pool[2], Level4K, 1, 1'b0, 1'b0, '0));
  expect_true(count_valid(UnitDtlb) == 3, "three pages");

  // a 2 MiB page replaces the 4 KiB pages inside it
  promote(UnitDtlb, mid_page);
  expect_true(count_valid(UnitDtlb) == 2, "2 MiB page left a duplicate");
  lookup_expect(UnitDtlb, pool[0], ctx, AccLoad, 1, mid_page, "covered page");
  lookup_expect(UnitDtlb, pool[2], ctx, AccLoad, 1, mid_page, "second covered page");

  // a 4 KiB page inside replaces the 2 MiB page
  promote(UnitDtlb, inner);
  expect_true(count_valid(UnitDtlb) == 2, "4 KiB page left a duplicate");
  lookup_expect(UnitDtlb, pool[0], ctx, AccLoad, 0, mid_page, "2 MiB page is gone");

  // the same page twice keeps the newer translation
  promote(UnitDtlb, again);
  expect_true(count_valid(UnitDtlb) == 2, "same page twice");
  lookup_expect(UnitDtlb, pool[1], ctx, AccLoad, 1, again, "newer translation");

  // a global and a private entry of one page both stay, one is selected
  global_page = make_entry(pool[1], Level4K, 2, 1'b1, 1'b0, '0);
  promote(UnitDtlb, global_page);
  expect_true(count_valid(UnitDtlb) == 3, "global entry");
  lookup_expect(UnitDtlb, pool[1], ctx, AccLoad, 1, again, "lowest slot of two matches");
  lookup_expect(UnitDtlb, pool[1], make_ctx(3, 0, 0), AccLoad, 1, global_page, "global only");

  // the same in the ITLB and with a promotion every cycle
  for (int i = 0; i < 60; i++) begin
    drive_insert(random_entry(), 1'b1, retire_ptr - 1'b1, 1'b1, retire_ptr - 1'b1);
    drive_lookup(pool[$urandom_range(0, 7)], make_ctx(1, 0, 0), random_access(), retire_ptr);
    step();
  end
endtask

// ---------------------------------------------------------------------------
// DR-02: an older load hits a shadow entry owned by a younger one, and the
// younger one is squashed in the same cycle or one cycle later.
task automatic test_dr02();
  tlb_ctx_t   ctx;
  tlb_entry_t page;
  rob_idx_t   older;
  rob_idx_t   younger;
  ctx  = make_ctx(1, 1'b0, '0);
  for (int variant = 0; variant < 3; variant++) begin
    page    = make_entry(pool[variant], Level4K, 1, 1'b0, 1'b0, '0);
    older   = retire_ptr + 5;
    younger = retire_ptr + 20;
    head    = retire_ptr + 30;
    drive_insert(page, 1'b0, '0, 1'b1, younger);
    step();
    if (variant < 2) drive_lookup(page.vpn, ctx, AccLoad, older);
    if (variant == 0) begin
      squash_valid = 1'b1;
      squash_idx   = retire_ptr + 10;
    end
    step();
    if (variant > 0) begin
      squash_valid = 1'b1;
      squash_idx   = retire_ptr + 10;
    end
    step();
    head = retire_ptr + 11;
    if (variant < 2) begin
      expect_true(count_valid(UnitShadow) == 1, "entry dropped although an older load used it");
      retire_to(older + 1'b1);
      step();
      step();
      step();
      expect_true(count_valid(UnitDtlb) == variant + 1, "no promotion after the older load");
    end else begin
      expect_true(count_valid(UnitShadow) == 0, "entry of a squashed owner kept");
    end
  end
endtask

// ---------------------------------------------------------------------------
task automatic test_full_replace();
  tlb_entry_t pages [ShadowEntries];
  tlb_entry_t fresh;
  tlb_entry_t snapshot [ShadowEntries];
  head = retire_ptr + rob_idx_t'(ShadowEntries + 60);
  for (int i = 0; i < ShadowEntries; i++) begin
    pages[i] = make_entry(fill_vpn(i), Level4K, 1, 1'b0, 1'b0, '0);
    drive_insert(pages[i], 1'b1, retire_ptr + rob_idx_t'(40 - i), 1'b1,
                 retire_ptr + rob_idx_t'(10 + i));
    step();
  end
  foreach (snapshot[i]) snapshot[i] = m_se[i];

  // younger than every owner: not inserted
  fresh = make_entry(pool[0], Level4K, 1, 1'b0, 1'b0, '0);
  drive_insert(fresh, 1'b0, '0, 1'b1, retire_ptr + rob_idx_t'(50));
  step();
  // as young as the youngest: not inserted
  drive_insert(fresh, 1'b1, retire_ptr + rob_idx_t'(25), 1'b0, '0);
  step();
  foreach (snapshot[i]) expect_true(u_shadow.entry_q[i] == snapshot[i], "younger insert replaced");

  // older than the youngest: replaces it (entry 15 has oldest owner 25)
  drive_insert(fresh, 1'b0, '0, 1'b1, retire_ptr + rob_idx_t'(24));
  step();
  foreach (snapshot[i]) begin
    if (snapshot[i] == pages[ShadowEntries-1]) expect_true(u_shadow.entry_q[i] == fresh,
                                                         "youngest not replaced");
    else expect_true(u_shadow.entry_q[i] == snapshot[i], "wrong entry replaced");
  end

  // entries whose owner retired are never replaced
  retire_to(retire_ptr + rob_idx_t'(12));
  step();
  repeat (4) step();
  drive_insert(make_entry(pool[1], Level4K, 1, 1'b0, 1'b0, '0), 1'b0, '0, 1'b1, retire_ptr);
  step();
  expect_true(count_valid(UnitDtlb) == 2, "retired owners not promoted");
  for (int k = 0; k < 2; k++) begin
    bit found;
    found = 1'b0;
    foreach (u_shadow.entry_q[i]) found |= u_shadow.valid_q[i] && u_shadow.entry_q[i] == pages[k];
    expect_true(found, "entry with a retired owner replaced");
  end
endtask

// ---------------------------------------------------------------------------
// DR-06: a wrong-path access of the other kind hits an entry, is squashed,
// and the entry is promoted only into the L1 of the access that retired.
task automatic test_dr06();
  tlb_ctx_t   ctx;
  tlb_entry_t page;
  ctx = make_ctx(1, 1'b0, '0);
  for (int reverse = 0; reverse < 2; reverse++) begin
    rob_idx_t owner;
    rob_idx_t wrong;
    page  = make_entry(pool[reverse], Level4K, 1, 1'b0, 1'b0, '0);
    owner = retire_ptr + 2;
    wrong = retire_ptr + 8;
    head  = retire_ptr + 12;
    drive_insert(page, reverse == 0, owner, reverse == 1, owner);
    step();
    drive_lookup(page.vpn, ctx, reverse == 0 ? AccLoad : AccFetch, wrong);
    step();
    squash_valid = 1'b1;
    squash_idx   = retire_ptr + 4;
    step();
    head = retire_ptr + 5;
    retire_to(owner + 1'b1);
    step();
    repeat (3) step();
    expect_true(count_valid(UnitItlb) == 1, "ITLB promotion");
    expect_true(count_valid(UnitDtlb) == reverse, "DTLB promotion");
    expect_true(count_valid(UnitShadow) == 0, "entry not freed");
  end
  expect_true(u_itlb.entry_q[0].vpn == pool[0], "ITLB holds the fetch page");
  expect_true(u_dtlb.entry_q[0].vpn == pool[1], "DTLB holds the load page");
endtask

// ---------------------------------------------------------------------------
// DR-08: a squash of everything at the head, then the same ROB index again;
// also a retire and a squash of everything in one cycle.
task automatic test_dr08();
  tlb_ctx_t ctx;
  rob_idx_t first;
  ctx   = make_ctx(1, 1'b0, '0);
  first = retire_ptr;
  head  = retire_ptr + 20;
  for (int i = 0; i < 6; i++) begin
    drive_insert(make_entry(pool[i], Level4K, 1, 1'b0, 1'b0, '0), i % 2, retire_ptr + i,
                 1'b1, retire_ptr + rob_idx_t'(i * 3));
    step();
  end
  squash_valid = 1'b1;
  squash_idx   = retire_ptr - 1'b1;
  step();
  head = retire_ptr;
  expect_true(count_valid(UnitShadow) == 0, "squash of everything left entries");

  // the head index is used again by a new instruction
  drive_insert(make_entry(pool[7], Level4K, 1, 1'b0, 1'b0, '0), 1'b0, '0, 1'b1, first);
  step();
  retire_to(first + 1'b1);
  step();
  repeat (2) step();
  expect_true(count_valid(UnitDtlb) == 1 && u_dtlb.entry_q[0].vpn == pool[7],
              "reused ROB index not promoted");

  // retire and squash of everything in one cycle: the retired owner stays
  head = retire_ptr + 10;
  drive_insert(make_entry(pool[3], Level4K, 1, 1'b0, 1'b0, '0), 1'b0, '0, 1'b1, retire_ptr);
  step();
  drive_insert(make_entry(pool[4], Level4K, 1, 1'b0, 1'b0, '0), 1'b0, '0, 1'b1, retire_ptr + 1);
  step();
  retire_to(retire_ptr + 1'b1);
  squash_valid = 1'b1;
  squash_idx   = retire_ptr - 1'b1;
  step();
  head = retire_ptr;
  repeat (3) step();
  expect_true(count_valid(UnitDtlb) == 2, "retired owner lost to a same-cycle squash");
  expect_true(count_valid(UnitShadow) == 0, "squashed entry kept");
endtask

// ---------------------------------------------------------------------------
// Owners retiring in one cycle are promoted in ROB order, whatever their slots.
task automatic test_order();
  int order [4] = '{3, 1, 2, 0};
  head = retire_ptr + 10;
  for (int i = 0; i < 4; i++) begin
    drive_insert(make_entry(pool[i], Level4K, 1, 1'b0, 1'b0, '0), 1'b0, '0, 1'b1,
                 retire_ptr + rob_idx_t'(order[i]));
    step();
  end
  retire_to(retire_ptr + 4);
  step();
  repeat (6) step();
  for (int k = 0; k < 4; k++) begin
    int slot;
    slot = -1;
    foreach (order[i]) if (order[i] == k) slot = i;
    expect_true(u_dtlb.entry_q[k].vpn == pool[slot], $sformatf("promotion %0d out of order", k));
  end
  expect_true(prm_valid == 1'b0 && count_valid(UnitShadow) == 0, "slice records left");
endtask

// ---------------------------------------------------------------------------
task automatic random_cycles(int count, output int hits, output int promotions);
  hits       = 0;
  promotions = 0;
  for (int c = 0; c < count; c++) begin
    int live;
    live = int'(rob_age(head, retire_ptr));
    if ($urandom_range(0, 9) < (wide ? 2 : 4) && live > 0) begin
      retire_to(retire_ptr + rob_idx_t'($urandom_range(1, (live < 3) ? live : 3)));
    end
    live = int'(rob_age(head, retire_ptr));
    if ($urandom_range(0, 99) < 4) begin
      squash_valid = 1'b1;
      squash_idx   = retire_ptr - 1'b1 + rob_idx_t'($urandom_range(0, live));
      head         = squash_idx + 1'b1;
    end
    if ($urandom_range(0, 9) < 7) begin
      lk_shared = $urandom_range(0, 9) == 0;
      lk_priv   = $urandom_range(0, 1) ? PrivS : PrivU;
      lk_sum    = $urandom_range(0, 1);
      lk_mxr    = $urandom_range(0, 1);
      lk_gmxr   = $urandom_range(0, 1);
      drive_lookup(random_vpn(),
                   make_ctx(asid_t'($urandom_range(1, 2)), $urandom_range(0, 7) == 0,
                            vmid_t'($urandom_range(4, 5))),
                   random_access(), live_rob());
    end
    if ($urandom_range(0, 9) < (wide ? 5 : 3)) begin
      drive_insert(random_entry(), $urandom_range(0, 1), live_rob(), $urandom_range(0, 4) != 0,
                   live_rob());
      // the miss came from some 4 KiB page of the translation
      ins.slice = slice_hash(ins.entry.vpn | (random_vpn() & ~level_mask(ins.entry.level)), Slices);
      if (ins.from_walk) ins.fills = random_fills(ins.entry);
      if ($urandom_range(0, 19) == 0) ins.epoch = epoch - 1'b1;
    end
    if ($urandom_range(0, 99) < 3) begin
      drive_inv(scope_kind_e'($urandom_range(0, 6)), $urandom_range(0, 3) == 0,
                pool[$urandom_range(0, 7)], asid_t'($urandom_range(1, 2)),
                vmid_t'($urandom_range(4, 5)));
    end
    prm_ready = $urandom_range(0, 3) != 0;
    wc_ready  = $urandom_range(0, 3) != 0;
    step();
    hits       += itlb_hit + dtlb_hit + shadow_hit;
    promotions += itlb_ins_valid + dtlb_ins_valid;
  end
endtask

task automatic test_random();
  int hits;
  int promotions;
  random_cycles(Cycles, hits, promotions);
  $display("random: %0d hits, %0d L1 promotions in %0d cycles", hits, promotions, Cycles);
  $display("random: %0d shadow replacements, %0d refused, %0d L1 pointer victims",
           n_victim, n_refused, n_rr);
  $display("random: %0d writes to a slot matched in the same cycle", n_same_slot);
  $display("random: %0d walk-cache fills sent, %0d dropped by a fence", n_fill_sent, n_fill_clean);
  $display("random: %0d slice touches, %0d lookups turned away by the source slice",
           n_touch, n_turned);
  $display("random: %0d claims refused because the access hit its own L1", n_gated);
  expect_true(hits > Cycles / 20 && promotions > Cycles / 50, "random traffic too thin");
  expect_true(n_fill_sent > Cycles / 50 && n_fill_clean > 0, "walk-cache fills too thin");
  expect_true(n_touch > 0 && n_turned > 0 && n_gated > 0,
              "no slice touch, no lookup turned away or no claim refused for an L1 hit");
endtask

// ---------------------------------------------------------------------------
// Resets in mid-traffic, each followed by a lookup and an insert in the
// first cycle after reset
task automatic test_reset();
  int         hits;
  int         promotions;
  tlb_entry_t page;
  for (int round = 0; round < 4; round++) begin
    random_cycles(Cycles / 8, hits, promotions);
    expect_true(count_valid(UnitShadow) + count_valid(UnitDtlb) + count_valid(UnitItlb) != 0,
                "nothing held before the reset");
    running = 1'b0;
    rst_ni  = 1'b0;
    repeat (round + 1) @(posedge clk);
    #1;
    expect_true(count_valid(UnitShadow) + count_valid(UnitDtlb) + count_valid(UnitItlb) == 0,
                "entries survived the reset");
    expect_true(!itlb_ins_valid && !dtlb_ins_valid && !prm_valid && !shadow_hit && !dtlb_hit,
                "valid output during reset");
    rst_ni = 1'b1;
    model_reset();
    running = 1'b1;
    head    = retire_ptr + 8;
    drive_lookup(pool[0], make_ctx(1, 1'b0, '0), AccLoad, retire_ptr);
    page = make_entry(pool[0], Level4K, 1, 1'b0, 1'b0, '0);
    drive_insert(page, 1'b0, '0, 1'b1, retire_ptr);
    step();
    expect_true(count_valid(UnitShadow) == 1, "insert in the first cycle after reset lost");
    lookup_expect(UnitShadow, pool[0], make_ctx(1, 1'b0, '0), AccLoad, 1, page,
                  "lookup after reset");
  end
endtask

// ---------------------------------------------------------------------------
// Walk-cache fills wait for the first owner to retire, leave one per cycle in
// retire order, stay in their entry until the port takes them, and are lost
// to a squash or a fence.
wc_fill_t fills_seen [$];

always @(posedge clk) begin
  if (running && wc_valid && wc_ready) fills_seen.push_back(wc_fill);
end

task automatic drive_walk_insert(tlb_entry_t entry, wc_fills_t fills, rob_idx_t owner);
  drive_insert(entry, 1'b0, '0, 1'b1, owner);
  ins.from_walk = 1'b1;
  ins.fills     = fills;
endtask

task automatic expect_fill(int index, wc_entry_t entry, epoch_t fill_epoch, string what);
  if (index >= fills_seen.size()) begin
    fail($sformatf("%s: fill %0d never promoted", what, index));
  end else begin
    if (fills_seen[index].entry !== entry) fail($sformatf("%s: fill %0d out of order", what, index));
    if (fills_seen[index].epoch !== fill_epoch) fail($sformatf("%s: fill %0d epoch", what, index));
  end
endtask

task automatic test_fills();
  tlb_entry_t page  [6];
  wc_fills_t  fills [6];
  rob_idx_t   base;
  epoch_t     old_epoch;
  for (int n = 0; n < 6; n++) begin
    page[n]  = make_entry(pool[n], Level4K, 1, n == 3, 1'b0, '0);
    fills[n] = '0;
    for (int k = 0; k < WalkFills; k++) begin
      fills[n].valid[k] = (n != 1) || (k != 1);
      fills[n].entry[k] = make_fill(page[n], WcVs, k);
    end
  end

  // kept while the owners are speculative, then promoted in retire order
  base = retire_ptr;
  head = retire_ptr + 20;
  drive_walk_insert(page[0], fills[0], base + 3);
  step();
  drive_walk_insert(page[1], fills[1], base + 1);
  step();
  drive_walk_insert(page[2], fills[2], base + 8);
  step();
  repeat (4) step();
  expect_true(fills_seen.size() == 0 && !wc_valid, "fill promoted before its owner retired");
  expect_true(count_valid(UnitShadow) == 3, "fill entries not kept");

  squash_valid = 1'b1;
  squash_idx   = base + 5;
  step();
  head = base + 6;
  expect_true(count_valid(UnitShadow) == 2, "squashed entry kept");

  // both owners retire together while the port stalls
  retire_to(base + 4);
  wc_ready = 1'b0;
  step();
  for (int c = 0; c < 6; c++) begin
    wc_ready = 1'b0;
    step();
    expect_true(wc_valid, "fill register empty under backpressure");
    expect_true(count_valid(UnitShadow) == 2, "entry freed before its fills were taken");
  end
  repeat (8) step();
  expect_true(fills_seen.size() == 5, $sformatf("%0d fills promoted, expected 5", fills_seen.size()));
  expect_fill(0, fills[1].entry[0], epoch, "retire order");
  expect_fill(1, fills[1].entry[2], epoch, "retire order");
  expect_fill(2, fills[0].entry[0], epoch, "retire order");
  expect_fill(3, fills[0].entry[1], epoch, "retire order");
  expect_fill(4, fills[0].entry[2], epoch, "retire order");
  expect_true(count_valid(UnitShadow) == 0, "entries not freed after their fills");

  // An ASID fence keeps the global translation and its global fill, drops
  // the other fills, and leaves the one already in the register alone.
  fills_seen.delete();
  fills[3].entry[0].g = 1'b0;
  fills[3].entry[1].g = 1'b1;
  fills[3].entry[2].g = 1'b0;
  old_epoch = epoch;
  wc_ready  = 1'b0;
  drive_walk_insert(page[3], fills[3], retire_ptr - 1'b1);
  step();
  wc_ready = 1'b0;
  step();
  wc_ready = 1'b0;
  drive_inv(ScopeAsid, 1'b0, '0, 1, '0);
  step();
  expect_true(count_valid(UnitShadow) == 1, "global translation cleaned by an ASID fence");
  repeat (6) step();
  expect_true(fills_seen.size() == 2, $sformatf("%0d fills after the ASID fence, expected 2",
                                                fills_seen.size()));
  expect_fill(0, fills[3].entry[0], old_epoch, "ASID fence");
  expect_fill(1, fills[3].entry[1], epoch, "ASID fence");

  // a fence that cleans the entry drops every fill still in it
  fills_seen.delete();
  old_epoch = epoch;
  wc_ready  = 1'b0;
  drive_walk_insert(page[4], fills[4], retire_ptr - 1'b1);
  step();
  wc_ready = 1'b0;
  step();
  wc_ready = 1'b0;
  drive_inv(ScopeAddr, 1'b0, page[4].vpn, '0, '0);
  step();
  expect_true(count_valid(UnitShadow) == 0, "entry kept after its fence");
  repeat (6) step();
  expect_true(fills_seen.size() == 1, $sformatf("%0d fills after the fence, expected 1",
                                                fills_seen.size()));
  expect_fill(0, fills[4].entry[0], old_epoch, "address fence");

  // a fence in the insert cycle drops the fills it covers at once
  fills_seen.delete();
  drive_walk_insert(page[5], fills[5], retire_ptr - 1'b1);
  drive_inv(ScopeAsid, 1'b0, '0, 2, '0);
  ins.fills.entry[1].asid = 2;
  step();
  repeat (6) step();
  expect_true(fills_seen.size() == 2, "fill of the fenced ASID inserted");
  expect_true(fills_seen.size() == 2 && fills_seen[0].entry == fills[5].entry[0] &&
              fills_seen[1].entry == fills[5].entry[2], "fills around the fenced one");
endtask

// ---------------------------------------------------------------------------
// RV-2: an older access looks up another page of a younger owner's 2 MiB or
// 1 GiB entry and the younger one is squashed. Where the older page selects
// another slice than the entry's source slice, the older access misses the
// entry, so the squash drops it and no record is sent. Where it selects the
// source slice, the older access hits and claims the entry, and the record
// goes to the source slice: a touch at the set and way of an L2 hit, or a
// fill for a walk.
function automatic vpn_t page_inside(vpn_t base, level_e level);
  return base | (vpn_t'({$urandom, $urandom}) & ~level_mask(level));
endfunction

// Waits for the next slice record and checks it against the entry's source.
task automatic expect_record(slice_id_t source, bit from_walk, tlb_entry_t entry, set_idx_t set,
                             way_t way, string what);
  bit          seen;
  promo_t      record;
  promo_kind_e want_kind;
  seen = 1'b0;
  for (int c = 0; c < 8 && !seen; c++) begin
    step();
    if (prm_valid) begin
      seen   = 1'b1;
      record = prm;
    end
  end
  want_kind = from_walk ? PromoFill : PromoTouch;
  if (!seen) begin
    fail($sformatf("%s: no slice record", what));
  end else begin
    if (record.slice !== source)
      fail($sformatf("%s: record for slice %0d, expected %0d", what, record.slice, source));
    if (record.kind !== want_kind)
      fail($sformatf("%s: record kind %s, expected %s", what, record.kind.name(),
                     want_kind.name()));
    if (record.entry !== entry) fail($sformatf("%s: record entry differs", what));
    if (want_kind == PromoTouch && (record.set !== set || record.way !== way))
      fail($sformatf("%s: touch at set %0d way %0d, expected %0d %0d", what, record.set,
                     record.way, set, way));
  end
endtask

// Sends nothing to the slices for a few cycles
task automatic expect_no_record(int cycles, string what);
  for (int c = 0; c < cycles; c++) begin
    step();
    if (prm_valid) fail($sformatf("%s: slice record sent", what));
  end
endtask

task automatic test_rv2();
  tlb_ctx_t ctx;
  int       cases;
  int       touches;
  ctx     = make_ctx(1, 1'b0, '0);
  cases   = 0;
  touches = 0;
  for (int size = 0; size < 2; size++) begin
    for (int from_walk = 0; from_walk < 2; from_walk++) begin
      for (int unit = UnitItlb; unit <= UnitDtlb; unit++) begin
        for (int same_slice = 0; same_slice < 2; same_slice++) begin
          level_e     level;
          vpn_t       base;
          vpn_t       young_page;
          vpn_t       old_page;
          tlb_entry_t page;
          rob_idx_t   older;
          rob_idx_t   younger;
          slice_id_t  source;
          set_idx_t   set;
          way_t       way;
          string      what;
          level      = size ? Level1G : Level2M;
          base       = vpn_t'({$urandom, $urandom}) & level_mask(Level1G);
          young_page = page_inside(base, level);
          do old_page = page_inside(base, level);
          while (old_page == young_page ||
                 ((slice_hash(old_page, Slices) == slice_hash(young_page, Slices)) != same_slice));
          what = $sformatf("%s %s entry, %s owner, %s slice", size ? "1 GiB" : "2 MiB",
                           from_walk ? "walk" : "L2-hit", unit == UnitItlb ? "ITLB" : "DTLB",
                           same_slice ? "same" : "other");

          // the younger owner's miss brings the entry in from its own page
          page    = make_entry(young_page, level, 1, 1'b0, 1'b0, '0);
          older   = retire_ptr + 3;
          younger = retire_ptr + 9;
          head    = retire_ptr + 12;
          drive_insert(page, unit == UnitItlb, younger, unit == UnitDtlb, younger);
          ins.from_walk = from_walk;
          ins.slice     = slice_hash(young_page, Slices);
          if (from_walk) ins.fills = random_fills(page);
          source = ins.slice;
          set    = ins.set;
          way    = ins.way;
          step();

          // the older access looks up at T+1, the squash comes then or a cycle later
          drive_lookup(old_page, ctx, unit == UnitItlb ? AccFetch : AccLoad, older);
          if (cases % 2 == 0) begin
            squash_valid = 1'b1;
            squash_idx   = retire_ptr + 5;
          end
          step();
          expect_true(shadow_hit == same_slice, {what, ": shadow hit against the source slice"});
          if (cases % 2 == 1) begin
            squash_valid = 1'b1;
            squash_idx   = retire_ptr + 5;
          end
          step();
          head = retire_ptr + 6;

          retire_to(older + 1'b1);
          if (same_slice) begin
            expect_true(count_valid(UnitShadow) == 1, {what, ": entry lost to the squash"});
            expect_record(source, from_walk, page, set, way, what);
            touches += !from_walk;
          end else begin
            expect_true(count_valid(UnitShadow) == 0, {what, ": entry of the squashed owner kept"});
            expect_no_record(8, what);
          end
          repeat (6) step();
          expect_true(count_valid(UnitShadow) == 0, {what, ": entry not freed"});
          expect_true(!prm_valid, {what, ": second slice record"});
          cases++;
        end
      end
    end
  end
  $display("rv2: %0d cases, %0d of them touches", cases, touches);
endtask

// Both owners at different pages of the source slice retire in one cycle,
// in either order and on one ROB index. One record goes to the source slice.
function automatic bit find_itlb_owner(rob_idx_t rob);
  foreach (u_shadow.valid_q[i]) begin
    if (u_shadow.valid_q[i] && u_shadow.itlb_owner_q[i].state == OwnerSpec &&
        u_shadow.itlb_owner_q[i].rob == rob)
      return 1'b1;
  end
  return 1'b0;
endfunction

task automatic test_rv2_tie();
  tlb_ctx_t ctx;
  ctx = make_ctx(1, 1'b0, '0);
  for (int variant = 0; variant < 6; variant++) begin
    vpn_t       base;
    vpn_t       data_page;
    vpn_t       fetch_page;
    tlb_entry_t page;
    rob_idx_t   fetch_rob;
    rob_idx_t   data_rob;
    slice_id_t  source;
    set_idx_t   set;
    way_t       way;
    bit         from_walk;
    string      what;
    base       = vpn_t'({$urandom, $urandom}) & level_mask(Level1G);
    data_page  = page_inside(base, Level2M);
    do fetch_page = page_inside(base, Level2M);
    while (fetch_page == data_page || slice_hash(fetch_page, Slices) != slice_hash(data_page, Slices));
    from_walk  = variant >= 3;
    fetch_rob  = retire_ptr + ((variant % 3 == 0) ? 2 : (variant % 3 == 1) ? 4 : 3);
    data_rob   = retire_ptr + ((variant % 3 == 0) ? 4 : (variant % 3 == 1) ? 2 : 3);
    head       = retire_ptr + 8;
    what       = $sformatf("fetch at %0d, load at %0d, %s", fetch_rob - retire_ptr,
                           data_rob - retire_ptr, from_walk ? "walk" : "L2 hit");

    page = make_entry(data_page, Level2M, 1, 1'b0, 1'b0, '0);
    drive_insert(page, 1'b0, '0, 1'b1, data_rob);
    ins.from_walk = from_walk;
    ins.slice     = slice_hash(data_page, Slices);
    source        = ins.slice;
    set           = ins.set;
    way           = ins.way;
    step();
    drive_lookup(fetch_page, ctx, AccFetch, fetch_rob);
    step();
    step();
    expect_true(find_itlb_owner(fetch_rob), {what, ": fetch did not claim"});
    retire_to(retire_ptr + 5);
    expect_record(source, from_walk, page, set, way, what);
    repeat (6) step();
    expect_true(!prm_valid && count_valid(UnitShadow) == 0, {what, ": entry not freed"});
  end
endtask

// ---------------------------------------------------------------------------
// RV-7: an access whose own L1 hits never claims a shadow entry. An older
// access hits its own L1 and also matches an entry of a younger owner, and
// the younger one is squashed. The entry is dropped and nothing is promoted.
// Without the L1 entry the same older access claims the entry, which then
// stays and is promoted when it retires.
task automatic test_l1_gate();
  tlb_ctx_t ctx;
  ctx = make_ctx(1, 1'b0, '0);
  for (int variant = 0; variant < 8; variant++) begin
    int         unit;
    bit         in_l1;
    bit         same_kind;
    bit         from_walk;
    vpn_t       vpn;
    tlb_entry_t page;
    rob_idx_t   older;
    rob_idx_t   younger;
    set_idx_t   set;
    way_t       way;
    int         l1_before [2];
    string      what;
    unit      = variant[0] ? UnitDtlb : UnitItlb;
    in_l1     = variant[1];
    same_kind = variant[2];
    from_walk = variant[0] ^ variant[2];
    vpn       = pool[variant % 4] ^ vpn_t'(variant << 20);
    page      = make_entry(vpn, Level4K, 1, 1'b0, 1'b0, '0);
    what      = $sformatf("%s lookup, %s, younger %s owner",
                          unit == UnitItlb ? "fetch" : "load",
                          in_l1 ? "own L1 hit" : "own L1 miss",
                          same_kind ? "same-L1" : "other-L1");
    if (in_l1) promote(unit, page);
    l1_before[0] = count_valid(UnitItlb);
    l1_before[1] = count_valid(UnitDtlb);

    // A younger access made the entry, owned in the lookup's L1 or in the
    // other one.
    older   = retire_ptr + 2;
    younger = retire_ptr + 9;
    head    = retire_ptr + 12;
    drive_insert(page, (unit == UnitItlb) == same_kind, younger,
                 (unit == UnitDtlb) == same_kind, younger);
    ins.from_walk = from_walk;
    set           = ins.set;
    way           = ins.way;
    step();

    drive_lookup(vpn, ctx, unit == UnitItlb ? AccFetch : AccLoad, older);
    step();
    expect_true(shadow_hit, {what, ": no shadow hit"});
    expect_true(((unit == UnitItlb) ? itlb_hit : dtlb_hit) == in_l1, {what, ": L1 hit"});
    for (int i = 0; i < ShadowEntries; i++) begin
      if (u_shadow.valid_q[i]) begin
        logic claimed;
        claimed = (unit == UnitItlb) ?
                  (u_shadow.itlb_owner_q[i].state == OwnerSpec &&
                   u_shadow.itlb_owner_q[i].rob == older) :
                  (u_shadow.dtlb_owner_q[i].state == OwnerSpec &&
                   u_shadow.dtlb_owner_q[i].rob == older);
        expect_true(claimed == !in_l1, {what, ": claim"});
      end
    end

    squash_valid = 1'b1;
    squash_idx   = retire_ptr + 5;
    step();
    head = retire_ptr + 6;
    expect_true(count_valid(UnitShadow) == !in_l1, {what, ": entry after the squash"});
    retire_to(older + 1'b1);
    if (in_l1) begin
      expect_no_record(8, what);
      expect_true(count_valid(UnitItlb) == l1_before[0] && count_valid(UnitDtlb) == l1_before[1],
                  {what, ": L1 promotion"});
    end else begin
      expect_record(slice_hash(vpn, Slices), from_walk, page, set, way, what);
    end
    repeat (6) step();
    expect_true(count_valid(UnitShadow) == 0 && !prm_valid, {what, ": entry not freed"});
  end
  $display("l1_gate: %0d claims refused because the access hit its own L1", n_gated);
  expect_true(n_gated == 4, "claims refused for an L1 hit, expected 4");
endtask

// ---------------------------------------------------------------------------
// Source slice: an entry matches only lookups whose own 4 KiB page selects
// the slice of its first lookup. Pages of a 2 MiB and a 1 GiB entry are
// looked up from every slice, each with a younger and an older ROB index.
task automatic test_source_slice();
  tlb_ctx_t ctx;
  int       hits;
  int       misses;
  ctx    = make_ctx(1, 1'b0, '0);
  hits   = 0;
  misses = 0;
  for (int size = 0; size < 2; size++) begin
    level_e     level;
    vpn_t       base;
    vpn_t       first;
    tlb_entry_t page;
    rob_idx_t   owner;
    slice_id_t  source;
    level = size ? Level1G : Level2M;
    base  = vpn_t'({$urandom, $urandom}) & level_mask(Level1G);
    first = page_inside(base, level);
    page  = make_entry(first, level, 1, 1'b0, 1'b0, '0);
    owner = retire_ptr + 20;
    head  = retire_ptr + 30;
    drive_insert(page, 1'b1, owner, 1'b1, owner);
    ins.slice = slice_hash(first, Slices);
    source    = ins.slice;
    step();
    for (int k = 0; k < 16; k++) begin
      vpn_t     vpn;
      rob_idx_t rob;
      bit       want;
      string    what;
      do vpn = page_inside(base, level); while (slice_hash(vpn, Slices) != slice_id_t'(k % 4));
      rob  = (k < 8) ? retire_ptr + 25 : retire_ptr + rob_idx_t'(1 + k);
      want = slice_hash(vpn, Slices) == source;
      what = $sformatf("%s entry from slice %0d, lookup from slice %0d, %s",
                       size ? "1 GiB" : "2 MiB", source, slice_hash(vpn, Slices),
                       (k < 8) ? "younger" : "older");
      drive_lookup(vpn, ctx, (k % 2) ? AccLoad : AccFetch, rob);
      step();
      expect_true(shadow_hit == want, {what, ": shadow hit"});
      expect_true(!want || shadow_entry == page, {what, ": shadow entry"});
      hits   += shadow_hit;
      misses += !shadow_hit;
    end

    // the older lookups of the source slice own the entry, the others do not
    squash_valid = 1'b1;
    squash_idx   = retire_ptr + 12;
    step();
    head = retire_ptr + 13;
    expect_true(count_valid(UnitShadow) == 1, "entry claimed from the source slice dropped");
    squash_valid = 1'b1;
    squash_idx   = retire_ptr - 1'b1;
    step();
    head = retire_ptr;
    expect_true(count_valid(UnitShadow) == 0, "entry kept after every owner was squashed");
  end
  $display("source_slice: %0d hits, %0d lookups turned away", hits, misses);
  expect_true(hits == 8 && misses == 24, "hits and misses by slice");
endtask
