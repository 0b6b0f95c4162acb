// Directed tests of gdt_miss_handler: lookup retries, update outcomes, parking, commit walks
module tb_miss_ad;
  import gdt_pkg::*;

  localparam gdt_cfg_t    Cfg          = ReleaseCfg;
  localparam int unsigned CoreId       = 1;
  localparam int unsigned SliceLatency = 5;
  localparam logic [13:0] Vmid         = 14'h13b;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
`include "tb_miss_dut.svh"

  // ---------------------------------------------------------------------------
  // Requests, answers and what the models saw
  // ---------------------------------------------------------------------------
  typedef struct {
    core_req_t req;
    tlb_ctx_t  ctx;
    bit        sum;
    bit        mxr;
    bit        gmxr;
  } request_t;

  string       test_name;
  int          cycle;
  int          errors;
  request_t    requests [int];       // by ROB index
  core_rsp_t   answers  [int];
  int          answer_count [int];
  bit          answer_checked [int];
  walk_req_t   walk_reqs [$];
  int          walk_req_cycle [$];
  int          slice_due [$];
  miss_id_t    slice_miss [$];
  vpn_t        slice_vpn [$];
  tlb_entry_t  slice_hits [vpn_t];   // pages the slice holds, else it misses
  int          answer_cycle [int];
  bit          refuse_at [int];      // cycles in which the slice refuses a lookup
  scope_t      scope_at [int];       // scopes the core applies, by cycle
  epoch_t      epoch_at [int];       // the core's registered epoch from this cycle on
  epoch_t      slice_epoch;          // epoch the slice labels its answers with
  int          conflicts_total;

  // Lookups that wait to be presented, in the order they arrived. A miss is
  // presented at T+2 and then every second cycle, the oldest waiting lookup
  // of the cycle goes first, and every other one loses the cycle.
  typedef struct {
    rob_idx_t rob;
    int       page;
    int       arrive;
    int       lost;
  } lookup_t;

  bit          retry_watch;
  int          lost_last;           // conflicts of the cycle before, reported now
  lookup_t     lookup_wait [$];
  int          expect_cycle [int];   // T+8+2k by ROB index
  int          expect_lost [int];
  int          arrive_of [int];
  int          lookups;
  shadow_ins_t shadow_seen [$];

  task automatic fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endtask

  // A cycle: its inputs are set after the previous edge, its outputs are
  // sampled just before the next one, and then the one-shot inputs clear.
  task automatic step();
    #2;
    if (refill_valid) begin
      int rob;
      rob = int'(refill.rob);
      if (refill.fence_ack) fail("fence acknowledgment with no fence");
      if (answer_count.exists(rob) && answer_count[rob] > 0) begin
        fail($sformatf("second answer for rob %0d", rob));
      end
      if (!answer_count.exists(rob)) answer_count[rob] = 0;
      answer_count[rob]++;
      answers[rob] = refill;
      answer_cycle[rob] = cycle;
    end
    if (retry_watch) check_presentation();
    if (walk_req_valid && walk_req_ready) begin
      walk_reqs.push_back(walk_req);
      walk_req_cycle.push_back(cycle);
      if (!walk_req.commit && (walk_req.access != access_e'('0) || walk_req.priv != priv_e'('0) ||
                               walk_req.sum || walk_req.mxr)) begin
        fail("a plain walk request carries commit fields");
      end
    end
    if (slc_req_valid && slc_req_ready) begin
      slice_due.push_back(cycle + SliceLatency);
      slice_miss.push_back(slc_req.miss);
      slice_vpn.push_back(slc_req.vpn);
      lookups++;
    end
    if (shadow_ins_valid) shadow_seen.push_back(shadow_ins);
    conflicts_total += int'(conflict_count);
    @(posedge clk);
    #1;
    cycle++;
    miss_valid     = 1'b0;
    miss_req       = '0;
    walk_rsp_valid = 1'b0;
    walk_rsp       = '0;
    squash_valid   = 1'b0;
    squash_idx     = '0;
    inv_apply      = 1'b0;
    inv_scope      = '0;
    slc_req_ready    = !refuse_at.exists(cycle);
    slc_rsp_valid  = 1'b0;
    slc_rsp        = '0;
    if (scope_at.exists(cycle)) begin
      inv_apply = 1'b1;
      inv_scope = scope_at[cycle];
    end
    if (epoch_at.exists(cycle)) epoch = epoch_at[cycle];
    if (slice_due.size() > 0 && slice_due[0] == cycle) begin
      vpn_t vpn;
      void'(slice_due.pop_front());
      vpn           = slice_vpn.pop_front();
      slc_rsp_valid = 1'b1;
      slc_rsp.core  = core_id_t'(CoreId);
      slc_rsp.miss  = slice_miss.pop_front();
      slc_rsp.hit   = slice_hits.exists(vpn);
      slc_rsp.epoch = slice_epoch;
      if (slc_rsp.hit) slc_rsp.entry = slice_hits[vpn];
    end
  endtask

  task automatic steps(int n);
    repeat (n) step();
  endtask

  // ---------------------------------------------------------------------------
  // Pages and requests
  // ---------------------------------------------------------------------------
  function automatic vpn_t page_vpn(int page);
    return vpn_t'(38'h0_0040_0000 + 38'(page) * 38'h1_0003);
  endfunction

  function automatic ppn_t page_ppn(int page);
    return ppn_t'(44'h8_0000 + 44'(page) * 44'h111);
  endfunction

  function automatic pa_t page_gpa(int page);
    return {ppn_t'(44'h3_0000 + 44'(page) * 44'h21), 12'h000};
  endfunction

  function automatic tlb_entry_t leaf(int page, bit virt, perm_t perm, gperm_t gperm);
    tlb_entry_t entry;
    entry       = '0;
    entry.vpn   = page_vpn(page);
    entry.level = Level4K;
    entry.virt  = virt;
    entry.asid  = asid_t'(16'h0042);
    entry.vmid  = virt ? vmid_t'(Vmid) : '0;
    entry.core  = core_id_t'(CoreId);
    entry.ppn   = page_ppn(page);
    entry.perm  = perm;
    entry.gperm = virt ? gperm : 3'b111;
    return entry;
  endfunction

  // The miss arrives at T+2, and the core port accepted it at T only with
  // room, or with the reserve for the request at the retire pointer.
  task automatic present(int page, bit virt, rob_idx_t rob, access_e access, priv_e priv,
                         bit sum, bit mxr, bit gmxr, logic [11:0] offset);
    request_t r;
    r.req          = '0;
    r.req.va[PageOffWidth+:VpnWidth] = page_vpn(page);
    r.req.va[PageOffWidth-1:0]       = offset;
    r.req.access   = access;
    r.req.priv     = priv;
    r.req.virt     = virt;
    r.req.rob      = rob;
    r.req.spec     = 1'b1;
    r.ctx          = '0;
    r.ctx.virt     = virt;
    r.ctx.asid     = asid_t'(16'h0042);
    r.ctx.vmid     = virt ? vmid_t'(Vmid) : '0;
    r.ctx.core     = core_id_t'(CoreId);
    r.sum          = sum;
    r.mxr          = mxr;
    r.gmxr         = gmxr;
    if (!((rob == retire_ptr) ? room_head : room)) fail($sformatf("no room for rob %0d", rob));
    requests[int'(rob)] = r;
    miss_valid = 1'b1;
    miss_req   = r.req;
    miss_ctx   = r.ctx;
    miss_sum   = sum;
    miss_mxr   = mxr;
    miss_gmxr  = gmxr;
    step();
  endtask

  // next walk request, within a bound
  task automatic next_walk(int bound, output walk_req_t req);
    int start;
    start = walk_reqs.size();
    for (int i = 0; i < bound && walk_reqs.size() == start; i++) step();
    if (walk_reqs.size() == start) begin
      fail($sformatf("no walk request within %0d cycles", bound));
      req = '0;
    end else begin
      req = walk_reqs[start];
    end
  endtask

  // a commit request the scheduler holds back, within a bound
  task automatic wait_held_commit(int bound, output walk_req_t req);
    for (int i = 0; i < bound && !(walk_req_valid && walk_req.commit); i++) step();
    if (!(walk_req_valid && walk_req.commit)) begin
      fail($sformatf("no commit request within %0d cycles", bound));
      req = '0;
    end else begin
      req = walk_req;
    end
  endtask

  task automatic check_no_commit_since(int first);
    for (int i = first; i < walk_reqs.size(); i++) begin
      if (walk_reqs[i].commit) begin
        fail($sformatf("commit walk for entry %0d accepted at cycle %0d", walk_reqs[i].miss,
                       walk_req_cycle[i]));
      end
    end
  endtask

  task automatic check_no_walk(int cycles);
    int start;
    start = walk_reqs.size();
    steps(cycles);
    if (walk_reqs.size() != start) fail("walk request from a parked entry");
  endtask

  // what a request at the retire pointer must carry in its commit walk
  task automatic check_commit_req(walk_req_t req, rob_idx_t rob, bit virt);
    request_t r;
    r = requests[int'(rob)];
    if (!req.commit) fail("walk request is not a commit walk");
    if (req.access != r.req.access || req.priv != r.req.priv || req.sum != r.sum ||
        req.mxr != r.mxr) begin
      fail($sformatf("commit walk carries access %s priv %0d sum %0d mxr %0d, expected rob %0d",
                     req.access.name(), req.priv, req.sum, req.mxr, rob));
    end
    if (req.age != '0 || !req.nonspec) fail("commit walk is not the oldest and non-speculative");
    if (req.core != core_id_t'(CoreId) || req.vpn != r.req.va[PageOffWidth+:VpnWidth] ||
        req.ctx != r.ctx ||
        req.needs_d != (r.req.access inside {AccStore, AccAmo, AccHsv})) begin
      fail("commit walk carries the wrong key");
    end
    if (req.mode != (virt ? csr.vsatp_mode : csr.satp_mode) ||
        req.root_ppn != (virt ? csr.vsatp_ppn : csr.satp_ppn) ||
        req.g_mode != csr.hgatp_mode || req.g_root_ppn != csr.hgatp_ppn ||
        req.g_mxr != csr.mstatus_mxr) begin
      fail("commit walk carries the wrong roots");
    end
  endtask

  task automatic check_plain_req(walk_req_t req, int page);
    if (req.commit) fail("a first walk is a commit walk");
    if (req.vpn != page_vpn(page)) fail($sformatf("walk request for vpn %h, expected page %0d",
                                                  req.vpn, page));
  endtask

  // walk results
  task automatic walk_result(walk_req_t req, walk_rsp_t rsp);
    rsp.targets[CoreId][req.miss] = 1'b1;
    walk_rsp_valid = 1'b1;
    walk_rsp       = rsp;
    step();
  endtask

  function automatic walk_rsp_t update_rsp(ad_kind_e kind, tlb_entry_t entry, pa_t gpa);
    walk_rsp_t rsp;
    rsp         = '0;
    rsp.update  = 1'b1;
    rsp.ad_kind = kind;
    rsp.entry   = entry;
    rsp.gpa     = gpa;
    return rsp;
  endfunction

  function automatic walk_rsp_t translation_rsp(tlb_entry_t entry, pa_t gpa);
    walk_rsp_t rsp;
    rsp       = '0;
    rsp.entry = entry;
    rsp.gpa   = gpa;
    return rsp;
  endfunction

  function automatic walk_rsp_t dropped_rsp();
    walk_rsp_t rsp;
    rsp         = '0;
    rsp.dropped = 1'b1;
    return rsp;
  endfunction

  // expected answers, from the access and the leaf as the specification states them
  task automatic expect_answer(rob_idx_t rob, cause_e cause, pa_t pa, logic [XLEN-1:0] gpa);
    int key;
    key = int'(rob);
    if (!answers.exists(key)) begin
      fail($sformatf("rob %0d not answered, expected cause %0d", rob, cause));
      return;
    end
    answer_checked[key] = 1'b1;
    if (answers[key].cause != cause || answers[key].gpa != gpa || answers[key].implicit ||
        (cause == CauseNone && answers[key].pa != pa)) begin
      fail($sformatf("rob %0d answered cause %0d pa %h gpa %h, expected %0d %h %h", rob,
                     answers[key].cause, answers[key].pa, answers[key].gpa, cause, pa, gpa));
    end
  endtask

  task automatic expect_unanswered(rob_idx_t rob);
    if (answers.exists(int'(rob))) fail($sformatf("rob %0d answered while it waits", rob));
  endtask

  function automatic pa_t pa_of(int page, logic [11:0] offset);
    return {page_ppn(page), offset};
  endfunction

  function automatic logic [XLEN-1:0] gpa_of(int page, logic [11:0] offset);
    return XLEN'({page_gpa(page)[PaWidth-1:12], offset});
  endfunction

  task automatic expect_insert(int count, rob_idx_t owner);
    if (shadow_seen.size() != count) begin
      fail($sformatf("%0d shadow inserts, expected %0d", shadow_seen.size(), count));
    end else if (count > 0 && (!shadow_seen[count-1].dtlb_owner_valid ||
                               shadow_seen[count-1].dtlb_owner != owner)) begin
      fail($sformatf("shadow insert not owned by rob %0d", owner));
    end
  endtask

  task automatic expect_all_free();
    if (dut.u_entries.free_o != '1) fail($sformatf("entries %b still taken",
                                                   ~dut.u_entries.free_o));
  endtask

  // The lookup of this cycle against the presentation order, and the
  // conflicts it reports
  task automatic check_presentation();
    int pick;
    int lost;
    pick = -1;
    lost = 0;
    foreach (lookup_wait[i]) begin
      if ((cycle - lookup_wait[i].arrive) % 2 != 0) continue;
      if (pick < 0) begin
        pick = i;
      end else begin
        lookup_wait[i].lost++;
        lost++;
      end
    end
    // Lookups present in acceptance order, so an older lookup of the other
    // parity holds the pick back
    if (pick > 0) begin
      lookup_wait[pick].lost++;
      lost++;
      pick = -1;
    end
    if (slc_req_valid != (pick >= 0)) begin
      fail($sformatf("lookup presented %0d, expected %0d", slc_req_valid, pick >= 0));
    end else if (pick >= 0 && slc_req.vpn != page_vpn(lookup_wait[pick].page)) begin
      fail($sformatf("lookup for vpn %h presented, expected rob %0d", slc_req.vpn,
                     lookup_wait[pick].rob));
    end
    if (pick >= 0 && !slc_req_ready) begin
      lookup_wait[pick].lost++;
      lost++;
    end
    if (int'(conflict_count) != lost_last) begin
      fail($sformatf("%0d conflicts reported, expected %0d", conflict_count, lost_last));
    end
    lost_last = lost;
    if (pick >= 0 && slc_req_ready) begin
      int rob;
      rob = int'(lookup_wait[pick].rob);
      expect_lost[rob]  = lookup_wait[pick].lost;
      // T is two cycles before the miss arrives here
      expect_cycle[rob] = lookup_wait[pick].arrive - 2 + 8 + 2 * lookup_wait[pick].lost;
      lookup_wait.delete(pick);
    end
  endtask

  localparam perm_t PermRead = '{r: 1, w: 0, x: 0, u: 0, a: 1, d: 0};

  // a load whose page the slice holds
  task automatic present_hit(int page, rob_idx_t rob);
    lookup_t l;
    slice_hits[page_vpn(page)] = leaf(page, 1'b0, PermRead, '0);
    l.rob    = rob;
    l.page   = page;
    l.arrive = cycle;
    l.lost   = 0;
    lookup_wait.push_back(l);
    arrive_of[int'(rob)] = cycle;
    present(page, 1'b0, rob, AccLoad, PrivS, 1'b0, 1'b0, 1'b0, 12'h0c8);
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  localparam perm_t  PermUserRead  = '{r: 1, w: 0, x: 0, u: 1, a: 1, d: 0};
  localparam gperm_t GpermExecOnly = '{r: 0, w: 0, x: 1};
  localparam gperm_t GpermAll      = '{r: 1, w: 1, x: 1};

  // Three loads of one guest page end at a final G-stage leaf with A clear.
  // Rob 5 (S-mode, SUM clear) fails the VS leaf, rob 6 (U-mode, mstatus.MXR
  // clear) fails the G leaf, which allows execute only, and rob 7 (U-mode,
  // MXR set) needs the update and parks.
  task automatic mixed_waiters(output walk_req_t first);
    retire_ptr = rob_idx_t'(2);
    present(0, 1'b1, 8'd5, AccLoad, PrivS, 1'b0, 1'b0, 1'b0, 12'h123);
    next_walk(12, first);
    check_plain_req(first, 0);
    present(0, 1'b1, 8'd6, AccLoad, PrivU, 1'b0, 1'b0, 1'b0, 12'h456);
    present(0, 1'b1, 8'd7, AccLoad, PrivU, 1'b1, 1'b1, 1'b1, 12'h789);
    steps(2);
    walk_result(first, update_rsp(AdGLeaf, leaf(0, 1'b1, PermUserRead, GpermExecOnly),
                                  page_gpa(0)));
    steps(6);
    expect_answer(8'd5, CauseLoadPage, '0, '0);
    expect_answer(8'd6, CauseLoadGuestPage, '0, gpa_of(0, 12'h456));
    expect_unanswered(8'd7);
    if (miss_live[first.miss]) fail("a parked entry is shown to the scheduler");
    check_no_walk(20);
    expect_unanswered(8'd7);
    expect_insert(0, '0);
  endtask

  task automatic test_ad_mixed();
    walk_req_t first;
    mixed_waiters(first);
  endtask

  // The parked load reaches the retire pointer and sends its commit walk.
  task automatic test_ad_commit();
    walk_req_t first;
    walk_req_t commit;
    mixed_waiters(first);
    retire_ptr = rob_idx_t'(7);
    next_walk(4, commit);
    check_commit_req(commit, 8'd7, 1'b1);
    if (commit.miss != first.miss) fail("commit walk from another entry");
    steps(3);
    expect_unanswered(8'd7);
    walk_result(commit, translation_rsp(leaf(0, 1'b1, PermUserRead, GpermExecOnly),
                                        page_gpa(0)));
    steps(3);
    expect_answer(8'd7, CauseNone, pa_of(0, 12'h789), '0);
    expect_insert(1, 8'd7);
    expect_all_free();
  endtask

  // Two stores park after a G-stage leaf of a VS table page with A clear,
  // which every waiter needs, and are then squashed.
  task automatic test_ad_squash_parked();
    walk_req_t first;
    retire_ptr = rob_idx_t'(30);
    present(1, 1'b1, 8'd32, AccStore, PrivS, 1'b0, 1'b0, 1'b0, 12'h010);
    next_walk(12, first);
    check_plain_req(first, 1);
    present(1, 1'b1, 8'd33, AccAmo, PrivS, 1'b0, 1'b0, 1'b0, 12'h018);
    steps(2);
    walk_result(first, update_rsp(AdTable, '0, '0));
    check_no_walk(10);
    expect_unanswered(8'd32);
    expect_unanswered(8'd33);
    // rob 31 is the oldest and stays, the two stores go
    squash_valid = 1'b1;
    squash_idx   = rob_idx_t'(31);
    step();
    steps(2);
    expect_all_free();
    retire_ptr = rob_idx_t'(32);
    check_no_walk(10);
    expect_unanswered(8'd32);
    expect_unanswered(8'd33);
  endtask

  // A store at the head parks on a clean VS leaf, sends its commit walk and
  // is squashed while that walk is in flight.
  task automatic park_head_store(int page, rob_idx_t rob, output walk_req_t commit);
    walk_req_t first;
    retire_ptr = rob;
    present(page, 1'b0, rob, AccStore, PrivS, 1'b0, 1'b0, 1'b0, 12'h208);
    next_walk(12, first);
    check_plain_req(first, page);
    steps(2);
    walk_result(first, update_rsp(AdVsLeaf, leaf(page, 1'b0, '{r: 1, w: 1, x: 0, u: 0, a: 1,
                                                               d: 0}, '0), '0));
    next_walk(4, commit);
    check_commit_req(commit, rob, 1'b0);
    if (commit.miss != first.miss) fail("commit walk from another entry");
  endtask

  task automatic test_ad_commit_abandon();
    walk_req_t commit;
    park_head_store(2, 8'd50, commit);
    steps(2);
    if (!miss_live[commit.miss]) fail("commit walk not shown live");
    squash_valid = 1'b1;
    squash_idx   = rob_idx_t'(49);
    step();
    if (miss_live[commit.miss]) fail("abandoned commit walk still shown live");
    steps(3);
    walk_result(commit, dropped_rsp());
    steps(3);
    expect_all_free();
    expect_unanswered(8'd50);
    check_no_walk(10);
    expect_insert(0, '0);
  endtask

  // A dropped commit walk repeats the lookup and a plain walk, parks again
  // and commits at once because its waiter is still at the head.
  task automatic test_ad_commit_dropped();
    walk_req_t commit;
    walk_req_t again;
    walk_req_t second;
    int        lookups_before;
    park_head_store(3, 8'd60, commit);
    steps(2);
    lookups_before = lookups;
    walk_result(commit, dropped_rsp());
    next_walk(14, again);
    if (lookups != lookups_before + 1) fail("a dropped commit walk did not repeat its lookup");
    check_plain_req(again, 3);
    steps(2);
    walk_result(again, update_rsp(AdVsLeaf, leaf(3, 1'b0, '{r: 1, w: 1, x: 0, u: 0, a: 1,
                                                             d: 0}, '0), '0));
    next_walk(4, second);
    check_commit_req(second, 8'd60, 1'b0);
    steps(2);
    walk_result(second, translation_rsp(leaf(3, 1'b0, '{r: 1, w: 1, x: 0, u: 0, a: 1, d: 1},
                                             '0), '0));
    steps(3);
    expect_answer(8'd60, CauseNone, pa_of(3, 12'h208), '0);
    expect_insert(1, 8'd60);
    expect_all_free();
  endtask

  // A scope applied while the refused waiter of an update outcome waits for
  // its answer sends the whole entry back to the lookup.
  task automatic test_ad_scope();
    walk_req_t first;
    walk_req_t again;
    tlb_entry_t vs_user;
    vs_user = leaf(4, 1'b0, PermUserRead, '0);
    retire_ptr = rob_idx_t'(70);
    present(4, 1'b0, 8'd72, AccLoad, PrivS, 1'b0, 1'b0, 1'b0, 12'h0a0);
    next_walk(12, first);
    present(4, 1'b0, 8'd73, AccLoad, PrivU, 1'b0, 1'b0, 1'b0, 12'h0b0);
    steps(2);
    walk_result(first, update_rsp(AdVsLeaf, vs_user, '0));
    inv_apply      = 1'b1;
    inv_scope.kind = ScopeAll;
    step();
    next_walk(14, again);
    check_plain_req(again, 4);
    expect_unanswered(8'd72);
    expect_unanswered(8'd73);
    steps(2);
    walk_result(again, update_rsp(AdVsLeaf, vs_user, '0));
    steps(4);
    expect_answer(8'd72, CauseLoadPage, '0, '0);
    expect_unanswered(8'd73);
    check_no_walk(10);
  endtask

  // Seven younger stores park on clean pages, and the load at the retire
  // pointer still gets the last entry and its walk. Then every store
  // commits in turn as the retire pointer reaches it.
  task automatic test_ad_reserve();
    walk_req_t req;
    walk_req_t load_req;
    perm_t     clean;
    perm_t     dirty;
    int        presented;
    clean      = '{r: 1, w: 1, x: 0, u: 0, a: 1, d: 0};
    dirty      = '{r: 1, w: 1, x: 0, u: 0, a: 1, d: 1};
    retire_ptr = rob_idx_t'(100);
    for (int s = 0; s < 7; s++) begin
      present(5 + s, 1'b0, rob_idx_t'(101 + s), AccStore, PrivS, 1'b0, 1'b0, 1'b0, 12'h300);
      next_walk(12, req);
      check_plain_req(req, 5 + s);
      step();
      walk_result(req, update_rsp(AdVsLeaf, leaf(5 + s, 1'b0, clean, '0), '0));
    end
    steps(4);
    if (room) fail("room for a younger request with seven parked entries");
    if (!room_head) fail("no room for the request at the retire pointer");
    presented = cycle;
    present(12, 1'b0, rob_idx_t'(100), AccLoad, PrivS, 1'b0, 1'b0, 1'b0, 12'h040);
    next_walk(10, load_req);
    check_plain_req(load_req, 12);
    $display("head load walk requested %0d cycles after it arrived", cycle - presented);
    steps(2);
    walk_result(load_req, translation_rsp(leaf(12, 1'b0, dirty, '0), '0));
    steps(3);
    expect_answer(rob_idx_t'(100), CauseNone, pa_of(12, 12'h040), '0);
    for (int s = 0; s < 7; s++) begin
      retire_ptr = rob_idx_t'(101 + s);
      next_walk(6, req);
      check_commit_req(req, rob_idx_t'(101 + s), 1'b0);
      if (req.vpn != page_vpn(5 + s)) fail("commit walk for the wrong store");
      steps(2);
      walk_result(req, translation_rsp(leaf(5 + s, 1'b0, dirty, '0), '0));
      steps(3);
      expect_answer(rob_idx_t'(101 + s), CauseNone, pa_of(5 + s, 12'h300), '0);
    end
    expect_all_free();
  endtask

  // The commit walk finds the leaf changed to execute-only, which the head
  // load (MXR clear) is refused, while the younger load (MXR set) parks again.
  task automatic test_ad_commit_update();
    walk_req_t first;
    walk_req_t commit;
    walk_req_t second;
    perm_t     user_exec;
    user_exec  = '{r: 0, w: 0, x: 1, u: 1, a: 1, d: 0};
    retire_ptr = rob_idx_t'(120);
    present(13, 1'b0, 8'd121, AccLoad, PrivS, 1'b1, 1'b0, 1'b0, 12'h5c0);
    next_walk(12, first);
    present(13, 1'b0, 8'd122, AccLoad, PrivU, 1'b0, 1'b1, 1'b0, 12'h5c8);
    steps(2);
    walk_result(first, update_rsp(AdVsLeaf, leaf(13, 1'b0, PermUserRead, '0), '0));
    check_no_walk(6);
    retire_ptr = rob_idx_t'(121);
    next_walk(4, commit);
    check_commit_req(commit, 8'd121, 1'b0);
    steps(2);
    walk_result(commit, update_rsp(AdVsLeaf, leaf(13, 1'b0, user_exec, '0), '0));
    steps(4);
    expect_answer(8'd121, CauseLoadPage, '0, '0);
    expect_unanswered(8'd122);
    check_no_walk(6);
    retire_ptr = rob_idx_t'(122);
    next_walk(4, second);
    check_commit_req(second, 8'd122, 1'b0);
    steps(2);
    walk_result(second, translation_rsp(leaf(13, 1'b0, '{r: 0, w: 0, x: 1, u: 1, a: 1, d: 0},
                                              '0), '0));
    steps(3);
    expect_answer(8'd122, CauseNone, pa_of(13, 12'h5c8), '0);
    expect_insert(1, 8'd122);
    expect_all_free();
  endtask

  // The head load parks and the scheduler holds its commit request back. A
  // younger load of the page gets an entry and lookup of its own, because a
  // commit walk serves one waiter. A squash then takes both loads, so the held
  // request is withdrawn and no commit walk ever starts. The younger load comes
  // back and walks alone.
  task automatic test_ad_commit_squash_held();
    walk_req_t first;
    walk_req_t held;
    walk_req_t req;
    int        lookups_before;
    int        accepted;
    perm_t     read_clean;
    perm_t     read_used;
    read_clean = '{r: 1, w: 0, x: 0, u: 0, a: 0, d: 0};
    read_used  = '{r: 1, w: 0, x: 0, u: 0, a: 1, d: 0};
    retire_ptr = rob_idx_t'(140);
    present(14, 1'b0, 8'd140, AccLoad, PrivS, 1'b0, 1'b0, 1'b0, 12'h1a0);
    next_walk(12, first);
    check_plain_req(first, 14);
    steps(2);
    walk_req_ready = 1'b0;
    walk_result(first, update_rsp(AdVsLeaf, leaf(14, 1'b0, read_clean, '0), '0));
    wait_held_commit(4, held);
    check_commit_req(held, 8'd140, 1'b0);

    // younger load while the request is held
    lookups_before = lookups;
    present(14, 1'b0, 8'd141, AccLoad, PrivS, 1'b0, 1'b0, 1'b0, 12'h1a8);
    steps(3);
    if (lookups != lookups_before + 1) fail("a younger load joined the commit walk");
    if (!walk_req_valid || walk_req != held) fail("held commit request changed");
    if (!miss_live[held.miss]) fail("commit request not shown live while its waiter waits");

    // squash of both loads
    squash_valid = 1'b1;
    squash_idx   = rob_idx_t'(139);
    step();
    if (walk_req_valid) fail("held commit request not withdrawn after its waiter was squashed");
    if (miss_live != '0) fail($sformatf("entries %b shown live after the squash", miss_live));
    accepted       = walk_reqs.size();
    walk_req_ready = 1'b1;
    steps(SliceLatency + 3);
    expect_all_free();
    check_no_commit_since(accepted);

    // the younger load again, on its own
    present(14, 1'b0, 8'd141, AccLoad, PrivS, 1'b0, 1'b0, 1'b0, 12'h1a8);
    next_walk(14, req);
    check_plain_req(req, 14);
    steps(2);
    walk_result(req, translation_rsp(leaf(14, 1'b0, read_used, '0), '0));
    steps(3);
    expect_answer(8'd141, CauseNone, pa_of(14, 12'h1a8), '0);
    expect_unanswered(8'd140);
    expect_insert(1, 8'd141);
    check_no_commit_since(accepted);
    expect_all_free();
  endtask

  // The head store (S-mode, SUM set) parks and its commit request is held.
  // A squash takes it, and the same ROB index comes back as a U-mode AMO of
  // the same page, which may land in the freed entry. It must get a lookup
  // and a plain walk of its own, and its commit walk carries its own access.
  task automatic test_ad_commit_reuse();
    walk_req_t first;
    walk_req_t held;
    walk_req_t req;
    walk_req_t commit;
    int        lookups_before;
    int        accepted;
    perm_t     user_clean;
    perm_t     user_dirty;
    user_clean = '{r: 1, w: 1, x: 0, u: 1, a: 1, d: 0};
    user_dirty = '{r: 1, w: 1, x: 0, u: 1, a: 1, d: 1};
    retire_ptr = rob_idx_t'(160);
    present(15, 1'b0, 8'd160, AccStore, PrivS, 1'b1, 1'b0, 1'b0, 12'h2f0);
    next_walk(12, first);
    check_plain_req(first, 15);
    steps(2);
    walk_req_ready = 1'b0;
    walk_result(first, update_rsp(AdVsLeaf, leaf(15, 1'b0, user_clean, '0), '0));
    wait_held_commit(4, held);
    check_commit_req(held, 8'd160, 1'b0);
    steps(2);

    squash_valid = 1'b1;
    squash_idx   = rob_idx_t'(159);
    step();
    if (walk_req_valid) fail("held commit request not withdrawn after its waiter was squashed");

    // the same ROB index as a U-mode AMO, with the scheduler ready at once
    accepted       = walk_reqs.size();
    lookups_before = lookups;
    walk_req_ready = 1'b1;
    present(15, 1'b0, 8'd160, AccAmo, PrivU, 1'b0, 1'b0, 1'b0, 12'h2f8);
    next_walk(14, req);
    check_plain_req(req, 15);
    if (walk_reqs.size() != accepted + 1) fail("a walk started for the squashed store");
    if (lookups != lookups_before + 1) fail("the new miss did not make its own lookup");
    $display("squashed store used entry %0d, the AMO entry %0d", held.miss, req.miss);
    steps(2);
    walk_result(req, update_rsp(AdVsLeaf, leaf(15, 1'b0, user_clean, '0), '0));
    next_walk(4, commit);
    check_commit_req(commit, 8'd160, 1'b0);
    if (commit.miss != req.miss) fail("commit walk from another entry");
    steps(2);
    walk_result(commit, translation_rsp(leaf(15, 1'b0, user_dirty, '0), '0));
    steps(3);
    expect_answer(8'd160, CauseNone, pa_of(15, 12'h2f8), '0);
    expect_insert(1, 8'd160);
    expect_all_free();
  endtask

  // Six L2 hits of one core meet a slice that refuses every lookup in the
  // six cycles from the first arrival and again four cycles later, for two
  // cycles. Three misses then wait on one parity at once, and the oldest
  // must go first each time, ahead of a new miss too, with every answer at
  // T+8+2k.
  task automatic test_retry_order();
    int start;
    retire_ptr  = rob_idx_t'(0);
    retry_watch = 1'b1;
    lost_last   = 0;
    start       = cycle;
    for (int d = 0; d < 6; d++) refuse_at[start + d] = 1'b1;
    refuse_at[start + 8] = 1'b1;
    refuse_at[start + 9] = 1'b1;
    slc_req_ready = 1'b0;
    present_hit(20, 8'd1);
    present_hit(21, 8'd2);
    present_hit(22, 8'd3);
    step();
    present_hit(23, 8'd4);
    present_hit(24, 8'd5);
    steps(4);
    present_hit(25, 8'd6);
    for (int i = 0; i < 40 && lookup_wait.size() != 0; i++) step();
    if (lookup_wait.size() != 0) fail($sformatf("%0d lookups never presented", lookup_wait.size()));
    steps(SliceLatency + 2);
    for (int rob = 1; rob <= 6; rob++) begin
      int page;
      page = 19 + rob;
      expect_answer(rob_idx_t'(rob), CauseNone, pa_of(page, 12'h0c8), '0);
      if (!answer_cycle.exists(rob) || !expect_cycle.exists(rob)) continue;
      $display("rob %0d: answered at T+%0d, k = %0d", rob,
               answer_cycle[rob] - arrive_of[rob] + 2, expect_lost[rob]);
      if (answer_cycle[rob] != expect_cycle[rob]) begin
        fail($sformatf("rob %0d answered in cycle %0d, expected %0d (k = %0d)", rob,
                       answer_cycle[rob], expect_cycle[rob], expect_lost[rob]));
      end
    end
    expect_insert(6, 8'd6);
    retry_watch = 1'b0;
    expect_all_free();
  endtask

  // a plain walk request that the scheduler holds back, within a bound
  task automatic wait_held_plain(int bound, int page, output walk_req_t req);
    for (int i = 0; i < bound && !walk_req_valid; i++) step();
    if (!walk_req_valid) begin
      fail($sformatf("no walk request within %0d cycles", bound));
      req = '0;
    end else begin
      req = walk_req;
      check_plain_req(req, page);
    end
  endtask

  // Two loads of one page wait on a plain walk request that the scheduler
  // holds back. A squash takes both, so the request must be withdrawn before
  // the scheduler takes it, and its entry freed, with no walk for the page.
  task automatic test_walk_squash_held();
    walk_req_t held;
    walk_req_t req;
    int        accepted;
    perm_t     read_used;
    read_used      = '{r: 1, w: 0, x: 0, u: 0, a: 1, d: 0};
    retire_ptr     = rob_idx_t'(150);
    walk_req_ready = 1'b0;
    present(16, 1'b0, 8'd152, AccLoad, PrivS, 1'b0, 1'b0, 1'b0, 12'h040);
    wait_held_plain(12, 16, held);
    present(16, 1'b0, 8'd154, AccLoad, PrivS, 1'b0, 1'b0, 1'b0, 12'h048);
    steps(2);
    if (!walk_req_valid || walk_req != held) fail("held walk request changed");
    if (!miss_live[held.miss]) fail("held walk request not shown live while its loads wait");

    squash_valid = 1'b1;
    squash_idx   = rob_idx_t'(151);
    step();
    if (walk_req_valid) fail("held walk request not withdrawn after its loads were squashed");
    if (miss_live != '0) fail($sformatf("entries %b shown live after the squash", miss_live));
    expect_all_free();
    accepted       = walk_reqs.size();
    walk_req_ready = 1'b1;
    steps(4);
    if (walk_reqs.size() != accepted) fail("the scheduler took a walk for squashed loads");

    // a younger load of the same page walks on its own
    present(16, 1'b0, 8'd152, AccLoad, PrivS, 1'b0, 1'b0, 1'b0, 12'h050);
    next_walk(14, req);
    check_plain_req(req, 16);
    steps(2);
    walk_result(req, translation_rsp(leaf(16, 1'b0, read_used, '0), '0));
    steps(3);
    expect_answer(8'd152, CauseNone, pa_of(16, 12'h050), '0);
    expect_insert(1, 8'd152);
    expect_all_free();
  endtask

  // A squash takes the only load of a held plain walk request while an older
  // load of the same page merges into it in the same cycle. The request must
  // stay, and the older load is answered from its walk.
  task automatic test_walk_squash_held_merge();
    walk_req_t held;
    walk_req_t req;
    perm_t     read_used;
    read_used      = '{r: 1, w: 0, x: 0, u: 0, a: 1, d: 0};
    retire_ptr     = rob_idx_t'(160);
    walk_req_ready = 1'b0;
    present(17, 1'b0, 8'd165, AccLoad, PrivS, 1'b0, 1'b0, 1'b0, 12'h060);
    wait_held_plain(12, 17, held);

    squash_valid = 1'b1;
    squash_idx   = rob_idx_t'(164);
    present(17, 1'b0, 8'd163, AccLoad, PrivS, 1'b0, 1'b0, 1'b0, 12'h068);
    if (!walk_req_valid || walk_req != held) fail("held walk request withdrawn with a live load");
    if (!miss_live[held.miss]) fail("held walk request not shown live after the merge");
    steps(2);
    if (!walk_req_valid || walk_req != held) fail("held walk request changed");

    walk_req_ready = 1'b1;
    next_walk(4, req);
    if (req.miss != held.miss || req.vpn != held.vpn) fail("the scheduler took another request");
    steps(2);
    walk_result(req, translation_rsp(leaf(17, 1'b0, read_used, '0), '0));
    steps(3);
    expect_answer(8'd163, CauseNone, pa_of(17, 12'h068), '0);
    expect_unanswered(8'd165);
    expect_insert(1, 8'd163);
    expect_all_free();
  endtask

  // ---------------------------------------------------------------------------
  // Scopes that overtake L2 answers and walk results
  // ---------------------------------------------------------------------------
  typedef enum int {
    ScopeSamePage,
    ScopeSameRegion,
    ScopeOtherAsid,
    ScopeOtherRegion
  } scope_case_e;

  function automatic scope_t case_scope(scope_case_e kind, int page);
    scope_t scope;
    scope      = '0;
    scope.kind = ScopeAddrAsid;
    scope.vpn  = page_vpn(page);
    scope.asid = asid_t'(16'h0042);
    case (kind)
      ScopeSameRegion: begin
        scope.kind = ScopeAddr;
        scope.vpn  = page_vpn(page) ^ vpn_t'(1 << 18);
      end
      ScopeOtherAsid: scope.asid = asid_t'(16'h0043);
      ScopeOtherRegion: begin
        scope.kind = ScopeAddr;
        scope.vpn  = page_vpn(page) ^ vpn_t'(1 << 27);
      end
      default: ;
    endcase
    return scope;
  endfunction

  // One load that hits the slice, admitted in cycle A, with a scope applied
  // at the core in A + offset. Scopes in the 512 GiB region of the key and
  // in A+1 to A+5 drop the answer, which is presented again in A+6 and
  // answered at T+14 with three conflicts, and every other answer comes at
  // T+8. An epoch change, when asked for, comes with the scope, and the
  // slice labels its answer with the old epoch.
  task automatic cover_case(int page, rob_idx_t rob, scope_case_e kind, int offset,
                            bit new_epoch);
    int      admit;
    int      first_conflicts;
    bit      covers;
    bit      drop;
    epoch_t  old_epoch;
    scope_t  scope;
    string   what;
    old_epoch = epoch;
    scope     = case_scope(kind, page);
    covers    = kind inside {ScopeSamePage, ScopeSameRegion};
    what      = $sformatf("%s at A%s%0d%s", kind.name(), offset < 0 ? "-" : "+",
                          offset < 0 ? -offset : offset, new_epoch ? " with a new epoch" : "");
    slice_hits[page_vpn(page)] = leaf(page, 1'b0, PermRead, '0);
    slice_epoch = old_epoch;
    if (offset < 0) begin
      inv_apply = 1'b1;
      inv_scope = scope;
      if (new_epoch) epoch_at[cycle + 1] = old_epoch + 1'b1;
      step();
    end
    admit = cycle;
    if (offset == 0) begin
      inv_apply = 1'b1;
      inv_scope = scope;
    end else if (offset > 0) begin
      scope_at[admit + offset] = scope;
    end
    if (new_epoch && offset >= 0) epoch_at[admit + offset + 1] = old_epoch + 1'b1;
    first_conflicts = conflicts_total;
    shadow_seen.delete();
    present(page, 1'b0, rob, AccLoad, PrivS, 1'b0, 1'b0, 1'b0, 12'h0c8);
    // the slice takes the new epoch before a repeated lookup reads it
    steps(4);
    slice_epoch = epoch_at.exists(admit + offset + 1) ? epoch_at[admit + offset + 1] : old_epoch;
    steps(16);
    drop = (covers && offset >= 1 && offset <= 5) || (new_epoch && offset <= 0);
    expect_answer(rob, CauseNone, pa_of(page, 12'h0c8), '0);
    if (answer_cycle.exists(int'(rob)) &&
        answer_cycle[int'(rob)] != admit + (drop ? 12 : 6)) begin
      fail($sformatf("%s: answered in A+%0d, expected A+%0d", what,
                     answer_cycle[int'(rob)] - admit, drop ? 12 : 6));
    end
    if (conflicts_total - first_conflicts != (drop ? 3 : 0)) begin
      fail($sformatf("%s: %0d conflicts, expected %0d", what, conflicts_total - first_conflicts,
                     drop ? 3 : 0));
    end
    // a kept answer's insert carries the core's epoch of its arrival
    if (shadow_seen.size() != 1) begin
      fail($sformatf("%s: %0d shadow inserts", what, shadow_seen.size()));
    end else if (shadow_seen[0].epoch != epoch) begin
      fail($sformatf("%s: insert epoch %0d, core epoch %0d", what, shadow_seen[0].epoch, epoch));
    end
    $display("%s: answered at A+%0d", what, answer_cycle[int'(rob)] - admit);
    retire_ptr = rob + 1'b1;
    steps(2);
    slice_epoch = epoch;
    expect_all_free();
  endtask

  task automatic test_l2_fence_cover();
    int rob;
    rob = 1;
    retire_ptr = rob_idx_t'(rob);
    for (int kind = 0; kind < 4; kind++) begin
      for (int offset = -1; offset <= 6; offset++) begin
        // a covering scope meets a held answer in A+6, which is the held case
        if (kind <= ScopeSameRegion && offset == 6) continue;
        cover_case(40 + rob, rob_idx_t'(rob), scope_case_e'(kind), offset, 1'b0);
        rob++;
      end
    end
    // the epoch guard: a scope that the slice missed, up to the admission
    // cycle, drops the answer whatever it covers, and a later one does not
    for (int offset = -1; offset <= 2; offset++) begin
      cover_case(40 + rob, rob_idx_t'(rob), ScopeOtherRegion, offset, 1'b1);
      rob++;
    end
  endtask

  // A load that misses the slice walks, and its result arrives in cycle R.
  // A scope the core applies in R drops the result only when it covers the
  // key, and a result older than the core's registered epoch is dropped
  // whatever the scope. A dropped result sends the load back to its lookup,
  // which misses again and walks.
  task automatic transit_case(int page, rob_idx_t rob, scope_case_e kind, bit scope_now,
                              bit marked, bit huge_leaf);
    walk_req_t req;
    walk_rsp_t rsp;
    bit        drop;
    int        first_walks;
    string     what;
    what = $sformatf("%s%s%s", scope_now ? kind.name() : "no scope", marked ? ", marked" : "",
                     huge_leaf ? ", 512 GiB leaf" : "");
    shadow_seen.delete();
    first_walks = walk_reqs.size();
    present(page, 1'b0, rob, AccLoad, PrivS, 1'b0, 1'b0, 1'b0, 12'h0c8);
    next_walk(20, req);
    check_plain_req(req, page);
    steps(3);
    rsp = translation_rsp(leaf(page, 1'b0, PermRead, '0), '0);
    rsp.epoch = marked ? epoch - 1'b1 : epoch;
    rsp.huge_leaf = huge_leaf;
    if (scope_now) begin
      inv_apply = 1'b1;
      inv_scope = case_scope(kind, page);
      epoch_at[cycle + 1] = epoch + 1'b1;
      slice_epoch         = epoch + 1'b1;
    end
    walk_result(req, rsp);
    drop = marked || (scope_now && kind inside {ScopeSamePage, ScopeSameRegion});
    if (drop) begin
      next_walk(30, req);
      check_plain_req(req, page);
      steps(3);
      rsp       = translation_rsp(leaf(page, 1'b0, PermRead, '0), '0);
      rsp.epoch = epoch;
      walk_result(req, rsp);
    end
    steps(4);
    expect_answer(rob, CauseNone, pa_of(page, 12'h0c8), '0);
    if (walk_reqs.size() - first_walks != (drop ? 2 : 1)) begin
      fail($sformatf("%s: %0d walks, expected %0d", what, walk_reqs.size() - first_walks,
                     drop ? 2 : 1));
    end
    if (shadow_seen.size() != ((huge_leaf && !drop) ? 0 : 1)) begin
      fail($sformatf("%s: %0d shadow inserts", what, shadow_seen.size()));
    end
    $display("%s: %0d walks", what, walk_reqs.size() - first_walks);
    retire_ptr = rob + 1'b1;
    steps(2);
    expect_all_free();
  endtask

  task automatic test_walk_fence_transit();
    int rob;
    rob = 1;
    retire_ptr = rob_idx_t'(rob);
    for (int kind = 0; kind < 4; kind++) begin
      transit_case(60 + rob, rob_idx_t'(rob), scope_case_e'(kind), 1'b1, 1'b0, 1'b0);
      rob++;
    end
    transit_case(60 + rob, rob_idx_t'(rob), ScopeSamePage, 1'b0, 1'b1, 1'b0);
    rob++;
    transit_case(60 + rob, rob_idx_t'(rob), ScopeOtherAsid, 1'b1, 1'b1, 1'b0);
    rob++;
    transit_case(60 + rob, rob_idx_t'(rob), ScopeSamePage, 1'b0, 1'b0, 1'b1);
    rob++;
    transit_case(60 + rob, rob_idx_t'(rob), ScopeOtherAsid, 1'b1, 1'b0, 1'b1);
    rob++;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "ad_mixed";
    ctrl            = '0;
    ctrl.ad_hardware = 1'b1;
    csr             = '0;
    csr.satp_mode   = SatpSv48;
    csr.satp_ppn    = ppn_t'(44'h321);
    csr.vsatp_mode  = SatpSv48;
    csr.vsatp_ppn   = ppn_t'(44'h654);
    csr.hgatp_mode  = HgatpSv48x4;
    csr.hgatp_vmid  = vmid_t'(Vmid);
    csr.hgatp_ppn   = ppn_t'(44'h988);
    csr.mstatus_mxr = 1'b0;
    rst_n           = 1'b0;
    miss_valid      = 1'b0;
    miss_req        = '0;
    miss_ctx        = '0;
    miss_sum        = 1'b0;
    miss_mxr        = 1'b0;
    miss_gmxr       = 1'b0;
    retire_ptr      = '0;
    squash_valid    = 1'b0;
    squash_idx      = '0;
    slc_rsp_valid   = 1'b0;
    slc_rsp         = '0;
    walk_req_ready  = 1'b1;
    inflight        = 2'd0;
    fence_ack_valid = 1'b0;
    fence_ack_rob   = '0;
    epoch           = '0;
    walk_rsp_valid  = 1'b0;
    walk_rsp        = '0;
    inv_apply       = 1'b0;
    inv_scope       = '0;
    cycle           = 0;
    errors          = 0;
    lookups         = 0;
    slc_req_ready     = 1'b1;
    retry_watch     = 1'b0;
    slice_epoch     = '0;
    conflicts_total = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    steps(2);

    case (test_name)
      "ad_mixed":         test_ad_mixed();
      "ad_commit":        test_ad_commit();
      "ad_squash_parked": test_ad_squash_parked();
      "ad_commit_abandon": test_ad_commit_abandon();
      "ad_commit_dropped": test_ad_commit_dropped();
      "ad_scope":         test_ad_scope();
      "ad_reserve":       test_ad_reserve();
      "ad_commit_update": test_ad_commit_update();
      "ad_commit_squash_held": test_ad_commit_squash_held();
      "ad_commit_reuse":  test_ad_commit_reuse();
      "retry_order":      test_retry_order();
      "walk_squash_held": test_walk_squash_held();
      "walk_squash_held_merge": test_walk_squash_held_merge();
      "l2_fence_cover":   test_l2_fence_cover();
      "walk_fence_transit": test_walk_fence_transit();
      default:            $fatal(1, "unknown test %s", test_name);
    endcase
    steps(4);

    foreach (answers[rob]) begin
      if (!answer_checked.exists(rob)) fail($sformatf("unexpected answer for rob %0d", rob));
    end
    $display("%s: %0d answers, %0d walk requests, %0d lookups, %0d shadow inserts, %0d cycles",
             test_name, answers.size(), walk_reqs.size(), lookups, shadow_seen.size(), cycle);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
