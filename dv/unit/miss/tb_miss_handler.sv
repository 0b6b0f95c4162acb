// Unit testbench of gdt_miss_handler with core, slice and walk models
module tb_miss_handler
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter bit Formal = 1'b0
);

  localparam gdt_cfg_t    Cfg      = Formal ? FormalCfg : ReleaseCfg;
  localparam int unsigned CoreId   = 1;
  localparam int unsigned NumPages = 12;
  localparam int unsigned SliceLatency = 5;
  localparam logic [13:0] Vmid         = 14'h2a5;

  // ---------------------------------------------------------------------------
  // Knobs, set from +TEST
  // ---------------------------------------------------------------------------
  string test_name;
  int    num_cycles      = 4000;
  int    p_request       = 50;   // percent per cycle
  int    p_refuse        = 20;
  int    p_squash        = 3;
  int    p_squash_all    = 20;   // of the squashes
  int    p_retire        = 70;
  int    p_stale_slice   = 0;
  int    p_stale_walk    = 0;
  int    p_drop          = 0;
  int    p_axi_error     = 0;
  int    p_walk_ready    = 70;
  int    p_merge_result  = 50;
  int    p_abandon       = 0;
  int    p_fence_ack     = 2;
  int    p_inv           = 0;
  int    p_in_l2         = 50;
  int    p_store         = 30;
  int    walk_min        = 4;
  int    walk_max        = 40;
  int    num_active_pages = NumPages;
  bit    latency_mode    = 0;   // every page usable in L2, schedule checked exactly
  bit    reserve_mode    = 0;   // the head request arrives after every entry is busy
  bit    guest_mode      = 0;   // every page is a guest page of two-stage translation
  bit    hold_mode       = 0;   // dense L2 hits around one walk at a time
  // hardware A/D update: share of clean walks that end at a PTE needing an
  // update, and what a commit walk does after its own update
  int    p_ad            = 0;
  int    p_ad_again      = 20;
  int    p_commit_error  = 5;
  bit    ad_mode         = 0;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
`include "tb_miss_dut.svh"

  // ---------------------------------------------------------------------------
  // Reference page table, with its history across fences
  // ---------------------------------------------------------------------------
  typedef struct {
    bit     valid;
    vpn_t   base;
    level_e level;
    asid_t  asid;
    ppn_t   ppn;
    perm_t  perm;
    bit     in_l2;
    // guest pages: the G-stage leaf, and the GPA of the page's base
    bit     guest;
    gperm_t gperm;
    ppn_t   gppn;
    bit     g_valid;      // the G-stage maps the page
    bit     g_implicit;   // when it does not, the fault hits a VS-stage table read
    pa_t    pte_gpa;      // GPA of that VS-stage table entry
  } page_t;

  page_t page_hist  [NumPages][$];
  int    page_start [NumPages][$];

  function automatic page_t page_at(int page, int cycle);
    page_t result;
    result = page_hist[page][0];
    for (int i = 0; i < page_hist[page].size(); i++) begin
      if (page_start[page][i] <= cycle) result = page_hist[page][i];
    end
    return result;
  endfunction

  function automatic vpn_t tb_level_mask(level_e level);
    return (level == Level2M) ? {{(VpnWidth-9){1'b1}}, 9'b0} : {VpnWidth{1'b1}};
  endfunction

  // page holding a VPN in an address space, -1 when none
  function automatic int find_page(vpn_t vpn, asid_t asid, int cycle);
    for (int p = 0; p < NumPages; p++) begin
      page_t pg;
      pg = page_at(p, cycle);
      if (pg.asid == asid && ((pg.base ^ vpn) & tb_level_mask(pg.level)) == '0) return p;
    end
    return -1;
  endfunction

  // Slice of a 4 KiB page, by the hash of the interface specification taken
  // modulo the slice count
  function automatic int expected_slice(vpn_t vpn);
    return int'(vpn[1:0] ^ vpn[9:8] ^ vpn[17:16] ^ vpn[25:24]) % Cfg.NumSlices;
  endfunction

  function automatic tlb_entry_t page_entry(page_t pg);
    tlb_entry_t entry;
    entry       = '0;
    entry.vpn   = pg.base;
    entry.level = pg.level;
    entry.asid  = pg.asid;
    entry.core  = core_id_t'(CoreId);
    entry.ppn   = pg.ppn;
    entry.perm  = pg.perm;
    if (pg.guest) begin
      entry.virt  = 1'b1;
      entry.vmid  = vmid_t'(Vmid);
      entry.gperm = pg.gperm;
    end
    return entry;
  endfunction

  // GPA of the 4 KiB page of a VPN inside a guest page
  function automatic pa_t page_gpa(page_t pg, vpn_t vpn);
    ppn_t gppn;
    gppn = pg.gppn | (ppn_t'(vpn) & ~ppn_t'(tb_level_mask(pg.level)));
    return {gppn, 12'h000};
  endfunction

  function automatic perm_t random_perm(bit want_d);
    perm_t perm;
    int    kind;
    kind   = $urandom_range(0, 5);
    perm   = '0;
    perm.r = (kind != 0);
    perm.x = (kind == 0) || (kind == 3) || (kind == 5);
    perm.w = (kind >= 2) && perm.r;
    perm.u = $urandom_range(0, 1);
    perm.a = 1'b1;
    perm.d = want_d ? 1'b1 : $urandom_range(0, 1);
    return perm;
  endfunction

  function automatic page_t random_page(int p);
    page_t pg;
    pg.valid = latency_mode ? 1'b1 : ($urandom_range(0, 9) != 0);
    pg.level = ($urandom_range(0, 3) == 0) ? Level2M : Level4K;
    pg.base  = vpn_t'({$urandom(), $urandom()}) & tb_level_mask(pg.level);
    pg.base[VpnWidth-1:36] = {(VpnWidth-36){pg.base[35]}};
    pg.asid  = asid_t'(1 + (p % 2));
    pg.ppn   = ppn_t'({$urandom(), $urandom()});
    if (pg.level == Level2M) pg.ppn[8:0] = '0;
    pg.perm  = random_perm(latency_mode);
    if (!latency_mode && $urandom_range(0, 9) == 0) pg.perm.a = 1'b0;
    pg.in_l2 = latency_mode || ($urandom_range(0, 99) < p_in_l2);
    pg.guest      = guest_mode;
    pg.gperm      = '{r: $urandom_range(0, 3) != 0, w: $urandom_range(0, 2) != 0,
                      x: $urandom_range(0, 1)};
    pg.gppn       = ppn_t'({$urandom(), $urandom()}) & ppn_t'(38'h3f_ffff_ffff);
    if (pg.level == Level2M) pg.gppn[8:0] = '0;
    pg.g_valid    = !guest_mode || ($urandom_range(0, 7) != 0);
    pg.g_implicit = $urandom_range(0, 1);
    pg.pte_gpa    = pa_t'({$urandom(), $urandom()}) & pa_t'(50'h3_ffff_ffff_fff8);
    return pg;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference answer
  // ---------------------------------------------------------------------------
  function automatic bit ref_is_write(access_e access);
    return access == AccStore || access == AccAmo || access == AccHsv;
  endfunction

  function automatic bit ref_allowed(page_t pg, access_e access, priv_e priv, bit sum, bit mxr);
    if (priv == PrivU && !pg.perm.u) return 1'b0;
    if (priv == PrivS && pg.perm.u && (access == AccFetch || !sum)) return 1'b0;
    if (access == AccFetch || access == AccHlvx) return pg.perm.x;
    if (ref_is_write(access)) return pg.perm.w;
    return pg.perm.r || (mxr && pg.perm.x);
  endfunction

  // Every G-stage access counts as a user access, and only mstatus.MXR applies.
  function automatic bit ref_g_allowed(gperm_t gperm, access_e access, bit gmxr);
    if (access == AccFetch || access == AccHlvx) return gperm.x;
    if (ref_is_write(access)) return gperm.w;
    return gperm.r || (gmxr && gperm.x);
  endfunction

  function automatic cause_e ref_guest_fault(access_e access);
    if (access == AccFetch) return CauseFetchGuestPage;
    if (ref_is_write(access)) return CauseStoreGuestPage;
    return CauseLoadGuestPage;
  endfunction

  function automatic cause_e ref_page_fault(access_e access);
    if (access == AccFetch) return CauseFetchPage;
    if (ref_is_write(access)) return CauseStorePage;
    return CauseLoadPage;
  endfunction

  function automatic cause_e ref_access_fault(access_e access);
    if (access == AccFetch) return CauseFetchAccess;
    if (ref_is_write(access)) return CauseStoreAccess;
    return CauseLoadAccess;
  endfunction

  // ---------------------------------------------------------------------------
  // Requests and the ROB
  // ---------------------------------------------------------------------------
  typedef struct {
    int        page;
    core_req_t req;
    bit        sum;
    bit        mxr;
    bit        gmxr;
    int        accept;
    int        arrive;
    bit        squashed;
    bit        answered;
    int        expect_cycle;   // fixed L2-hit answer cycle, -1 when none
    int        squash_cycle;
    // What update outcomes of its key made of it. Two entries can hold one
    // key, so a request can be judged by an outcome of the other entry.
    int        ad_park;        // first outcome that needed the update, -1 when none
    bit        ad_unsure;      // needed it, but may belong to an entry answered before
    bit        ad_refused;
    cause_e    ad_cause;
    logic [XLEN-1:0] ad_gpa;
  } request_t;

  request_t requests [$];
  int       rob_id [256];        // live request of a ROB index, -1 when none
  int       rob_last [256];      // latest request that used a ROB index
  rob_idx_t retire_q;
  rob_idx_t tail_q;
  int       cycle;
  int       errors;
  int       stage1;
  int       stage2;
  int       answers;
  int       l2_answers;
  int       walk_answers;
  int       squashed_count;
  int       latency_hist [int];
  int       reserve_used;
  int       fence_wait;
  rob_idx_t retire_prev;
  int       cov_merge;
  int       cov_walk_repeat;
  int       cov_slice_repeat;
  int       cov_scope_repeat;
  int       cov_poison_drop;
  int       cov_spare;
  int       cov_hold;
  int       cov_pending_answer;
  int       cov_walk_multi;
  int       cov_late_merge;
  int       cov_squash_all_inflight;
  int       cov_guest_fault;
  int       cov_guest_implicit;
  int       cov_guest_slice_walk;
  int       cov_retry_squashed;  // cycles lost to a picked lookup squashed the cycle before
  int       conflicts_seen;
  int       conflicts_expected;
  int       conflicts_last;      // expected conflicts of the cycle before, reported now
  int       conflict_repeats;
  int       hold_watch;          // hold test: the one request that walks, -1 when none
  int       hold_ready;          // cycle its walk result was delivered, -1 before
  int       hold_checks;
  bit       head_withheld;       // reserve test: ROB index 0 issues last
  int       head_offered;
  bit       stop_requests;

  function automatic int live_count();
    int n;
    n = 0;
    foreach (requests[i]) if (!requests[i].squashed && !requests[i].answered) n++;
    return n;
  endfunction

  function automatic bit ref_squashed(rob_idx_t idx, rob_idx_t s, rob_idx_t ptr);
    int age_x;
    int age_s;
    age_x = int'(rob_idx_t'(idx - ptr));
    age_s = int'(rob_idx_t'(s - ptr));
    if (age_x >= 128) return 1'b0;
    if (age_s == 255) return 1'b1;
    return age_x > age_s;
  endfunction

  // ---------------------------------------------------------------------------
  // Slice model
  // ---------------------------------------------------------------------------
  typedef struct {
    int         due;
    miss_id_t   miss;
    int         id;        // request chosen by the reference scheduler
    vpn_t       vpn;
    asid_t      asid;
    bit         hit;
    tlb_entry_t entry;
    epoch_t     epoch;
  } slice_job_t;

  slice_job_t slice_jobs [$];
  int         pending_lookup [$];   // latency mode: requests waiting to present, oldest first
  int         readd_id [$];
  int         readd_cycle [$];
  epoch_t     epoch_q;

  function automatic void insert_pending(int id);
    int pos;
    pos = pending_lookup.size();
    foreach (pending_lookup[i]) begin
      if (requests[pending_lookup[i]].arrive > requests[id].arrive) begin
        pos = i;
        break;
      end
    end
    pending_lookup.insert(pos, id);
  endfunction

  // ---------------------------------------------------------------------------
  // Walk model
  // ---------------------------------------------------------------------------
  typedef struct {
    miss_id_t miss;
    vpn_t     vpn;
    asid_t    asid;
    bit       needs_d;
    int       due;
    bit       abandoned;
    page_t    page;
    bit       page_found;
    int       page_index;
    epoch_t   epoch;
    int       created;
    bit       flagged;
    bit       commit;
    int       waiter;      // commit walk: the request at the retire pointer
    access_e  access;
    priv_e    priv;
    bit       sum;
    bit       mxr;
  } walk_job_t;

  walk_job_t walk_jobs [$];
  int        access_error_cycle [string];
  int        fence_ack_expect;
  rob_idx_t  fence_ack_rob_q;
  int        fence_acks;
  bit        fence_pending;

  function automatic string key_name(vpn_t vpn, asid_t asid, bit needs_d);
    return $sformatf("%h_%h_%0d", vpn, asid, needs_d);
  endfunction

  function automatic string request_key(request_t r);
    return key_name(r.req.va[49:12], page_at(r.page, 0).asid, ref_is_write(r.req.access));
  endfunction

  // ---------------------------------------------------------------------------
  // A/D update model
  // ---------------------------------------------------------------------------
  typedef enum {
    WalkTranslation,
    WalkPageFault,
    WalkTableGuestFault,
    WalkFinalGuestFault,
    WalkAccessFault,
    WalkUpdate
  } walk_outcome_e;

  // An update outcome carries this PPN so that a translation made from it
  // shows up at the answer and shadow-insert checks.
  localparam ppn_t UpdateMarker = ppn_t'(44'h0ad000);

  // A key with an entry here ends every plain walk at a PTE needing an
  // update of that kind, until a commit walk makes the update. Pages with A
  // or D clear need the VS-leaf update without an entry.
  ad_kind_e ad_pending [string];
  int       last_answer_source [string];  // last result of the key that answers waiters
  int       last_release [string];        // last commit walk result of the key
  int       last_inv_cycle;
  int       commit_waiter;
  int       cov_ad_update;
  int       cov_ad_kind [3];
  int       cov_ad_parked;
  int       cov_ad_unsure;
  int       cov_ad_refused;
  int       cov_ad_refused_guest;
  int       cov_ad_commit_req;
  int       cov_ad_commit_answered;
  int       cov_ad_parked_squashed;
  int       cov_ad_commit_abandoned;
  int       cov_ad_commit_translation;
  int       cov_ad_commit_fault;
  int       cov_ad_commit_update;
  int       cov_ad_commit_dropped;
  int       cov_ad_memory_update;

  function automatic bit ref_perm_allowed(perm_t perm, access_e access, priv_e priv, bit sum,
                                          bit mxr);
    if (priv == PrivU && !perm.u) return 1'b0;
    if (priv == PrivS && perm.u && (access == AccFetch || !sum)) return 1'b0;
    if (access == AccFetch || access == AccHlvx) return perm.x;
    if (ref_is_write(access)) return perm.w;
    return perm.r || (mxr && perm.x);
  endfunction

  // A table PTE is needed by every waiter. A VS leaf is needed by a waiter
  // it allows, and a final G-stage leaf by a waiter both stages allow.
  function automatic ad_verdict_e ref_ad_verdict(ad_kind_e kind, tlb_entry_t entry,
                                                 access_e access, priv_e priv, bit sum, bit mxr,
                                                 bit gmxr);
    if (kind == AdTable) return AdNeeded;
    if (!entry.vs_bare && !ref_perm_allowed(entry.perm, access, priv, sum, mxr)) begin
      return AdPageFault;
    end
    if (kind == AdGLeaf && !ref_g_allowed(entry.gperm, access, gmxr)) return AdGuestFault;
    return AdNeeded;
  endfunction

  // Only a nested walk has G-stage leaves to update.
  function automatic ad_kind_e random_ad_kind(bit guest);
    if (!guest) return AdVsLeaf;
    return ad_kind_e'($urandom_range(0, 2));
  endfunction

  function automatic bit ad_clear(page_t pg, bit needs_d);
    return !pg.perm.a || (needs_d && !pg.perm.d);
  endfunction

  // What a walk finds in one version of the page, checks first
  function automatic walk_outcome_e page_outcome(page_t pg, bit found, bit needs_d);
    if (found && pg.guest && !pg.g_valid && pg.g_implicit) return WalkTableGuestFault;
    if (!found || !pg.valid) return WalkPageFault;
    if (ad_clear(pg, needs_d)) return ad_mode ? WalkUpdate : WalkPageFault;
    if (pg.guest && !pg.g_valid) return WalkFinalGuestFault;
    return WalkTranslation;
  endfunction

  function automatic tlb_entry_t update_entry(page_t pg);
    tlb_entry_t entry;
    entry        = page_entry(pg);
    entry.perm.a = 1'b1;
    entry.ppn    = entry.ppn ^ UpdateMarker;
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of one cycle's outputs
  // ---------------------------------------------------------------------------
  task automatic check_refill();
    int       id;
    request_t r;
    page_t    pg;
    cause_e   exp_cause;
    pa_t      exp_pa;
    logic [XLEN-1:0] exp_gpa;
    bit       exp_implicit;
    logic [XLEN-1:0] va;
    string    key;
    bit       access_exempt;
    bit       refused_answer;
    if (fence_ack_expect == cycle && !(refill_valid && refill.fence_ack)) begin
      if (!(squash_valid && ref_squashed(fence_ack_rob_q, squash_idx, retire_ptr))) begin
        $error("cycle %0d: fence acknowledgment missing", cycle);
        errors++;
      end
      fence_ack_expect = -1;
    end
    if (!refill_valid) return;
    if (refill.fence_ack) begin
      if (fence_ack_expect != cycle || refill.rob != fence_ack_rob_q) begin
        $error("cycle %0d: unexpected fence acknowledgment rob %0d", cycle, refill.rob);
        errors++;
      end
      fence_ack_expect = -1;
      fence_acks++;
      return;
    end
    id = rob_id[refill.rob];
    if (id < 0) begin
      $error("cycle %0d: answer for rob %0d with no live request (last %0d)", cycle,
             refill.rob, rob_last[refill.rob]);
      errors++;
      return;
    end
    r = requests[id];
    if (r.answered) begin
      $error("cycle %0d: second answer for request %0d", cycle, id);
      errors++;
    end
    requests[id].answered = 1'b1;
    answers++;
    va        = r.req.va;
    pg        = page_at(r.page, cycle - 1);
    exp_pa    = '0;
    exp_cause = CauseNone;
    exp_gpa   = '0;
    exp_implicit = 1'b0;
    // A G-stage fault on a VS-stage table read comes before the VS leaf, and
    // one on the final GPA after every check of the VS leaf.
    if (pg.guest && !pg.g_valid && pg.g_implicit) begin
      exp_cause    = ref_guest_fault(r.req.access);
      exp_gpa      = XLEN'(pg.pte_gpa);
      exp_implicit = 1'b1;
    end else if (!pg.valid || !pg.perm.a || (ref_is_write(r.req.access) && !pg.perm.d) ||
        !ref_allowed(pg, r.req.access, r.req.priv, r.sum, r.mxr)) begin
      exp_cause = ref_page_fault(r.req.access);
    end else if (pg.guest && (!pg.g_valid || !ref_g_allowed(pg.gperm, r.req.access, r.gmxr))) begin
      exp_cause = ref_guest_fault(r.req.access);
      exp_gpa   = XLEN'(page_gpa(pg, va[49:12])) | XLEN'(va[11:0]);
    end else if (pg.level == Level2M) begin
      exp_pa = {pg.ppn[PpnWidth-1:9], va[20:0]};
    end else begin
      exp_pa = {pg.ppn, va[11:0]};
    end
    key = key_name(va[49:12], pg.asid, ref_is_write(r.req.access));
    access_exempt = refill.cause == ref_access_fault(r.req.access) &&
                    access_error_cycle.exists(key) && access_error_cycle[key] >= r.accept &&
                    access_error_cycle[key] < cycle;
    // The fault of a refusing verdict is checked against the page below as
    // well. A waiter that needed the update is answered otherwise only after
    // a commit walk result of its key or a scope.
    refused_answer = r.ad_refused && refill.cause == r.ad_cause && refill.gpa == r.ad_gpa &&
                     !refill.implicit;
    if (refused_answer) begin
      cov_ad_refused++;
      if (r.ad_cause inside {CauseFetchGuestPage, CauseLoadGuestPage, CauseStoreGuestPage}) begin
        cov_ad_refused_guest++;
      end
    end else if (r.ad_park >= 0 && !access_exempt) begin
      if ((last_release.exists(key) && last_release[key] > r.ad_park) ||
          last_inv_cycle >= r.ad_park) begin
        cov_ad_commit_answered++;
      end else begin
        $error("cycle %0d: request %0d rob %0d answered cause %0d while parked since cycle %0d, with no commit walk result since",
               cycle, id, r.req.rob, refill.cause, r.ad_park);
        errors++;
      end
    end
    if (access_exempt) begin
      // an access fault from the walk this request waited on
    end else if (refill.cause != exp_cause || (exp_cause == CauseNone && refill.pa != exp_pa) ||
                 refill.gpa != exp_gpa || refill.implicit != exp_implicit) begin
      $error("cycle %0d: request %0d rob %0d access %s answered cause %0d pa %h gpa %h/%0d, expected %0d %h %h/%0d",
             cycle, id, r.req.rob, r.req.access.name(), refill.cause, refill.pa, refill.gpa,
             refill.implicit, exp_cause, exp_pa, exp_gpa, exp_implicit);
      for (int i = 0; i < page_hist[r.page].size(); i++) begin
        $display("  page %0d from cycle %0d: valid %0d perm %b ppn %h", r.page,
                 page_start[r.page][i], page_hist[r.page][i].valid, page_hist[r.page][i].perm,
                 page_hist[r.page][i].ppn);
      end
      $display("  accepted at %0d", r.accept);
      errors++;
    end
    if (latency_mode) begin
      if (r.expect_cycle != cycle) begin
        $error("cycle %0d: request %0d answered, expected at cycle %0d", cycle, id,
               r.expect_cycle);
        errors++;
      end
      latency_hist[cycle - r.accept]++;
      if ((cycle - r.accept) < 8 || ((cycle - r.accept) % 2) != 0) begin
        $error("cycle %0d: L2-hit latency %0d is not 8 + 2k", cycle, cycle - r.accept);
        errors++;
      end
    end
  endtask

  task automatic check_shadow();
    rob_idx_t owner [2];
    logic     owner_valid [2];
    int       pg_index;
    page_t    pg;
    tlb_entry_t expected;
    if (!shadow_ins_valid) return;
    pg_index = find_page(shadow_ins.entry.vpn, shadow_ins.entry.asid, cycle - 1);
    if (pg_index < 0) begin
      $error("cycle %0d: shadow insert of an unknown page %h", cycle, shadow_ins.entry.vpn);
      errors++;
      return;
    end
    pg = page_at(pg_index, cycle - 1);
    expected = page_entry(pg);
    if (int'(shadow_ins.slice) >= Cfg.NumSlices ||
        (pg.level == Level4K && int'(shadow_ins.slice) != expected_slice(pg.base))) begin
      $error("cycle %0d: shadow insert names slice %0d as its source", cycle, shadow_ins.slice);
      errors++;
    end
    // a translation read before a commit walk set D is still good
    if (ad_mode && !shadow_ins.entry.perm.d) expected.perm.d = 1'b0;
    if (shadow_ins.entry.ppn == (pg.ppn ^ UpdateMarker)) begin
      $error("cycle %0d: an update outcome reached the shadow insert", cycle);
      errors++;
    end else if (shadow_ins.entry != expected) begin
      $error("cycle %0d: shadow insert carries a stale or wrong translation", cycle);
      errors++;
    end
    owner[0]       = shadow_ins.itlb_owner;
    owner[1]       = shadow_ins.dtlb_owner;
    owner_valid[0] = shadow_ins.itlb_owner_valid;
    owner_valid[1] = shadow_ins.dtlb_owner_valid;
    for (int l = 0; l < 2; l++) begin
      int id;
      if (!owner_valid[l]) continue;
      id = rob_last[owner[l]];
      if (id < 0 || requests[id].squashed || requests[id].page != pg_index ||
          ((requests[id].req.access == AccFetch) != (l == 0))) begin
        $error("cycle %0d: shadow owner rob %0d (L1 %0d) is not a live waiter of the page",
               cycle, owner[l], l);
        errors++;
      end
    end
  endtask

  // A commit walk is asked for the parked waiter at the retire pointer and
  // carries its access, privilege, SUM and MXR.
  task automatic check_commit_request(int id);
    request_t r;
    commit_waiter = id;
    cov_ad_commit_req++;
    if (id < 0) return;
    r = requests[id];
    if (walk_req.age != '0 || !walk_req.nonspec || r.req.rob != retire_prev) begin
      $error("cycle %0d: commit walk for rob %0d, which is not at the retire pointer %0d",
             cycle, r.req.rob, retire_prev);
      errors++;
    end
    if (r.ad_park < 0 && !r.ad_unsure) begin
      $error("cycle %0d: commit walk for rob %0d, which no update outcome parked (refused %0d)",
             cycle, r.req.rob, r.ad_refused);
      errors++;
    end
    if (walk_req.access != r.req.access || walk_req.priv != r.req.priv ||
        walk_req.sum != r.sum || walk_req.mxr != r.mxr) begin
      $error("cycle %0d: commit walk carries access %s priv %0d sum %0d mxr %0d, rob %0d has %s %0d %0d %0d",
             cycle, walk_req.access.name(), walk_req.priv, walk_req.sum, walk_req.mxr,
             r.req.rob, r.req.access.name(), r.req.priv, r.sum, r.mxr);
      errors++;
    end
  endtask

  // A new walk request names its oldest waiter by age. That request was live
  // in the cycle the walk request was loaded and waits for the same key.
  bit walk_req_seen;

  task automatic check_walk_request();
    int       id;
    rob_idx_t oldest;
    if (walk_req_valid && !walk_req_seen) begin
      oldest = retire_prev + walk_req.age;
      id     = rob_last[oldest];
      if (id < 0 || requests[id].answered ||
          (requests[id].squashed && requests[id].squash_cycle < cycle) ||
          requests[id].req.va[49:12] != walk_req.vpn ||
          page_at(requests[id].page, 0).asid != walk_req.ctx.asid ||
          ref_is_write(requests[id].req.access) != walk_req.needs_d) begin
        $error("cycle %0d: walk request age names rob %0d, not a live waiter of its key",
               cycle, oldest);
        errors++;
      end
      if (walk_req.core != core_id_t'(CoreId) ||
          walk_req.mode != (walk_req.ctx.virt ? csr.vsatp_mode : csr.satp_mode) ||
          walk_req.root_ppn != (walk_req.ctx.virt ? csr.vsatp_ppn : csr.satp_ppn) ||
          walk_req.g_mode != csr.hgatp_mode || walk_req.g_root_ppn != csr.hgatp_ppn ||
          walk_req.g_mxr != csr.mstatus_mxr) begin
        $error("cycle %0d: walk request carries the wrong core or root", cycle);
        errors++;
      end
      if (walk_req.commit) begin
        check_commit_request(id);
      end else if (walk_req.access != AccFetch || walk_req.priv != PrivU || walk_req.sum ||
                   walk_req.mxr) begin
        $error("cycle %0d: plain walk request carries commit fields", cycle);
        errors++;
      end
    end
    walk_req_seen = walk_req_valid && !walk_req_ready;
    retire_prev   = retire_ptr;
  endtask

  task automatic sample_coverage();
    if (dut.new_merge && !dut.new_squashed) cov_merge++;
    for (int e = 0; e < Cfg.MissEntries; e++) begin
      if (dut.walk_target[e] && dut.walk_drop[e] && (|dut.wt_live_of[e])) cov_walk_repeat++;
      if (dut.walk_target[e] && dut.ent_covered[e]) cov_poison_drop++;
      if (dut.ent_answer[e] && inv_apply && dut.u_entries.key_scope[e] && (|dut.wt_live_of[e])) begin
        cov_scope_repeat++;
      end
    end
    if (slc_rsp_valid && dut.slice_drop && (|dut.wt_live_of[slc_rsp.miss])) cov_slice_repeat++;
    if (slc_rsp_valid && dut.ent_covered[slc_rsp.miss]) cov_poison_drop++;
    if (dut.u_insert.spare_load) cov_spare++;
    if (dut.new_merge && !dut.new_squashed && !miss_live[dut.merge_index]) cov_late_merge++;
    if (squash_valid && squash_idx == retire_ptr - 1'b1) begin
      for (int e = 0; e < Cfg.MissEntries; e++) begin
        if ((dut.ent_slice[e] || dut.ent_walk[e]) && (|dut.wt_live_of[e]) == 1'b0 &&
            (|dut.wt_member[e])) begin
          cov_squash_all_inflight++;
        end
      end
    end
    if (hold) cov_hold++;
    if (dut.u_lookup.retry_found_q && !dut.u_lookup.retry_alive_q) cov_retry_squashed++;
    if (refill_valid && !refill.fence_ack &&
        refill.cause inside {CauseFetchGuestPage, CauseLoadGuestPage, CauseStoreGuestPage}) begin
      if (refill.implicit) cov_guest_implicit++;
      else                 cov_guest_fault++;
    end
    if (slc_rsp_valid && slc_rsp.hit && slc_rsp.entry.perm.a && !dut.slice_drop &&
        !dut.slice_usable && slc_rsp.entry.virt) begin
      cov_guest_slice_walk++;
    end
    if (dut.u_answer.pending_take) cov_pending_answer++;
    if (walk_rsp_valid && $countones(walk_rsp.targets[CoreId]) > 1) cov_walk_multi++;
  endtask

  // the walk result of this cycle, for the A/D bookkeeping
  bit            delivered_valid;
  walk_job_t     delivered_job;
  walk_outcome_e delivered_outcome;
  bit            delivered_live;

  // A scope of the arrival cycle drops a walk result when it covers the
  // key's 512 GiB region. This bench sends only ScopeAll and ScopeAddr of
  // the run's own VMID.
  function automatic bit scope_covers_key(vpn_t vpn);
    if (!inv_apply) return 1'b0;
    if (inv_scope.kind == ScopeAll) return 1'b1;
    return inv_scope.vpn[VpnWidth-1:27] == vpn[VpnWidth-1:27];
  endfunction

  // A live update outcome judges every waiter of its key that arrived before
  // it. A waiter that another result of its key may have answered is left
  // out, because it need not belong to the entry that parks.
  task automatic note_walk_result();
    string      key;
    tlb_entry_t entry;
    bit         update;
    key    = key_name(delivered_job.vpn, delivered_job.asid, delivered_job.needs_d);
    update = delivered_live && delivered_outcome == WalkUpdate && walk_rsp.epoch == epoch &&
             !scope_covers_key(delivered_job.vpn);
    if (delivered_job.commit) begin
      if (!delivered_live) cov_ad_commit_dropped++;
      else if (delivered_outcome == WalkUpdate) cov_ad_commit_update++;
      else if (delivered_outcome == WalkTranslation) cov_ad_commit_translation++;
      else cov_ad_commit_fault++;
      last_release[key] = cycle;
    end
    if (!update) begin
      if (delivered_live) last_answer_source[key] = cycle;
      return;
    end
    cov_ad_update++;
    cov_ad_kind[int'(walk_rsp.ad_kind)]++;
    entry = walk_rsp.entry;
    foreach (requests[i]) begin
      request_t    r;
      ad_verdict_e verdict;
      r = requests[i];
      if (r.squashed || r.answered || r.arrive >= cycle) continue;
      if (request_key(r) != key) continue;
      verdict = ref_ad_verdict(walk_rsp.ad_kind, entry, r.req.access, r.req.priv, r.sum, r.mxr,
                               r.gmxr);
      if (r.ad_park < 0 && !r.ad_unsure && !r.ad_refused && last_answer_source.exists(key) &&
          last_answer_source[key] >= r.accept) begin
        if (verdict == AdNeeded) begin
          requests[i].ad_unsure = 1'b1;
          cov_ad_unsure++;
        end
        continue;
      end
      if (verdict == AdNeeded) begin
        if (r.ad_park < 0 && !r.ad_unsure) begin
          requests[i].ad_park = cycle;
          cov_ad_parked++;
        end
      end else begin
        requests[i].ad_refused = 1'b1;
        requests[i].ad_cause = (verdict == AdPageFault) ? ref_page_fault(r.req.access) :
                                                          ref_guest_fault(r.req.access);
        requests[i].ad_gpa   = (verdict == AdGuestFault) ?
                               (XLEN'(walk_rsp.gpa) | XLEN'(r.req.va[11:0])) : '0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  logic      offer_valid;
  core_req_t offer_req;
  int        offer_page;
  bit        offer_sum;
  bit        offer_mxr;
  bit        offer_gmxr;
  bit        retire_now;

  task automatic drive_inputs();
    int        head;
    rob_idx_t  new_retire;
    slice_job_t sj;

    // retire
    new_retire = retire_q;
    head       = rob_id[retire_q];
    retire_now = 1'b0;
    if (head >= 0 && requests[head].answered && $urandom_range(0, 99) < p_retire) begin
      retire_now = 1'b1;
      new_retire = retire_q + 1'b1;
    end
    retire_ptr = new_retire;

    // squash, judged after the retire
    squash_valid = 1'b0;
    squash_idx   = '0;
    if (!stop_requests && !reserve_mode && $urandom_range(0, 99) < p_squash) begin
      int window;
      window       = int'(rob_idx_t'(tail_q - new_retire));
      squash_valid = 1'b1;
      if (window == 0 || $urandom_range(0, 99) < p_squash_all) begin
        squash_idx = new_retire - 1'b1;
      end else begin
        squash_idx = new_retire + rob_idx_t'($urandom_range(0, window - 1));
      end
    end

    // miss from T+2
    miss_valid = 1'b0;
    miss_req   = '0;
    miss_ctx   = '0;
    miss_sum   = 1'b0;
    miss_mxr   = 1'b0;
    miss_gmxr  = 1'b0;
    if (stage2 >= 0) begin
      request_t r;
      r          = requests[stage2];
      miss_valid = 1'b1;
      miss_req   = r.req;
      miss_ctx.asid = page_at(r.page, 0).asid;
      miss_ctx.core = core_id_t'(CoreId);
      miss_ctx.virt = page_at(r.page, 0).guest;
      miss_ctx.vmid = miss_ctx.virt ? vmid_t'(Vmid) : '0;
      miss_sum   = r.sum;
      miss_mxr   = r.mxr;
      miss_gmxr  = r.gmxr;
    end
    inflight = 2'(stage1 >= 0) + 2'(stage2 >= 0);

    // slice answer
    slc_rsp_valid = 1'b0;
    slc_rsp       = '0;
    if (slice_jobs.size() > 0 && slice_jobs[0].due == cycle) begin
      sj                  = slice_jobs[0];
      slc_rsp_valid       = 1'b1;
      slc_rsp.core        = core_id_t'(CoreId);
      slc_rsp.miss        = sj.miss;
      slc_rsp.hit         = sj.hit;
      slc_rsp.entry       = sj.entry;
      slc_rsp.set         = set_idx_t'($urandom());
      slc_rsp.way         = way_t'($urandom());
      slc_rsp.epoch       = sj.epoch;
    end

    // walk answer
    walk_rsp_valid  = 1'b0;
    walk_rsp        = '0;
    delivered_valid = 1'b0;
    for (int i = 0; i < walk_jobs.size(); i++) begin
      walk_job_t     wj;
      bit            hold_back;
      bit            live;
      bit            found;
      int            q;
      string         key;
      page_t         pg;
      walk_outcome_e outcome;
      ad_kind_e      kind;
      wj = walk_jobs[i];
      hold_back = reserve_mode && head_withheld && !wj.abandoned;
      if (wj.due > cycle || hold_back) continue;
      walk_rsp_valid = 1'b1;
      walk_rsp.targets[CoreId][wj.miss] = 1'b1;
      walk_rsp.targets[CoreId ^ 1] = MaxMissEntries'($urandom());
      walk_rsp.epoch = ($urandom_range(0, 99) < p_stale_walk) ? wj.epoch - 1'b1 : wj.epoch;
      walk_rsp.dropped = wj.abandoned || ($urandom_range(0, 99) < p_drop);
      live  = !walk_rsp.dropped && walk_rsp.epoch == wj.epoch;
      key   = key_name(wj.vpn, wj.asid, wj.needs_d);
      pg    = wj.page;
      found = wj.page_found;
      q     = wj.page_index;
      // a commit walk starts again from the root after each update, so its
      // last reads see the page as it is now
      if (wj.commit) begin
        q     = find_page(wj.vpn, wj.asid, cycle);
        found = q >= 0;
        if (found) pg = page_at(q, cycle);
      end
      outcome = page_outcome(pg, found, wj.needs_d);
      kind    = AdVsLeaf;
      if (ad_mode && live) begin
        if (outcome == WalkTranslation && ad_pending.exists(key)) begin
          outcome = WalkUpdate;
          kind    = ad_pending[key];
        end else if (outcome == WalkTranslation && !wj.commit && $urandom_range(0, 99) < p_ad) begin
          kind            = random_ad_kind(pg.guest);
          ad_pending[key] = kind;
          outcome         = WalkUpdate;
        end
        // the commit walk makes the update itself when its waiter needs it
        if (outcome == WalkUpdate && wj.commit &&
            ref_ad_verdict(kind, update_entry(pg), wj.access, wj.priv, wj.sum, wj.mxr,
                           (wj.waiter >= 0) ? requests[wj.waiter].gmxr : 1'b0) == AdNeeded) begin
          if ($urandom_range(0, 99) < p_commit_error) begin
            outcome = WalkAccessFault;
          end else begin
            if (ad_clear(pg, wj.needs_d)) begin
              pg.perm.a = 1'b1;
              if (wj.needs_d) pg.perm.d = 1'b1;
              page_hist[q].push_back(pg);
              page_start[q].push_back(cycle);
              cov_ad_memory_update++;
            end
            ad_pending.delete(key);
            if ($urandom_range(0, 99) < p_ad_again) begin
              kind            = random_ad_kind(pg.guest);
              ad_pending[key] = kind;
            end else begin
              outcome = page_outcome(pg, found, wj.needs_d);
            end
          end
        end
      end
      if (outcome == WalkTranslation && $urandom_range(0, 99) < p_axi_error) begin
        outcome = WalkAccessFault;
      end
      case (outcome)
        WalkTableGuestFault: begin
          walk_rsp.fault    = 1'b1;
          walk_rsp.cause    = CauseLoadGuestPage;
          walk_rsp.implicit = 1'b1;
          walk_rsp.gpa      = pg.pte_gpa;
        end
        WalkPageFault: begin
          walk_rsp.fault = 1'b1;
          walk_rsp.cause = CauseLoadPage;
        end
        WalkFinalGuestFault: begin
          // the final GPA faults, and the result carries the VS leaf
          walk_rsp.fault        = 1'b1;
          walk_rsp.cause        = CauseLoadGuestPage;
          walk_rsp.gpa          = page_gpa(pg, wj.vpn);
          walk_rsp.entry        = page_entry(pg);
          walk_rsp.entry.perm.a = 1'b1;
        end
        WalkAccessFault: begin
          walk_rsp.fault = 1'b1;
          walk_rsp.cause = CauseLoadAccess;
          if (!walk_rsp.dropped) access_error_cycle[key] = cycle;
        end
        WalkUpdate: begin
          walk_rsp.update  = 1'b1;
          walk_rsp.ad_kind = kind;
          walk_rsp.entry   = update_entry(pg);
          if (pg.guest) walk_rsp.gpa = page_gpa(pg, wj.vpn);
        end
        default: begin
          walk_rsp.entry = page_entry(pg);
          if (pg.guest) walk_rsp.gpa = page_gpa(pg, wj.vpn);
        end
      endcase
      if (walk_rsp.dropped || walk_rsp.epoch != wj.epoch) begin
        walk_rsp.fault     = 1'b0;
        walk_rsp.implicit  = 1'b0;
        walk_rsp.entry     = page_entry(wj.page);
        walk_rsp.entry.ppn = walk_rsp.entry.ppn ^ ppn_t'(44'h5a5000);
        if (walk_rsp.dropped) walk_rsp.update = 1'b0;
      end
      delivered_valid   = 1'b1;
      delivered_job     = wj;
      delivered_outcome = outcome;
      delivered_live    = live;
      if (hold_mode && !walk_rsp.dropped && walk_rsp.epoch == wj.epoch) hold_ready = cycle;
      walk_jobs.delete(i);
      // the scheduler merges identical walks of this core into one result
      for (int j = walk_jobs.size() - 1; j >= 0; j--) begin
        if (!wj.commit && !walk_jobs[j].commit &&
            walk_jobs[j].vpn == wj.vpn && walk_jobs[j].asid == wj.asid &&
            walk_jobs[j].needs_d == wj.needs_d && !walk_jobs[j].abandoned &&
            walk_jobs[j].epoch == wj.epoch && $urandom_range(0, 99) < p_merge_result) begin
          walk_rsp.targets[CoreId][walk_jobs[j].miss] = 1'b1;
          walk_jobs.delete(j);
        end
      end
      break;
    end
    if (!walk_rsp_valid && $urandom_range(0, 99) < 5) begin
      // a result for another core only
      walk_rsp_valid = 1'b1;
      walk_rsp.targets[CoreId ^ 1] = MaxMissEntries'($urandom()) | 1'b1;
    end
    walk_req_ready = $urandom_range(0, 99) < p_walk_ready;

    // fence acknowledgment
    if (!fence_pending && fence_ack_expect < 0 && !stop_requests &&
        $urandom_range(0, 99) < p_fence_ack) begin
      fence_pending   = 1'b1;
      fence_ack_rob   = rob_idx_t'($urandom());
    end
    fence_ack_valid = fence_pending;

    // leaf: remap a page and apply its scope
    inv_apply = 1'b0;
    inv_scope = '0;
    if (!stop_requests && $urandom_range(0, 999) < p_inv) begin
      int p;
      p = $urandom_range(0, num_active_pages - 1);
      if (num_active_pages * 2 <= NumPages) p = p * 2;
      apply_scope(p);
    end else if (stop_requests && scope_topup_wanted() && answer_page() >= 0) begin
      apply_scope(answer_page());
    end
    epoch = epoch_q;

    // new request offered at T
    offer_valid = 1'b0;
    if (!stop_requests && $urandom_range(0, 99) < p_request &&
        int'(rob_idx_t'(tail_q - retire_q)) < 100) begin
      access_e acc;
      int      k;
      page_t   pg;
      k   = $urandom_range(0, 99);
      acc = (k < p_store) ? (($urandom_range(0, 3) == 0) ? AccAmo : AccStore) :
            (k < p_store + 25) ? AccFetch : AccLoad;
      // the hypervisor loads and stores run as a guest access
      if (guest_mode && $urandom_range(0, 3) == 0) begin
        acc = ref_is_write(acc) ? AccHsv : (acc == AccFetch) ? AccHlvx : AccHlv;
      end
      // with few pages in play, only one address space is used
      offer_page = $urandom_range(0, num_active_pages - 1);
      if (num_active_pages * 2 <= NumPages) offer_page = offer_page * 2;
      if (hold_mode) begin
        if (hold_watch < 0 && stage1 < 0 && stage2 < 0 && $urandom_range(0, 3) == 0) begin
          offer_page = 0;
        end else if (offer_page == 0) begin
          offer_page = 2;
        end
      end
      pg         = page_at(offer_page, cycle);
      offer_req  = '0;
      offer_req.access = acc;
      offer_req.priv   = ($urandom_range(0, 1) == 0) ? PrivU : PrivS;
      offer_req.va[47:12] = pg.base;
      if (pg.level == Level2M) offer_req.va[20:12] = 9'($urandom());
      offer_req.va[11:0]  = 12'($urandom());
      offer_req.va[63:48] = {16{offer_req.va[47]}};
      offer_req.spec   = $urandom_range(0, 1);
      offer_sum  = $urandom_range(0, 1);
      offer_mxr  = $urandom_range(0, 1);
      offer_gmxr = $urandom_range(0, 1);
      offer_valid = 1'b1;
    end

    if (stop_requests && topup_wanted() && live_count() == 0 && stage1 < 0 && stage2 < 0) begin
      topup_offer();
    end else if (stop_requests && scope_topup_wanted() && live_count() == 0 && stage1 < 0 &&
                 stage2 < 0) begin
      scope_topup_offer();
    end

    // the slice refuses some presentations
    slc_req_ready = $urandom_range(0, 99) >= p_refuse;
  endtask

  // Remap page p and apply its scope at the leaf in this cycle
  task automatic apply_scope(int p);
    page_t pg;
    pg = page_at(p, cycle);
    pg.ppn  = ppn_t'({$urandom(), $urandom()});
    if (pg.level == Level2M) pg.ppn[8:0] = '0;
    pg.perm = random_perm(1'b0);
    if (guest_mode) begin
      pg.gperm   = '{r: $urandom_range(0, 3) != 0, w: $urandom_range(0, 2) != 0,
                     x: $urandom_range(0, 1)};
      pg.g_valid = $urandom_range(0, 3) != 0;
    end
    page_hist[p].push_back(pg);
    page_start[p].push_back(cycle);
    inv_apply = 1'b1;
    if ($urandom_range(0, 1) == 0) begin
      epoch_q = epoch_q + 1'b1;
    end else begin
      // a later scope of the same group: the walker restarts the walks it
      // covers, so they read the new mapping under the same epoch
      foreach (walk_jobs[i]) begin
        int q;
        q = find_page(walk_jobs[i].vpn, walk_jobs[i].asid, cycle);
        walk_jobs[i].page_found = q >= 0;
        if (q >= 0) walk_jobs[i].page = page_at(q, cycle);
      end
    end
    if ($urandom_range(0, 3) == 0) begin
      inv_scope.kind = ScopeAll;
    end else begin
      inv_scope.kind = ScopeAddr;
      inv_scope.vpn  = pg.base;
    end
    inv_scope.virt = guest_mode;
    inv_scope.vmid = guest_mode ? vmid_t'(Vmid) : '0;
  endtask

  // After the random phase, a run with scopes whose stream never sent a
  // held result back to its lookup gets directed requests that walk, and a
  // scope meets each result while it waits to be answered, so the reach
  // check below holds whichever simulator draws the stream.
  function automatic bit scope_topup_wanted();
    return p_inv > 0 && cov_scope_repeat == 0 && cycle < num_cycles + 2000;
  endfunction

  // page of an entry that holds a result for a waiter, -1 when none
  function automatic int answer_page();
    for (int e = 0; e < Cfg.MissEntries; e++) begin
      if (dut.ent_answer[e] && (|dut.wt_member[e])) begin
        return find_page(dut.ent_vpn[e], dut.ent_ctx[e].asid, cycle);
      end
    end
    return -1;
  endfunction

  // a load of a page that the slice does not hold, so it walks
  task automatic scope_topup_offer();
    int    pick;
    page_t pg;
    pick = 0;   // in play in every run
    pg   = page_at(pick, cycle);
    if (pg.in_l2) begin
      pg.in_l2 = 1'b0;
      page_hist[pick].push_back(pg);
      page_start[pick].push_back(cycle);
    end
    offer_page          = pick;
    offer_req           = '0;
    offer_req.access    = AccLoad;
    offer_req.priv      = PrivS;
    offer_req.va[47:12] = pg.base;
    offer_req.va[11:0]  = 12'h010;
    offer_req.va[63:48] = {16{offer_req.va[47]}};
    offer_req.spec      = 1'b1;
    offer_sum           = 1'b1;
    offer_mxr           = 1'b0;
    offer_gmxr          = 1'b0;
    offer_valid         = 1'b1;
    topup_offers++;
  endtask

  // After the random phase, a guest run whose stream sent no slice hit to a
  // walk gets directed requests that do, one at a time, so the reach check
  // below holds whichever simulator draws the stream.
  int topup_offers = 0;

  function automatic bit topup_wanted();
    return guest_mode && cov_guest_slice_walk == 0 && cycle < num_cycles + 2000;
  endfunction

  // A guest page the slice holds, with an access its entry cannot serve: a
  // write while D is clear, or one the G-stage refuses. When no page has
  // one, page 0 is mapped again so that the G-stage refuses fetches, and
  // the slice takes the page if it does not hold it. An update that the
  // walk model still owes the page is dropped. Nothing is in flight, so no
  // answer depends on the old mapping.
  task automatic topup_offer();
    access_e kinds [3] = '{AccFetch, AccLoad, AccStore};
    int      pick_page;
    access_e pick_access;
    page_t   pg;
    pick_page = -1;
    for (int n = 0; n < num_active_pages && pick_page < 0; n++) begin
      int p;
      p  = (num_active_pages * 2 <= NumPages) ? n * 2 : n;
      pg = page_at(p, cycle);
      if (!(pg.valid && pg.guest && pg.perm.a && pg.g_valid)) continue;
      foreach (kinds[k]) begin
        if (pick_page < 0 && ((ref_is_write(kinds[k]) && !pg.perm.d) ||
                              !ref_g_allowed(pg.gperm, kinds[k], 1'b0))) begin
          pick_page   = p;
          pick_access = kinds[k];
        end
      end
    end
    if (pick_page < 0) begin
      pick_page   = 0;
      pick_access = AccFetch;
      pg          = page_at(0, cycle);
      pg.valid    = 1'b1;
      pg.perm.a   = 1'b1;
      pg.g_valid  = 1'b1;
      pg.gperm.x  = 1'b0;
      page_hist[0].push_back(pg);
      page_start[0].push_back(cycle);
    end
    pg = page_at(pick_page, cycle);
    ad_pending.delete(key_name(pg.base, pg.asid, 1'b0));
    ad_pending.delete(key_name(pg.base, pg.asid, 1'b1));
    if (!pg.in_l2) begin
      pg.in_l2 = 1'b1;
      page_hist[pick_page].push_back(pg);
      page_start[pick_page].push_back(cycle);
    end
    offer_page          = pick_page;
    offer_req           = '0;
    offer_req.access    = pick_access;
    offer_req.priv      = PrivS;
    offer_req.va[47:12] = pg.base;
    offer_req.va[11:0]  = 12'h008;
    offer_req.va[63:48] = {16{offer_req.va[47]}};
    offer_req.spec      = 1'b1;
    offer_sum           = 1'b1;
    offer_mxr           = 1'b0;
    offer_gmxr          = 1'b0;
    offer_valid         = 1'b1;
    topup_offers++;
  endtask

  task automatic update_model();
    rob_idx_t new_tail;
    int       exp_conflicts;

    // retire first, then the squash
    if (retire_now) begin
      rob_id[retire_q] = -1;
      retire_q = retire_q + 1'b1;
    end
    if (squash_valid) begin
      new_tail = squash_idx + 1'b1;
      for (rob_idx_t x = retire_q; x != tail_q; x++) begin
        if (ref_squashed(x, squash_idx, retire_q) && rob_id[x] >= 0) begin
          if (requests[rob_id[x]].ad_park >= 0) cov_ad_parked_squashed++;
          requests[rob_id[x]].squashed = 1'b1;
          requests[rob_id[x]].squash_cycle = cycle;
          squashed_count++;
          rob_id[x] = -1;
        end
      end
      tail_q = new_tail;
    end

    if ($test$plusargs("TRACE")) begin
      $display("%0d: miss %0d rob %0d va %h | slc %0d/%0d e%0d vpn %h | rsp %0d e%0d hit %0d ep %0d d%0d | walk %0d/%0d e%0d | wrsp %0d t%b f%0d c%0d dr%0d ep %0d u%0d | commit %0d live %b | refill %0d rob %0d c%0d | inv %0d k%0d vpn %h ep %0d | st %b",
        cycle, miss_valid, miss_req.rob, miss_req.va[47:0], slc_req_valid, slc_req_ready,
        slc_req.miss, slc_req.vpn, slc_rsp_valid, slc_rsp.miss, slc_rsp.hit, slc_rsp.epoch,
        slc_rsp.entry.perm.d, walk_req_valid, walk_req_ready, walk_req.miss, walk_rsp_valid,
        walk_rsp.targets[CoreId], walk_rsp.fault, walk_rsp.cause, walk_rsp.dropped,
        walk_rsp.epoch, walk_rsp.update, walk_req.commit, miss_live, refill_valid, refill.rob,
        refill.cause, inv_apply, inv_scope.kind, inv_scope.vpn, epoch, {dut.ent_answer, dut.ent_walk, dut.ent_walk_req, dut.ent_slice, dut.ent_lookup});
    end
    check_refill();
    check_shadow();
    check_walk_request();
    sample_coverage();
    if (delivered_valid) note_walk_result();
    if (inv_apply) last_inv_cycle = cycle;

    if (fence_pending) fence_wait++;
    else fence_wait = 0;
    if (fence_wait > 40) begin
      $error("cycle %0d: fence acknowledgment waits for the refill lane", cycle);
      errors++;
    end

    // latency mode: the presentation must follow the reference schedule, and
    // every request of this cycle's parity that is not admitted loses a cycle
    exp_conflicts = 0;
    if (latency_mode) begin
      int exp_id;
      bit first;
      exp_id = -1;
      first  = 1'b1;
      foreach (pending_lookup[i]) begin
        request_t r;
        r = requests[pending_lookup[i]];
        if ((r.arrive % 2) == (cycle % 2)) begin
          if (r.squashed && r.squash_cycle < cycle) begin
            // freed by last cycle's squash: it still takes the cycle if it
            // was the oldest, but no longer counts
          end else begin
            if (first) exp_id = pending_lookup[i];
            exp_conflicts++;
          end
          first = 1'b0;
        end
      end
      // Lookups present in acceptance order, so an older lookup of the other
      // parity that still waits holds the pick back
      foreach (pending_lookup[i]) begin
        request_t r;
        r = requests[pending_lookup[i]];
        if (exp_id < 0 || pending_lookup[i] == exp_id) break;
        if (!(r.squashed && r.squash_cycle < cycle)) exp_id = -1;
      end
      if (exp_id >= 0 && slc_req_ready) exp_conflicts--;
      if (slc_req_valid != (exp_id >= 0)) begin
        $error("cycle %0d: lookup presented %0d, expected %0d", cycle, slc_req_valid,
               exp_id >= 0);
        errors++;
      end else if (exp_id >= 0 && slc_req.vpn != requests[exp_id].req.va[49:12]) begin
        $error("cycle %0d: presented VPN %h, expected request %0d", cycle, slc_req.vpn,
               exp_id);
        errors++;
      end
      if (slc_req_valid && slc_req_ready && exp_id >= 0) begin
        foreach (pending_lookup[i]) begin
          if (pending_lookup[i] == exp_id) begin
            pending_lookup.delete(i);
            break;
          end
        end
      end
    end

    // slice admission
    if (slc_req_valid && slc_req_ready) begin
      slice_job_t sj;
      int p;
      if (int'(slc_req.slice) != expected_slice(slc_req.vpn) ||
          slc_req.core != core_id_t'(CoreId)) begin
        $error("cycle %0d: lookup sent to the wrong slice", cycle);
        errors++;
      end
      p        = find_page(slc_req.vpn, slc_req.ctx.asid, cycle);
      sj.due   = cycle + SliceLatency;
      sj.miss  = slc_req.miss;
      sj.id    = -1;
      sj.vpn   = slc_req.vpn;
      sj.asid  = slc_req.ctx.asid;
      sj.epoch = epoch_q;
      sj.hit   = 1'b0;
      sj.entry = '0;
      if (p >= 0) begin
        page_t pg;
        pg = page_at(p, cycle);
        sj.hit   = pg.valid && pg.in_l2 && pg.perm.a && pg.g_valid;
        sj.entry = page_entry(pg);
        // a PTE waiting for its update is in no TLB
        if (ad_pending.exists(key_name(slc_req.vpn, slc_req.ctx.asid, 1'b0)) ||
            ad_pending.exists(key_name(slc_req.vpn, slc_req.ctx.asid, 1'b1))) begin
          sj.hit = 1'b0;
        end
      end
      if ($urandom_range(0, 99) < p_stale_slice) begin
        sj.epoch     = epoch_q - 1'b1;
        sj.hit       = 1'b1;
        sj.entry.ppn = sj.entry.ppn ^ ppn_t'(44'h3c3000);
      end
      slice_jobs.push_back(sj);
    end

    // slice answer bookkeeping
    if (slc_rsp_valid) begin
      slice_job_t sj;
      sj = slice_jobs.pop_front();
      if (sj.hit) begin
        last_answer_source[key_name(sj.vpn, sj.asid, 1'b0)] = cycle;
        last_answer_source[key_name(sj.vpn, sj.asid, 1'b1)] = cycle;
      end
      if (latency_mode && sj.id >= 0) begin
        request_t r;
        r = requests[sj.id];
        if (epoch_stale(sj.epoch, epoch_q)) begin
          if (!r.squashed) begin
            readd_id.push_back(sj.id);
            readd_cycle.push_back(cycle + 1);
            exp_conflicts += 3;
            conflict_repeats++;
          end
        end else if (!r.squashed) begin
          requests[sj.id].expect_cycle = cycle + 1;
        end
      end
    end

    // the count of a cycle is reported in the next one
    if (latency_mode) begin
      conflicts_seen     += int'(conflict_count);
      conflicts_expected += conflicts_last;
      if (int'(conflict_count) != conflicts_last) begin
        $error("cycle %0d: %0d bank conflicts reported, expected %0d", cycle, conflict_count,
               conflicts_last);
        errors++;
      end
    end
    conflicts_last = exp_conflicts;

    // hold test: an answer that waits while the refill lane carries another
    // one must withhold the core port in the next cycle
    if (hold_mode && hold_watch >= 0) begin
      if (requests[hold_watch].answered) begin
        hold_watch = -1;
      end else if (hold_ready >= 0 && cycle >= hold_ready + 2) begin
        hold_checks++;
        if (!refill_valid || !hold) begin
          $error("cycle %0d: walk answer waits, refill %0d, hold %0d", cycle, refill_valid, hold);
          errors++;
        end
      end
    end

    // walk requests
    if (walk_req_valid && walk_req_ready) begin
      walk_job_t wj;
      int p;
      wj.miss      = walk_req.miss;
      wj.vpn       = walk_req.vpn;
      wj.asid      = walk_req.ctx.asid;
      wj.needs_d   = walk_req.needs_d;
      wj.due       = cycle + $urandom_range(walk_min, walk_max);
      wj.abandoned = 1'b0;
      p            = find_page(walk_req.vpn, walk_req.ctx.asid, cycle);
      wj.page_found = p >= 0;
      if (p >= 0) wj.page = page_at(p, cycle);
      wj.page_index = p;
      wj.epoch     = epoch_q;
      wj.created   = cycle;
      wj.flagged   = 1'b0;
      wj.commit    = walk_req.commit;
      wj.waiter    = walk_req.commit ? commit_waiter : -1;
      wj.access    = walk_req.access;
      wj.priv      = walk_req.priv;
      wj.sum       = walk_req.sum;
      wj.mxr       = walk_req.mxr;
      walk_jobs.push_back(wj);
    end
    foreach (walk_jobs[i]) begin
      int waiter;
      // The walker abandons a commit walk whose entry has no live waiter,
      // before its AtomicCompare. That waiter is always at the retire
      // pointer, so only a squash of every waiter may take the entry down.
      if (walk_jobs[i].commit) begin
        waiter = walk_jobs[i].waiter;
        if (walk_jobs[i].abandoned) continue;
        if (waiter >= 0 && requests[waiter].squashed && requests[waiter].squash_cycle < cycle &&
            miss_live[walk_jobs[i].miss] && !walk_jobs[i].flagged) begin
          $error("cycle %0d: commit walk of entry %0d for rob %0d shown live after that waiter was squashed at cycle %0d",
                 cycle, walk_jobs[i].miss, requests[waiter].req.rob, requests[waiter].squash_cycle);
          errors++;
          walk_jobs[i].flagged = 1'b1;
        end
        if (walk_jobs[i].created < cycle - 1 && !miss_live[walk_jobs[i].miss]) begin
          if (waiter >= 0 && !requests[waiter].squashed) begin
            $error("cycle %0d: commit walk of entry %0d not shown live while rob %0d waits",
                   cycle, walk_jobs[i].miss, requests[waiter].req.rob);
            errors++;
          end
          walk_jobs[i].abandoned = 1'b1;
          walk_jobs[i].due       = cycle + $urandom_range(1, 3);
          cov_ad_commit_abandoned++;
        end
        continue;
      end
      if (!walk_jobs[i].abandoned && !miss_live[walk_jobs[i].miss] &&
          $urandom_range(0, 99) < p_abandon) begin
        walk_jobs[i].abandoned = 1'b1;
        walk_jobs[i].due = cycle + $urandom_range(1, 3);
      end
    end

    // fence acknowledgment
    if (fence_ack_taken) begin
      if (!fence_ack_valid) begin
        $error("cycle %0d: fence acknowledgment taken while none waits", cycle);
        errors++;
      end
      fence_ack_expect = cycle + 1;
      fence_ack_rob_q  = fence_ack_rob;
      fence_pending    = 1'b0;
    end

    // acceptance at T and the T+1, T+2 stages
    stage2 = -1;
    if (stage1 >= 0 && !requests[stage1].squashed) stage2 = stage1;
    stage1 = -1;
    if (reserve_mode && head_withheld && !offer_valid && live_count() >= Cfg.MissEntries - 1 && !room) begin
      offer_valid = 1'b1;   // the withheld head request
    end
    if (offer_valid && !hold) begin
      request_t r;
      rob_idx_t rob;
      bit       is_head;
      bit       use_head;
      use_head = reserve_mode && head_withheld && live_count() >= Cfg.MissEntries - 1 && !room;
      rob      = use_head ? rob_idx_t'(0) : tail_q;
      is_head  = (rob == retire_q);
      if (is_head ? room_head : room) begin
        r.page     = offer_page;
        r.req      = offer_req;
        r.req.rob  = rob;
        r.sum      = offer_sum;
        r.mxr      = offer_mxr;
        r.gmxr     = offer_gmxr;
        r.accept   = cycle;
        r.arrive   = cycle + 2;
        r.squashed = 1'b0;
        r.answered = 1'b0;
        r.expect_cycle = -1;
        r.squash_cycle = -1;
        r.ad_park      = -1;
        r.ad_unsure    = 1'b0;
        r.ad_refused   = 1'b0;
        r.ad_cause     = CauseNone;
        r.ad_gpa       = '0;
        if (use_head) begin
          if (room || !room_head) begin
            $error("cycle %0d: head request accepted without needing the reserve", cycle);
            errors++;
          end
          reserve_used++;
        end
        requests.push_back(r);
        if (hold_mode && offer_page == 0) begin
          hold_watch = requests.size() - 1;
          hold_ready = -1;
        end
        rob_id[rob]   = requests.size() - 1;
        rob_last[rob] = requests.size() - 1;
        stage1        = requests.size() - 1;
        if (use_head) begin
          head_withheld = 1'b0;
          head_offered  = cycle;
        end else begin
          tail_q = tail_q + 1'b1;
        end
      end
    end

    // re-presented lookups after a stale answer
    for (int i = readd_id.size() - 1; i >= 0; i--) begin
      if (readd_cycle[i] == cycle + 1) begin
        if (!requests[readd_id[i]].squashed) insert_pending(readd_id[i]);
        readd_id.delete(i);
        readd_cycle.delete(i);
      end
    end
  endtask

  // the request arriving next cycle joins the reference schedule
  task automatic arrive_next();
    if (latency_mode && stage2 >= 0) insert_pending(stage2);
  endtask

  // Squashed requests leave the reference schedule at the end of the cycle
  // after their squash, because the lookup picked for a cycle is chosen
  // before the squash of the cycle before is known. When the oldest lookup
  // due in a cycle was squashed in the cycle before, no lookup presents.
  task automatic prune_pending();
    for (int i = pending_lookup.size() - 1; i >= 0; i--) begin
      if (requests[pending_lookup[i]].squashed && requests[pending_lookup[i]].squash_cycle < cycle) begin
        pending_lookup.delete(i);
      end
    end
  endtask

  // latency mode: tie a slice job to the request the schedule chose
  int chosen_id;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    case (test_name)
      "latency": begin
        latency_mode = 1; p_refuse = 30; p_squash = 2; p_stale_slice = 5; p_store = 30;
      end
      "latency_clean": begin
        latency_mode = 1; p_refuse = 0; p_squash = 0; p_stale_slice = 0;
      end
      "random": begin
        p_stale_slice = 3; p_stale_walk = 3; p_drop = 3; p_axi_error = 3; p_abandon = 30;
      end
      "dclear": begin
        // few pages, many stores and loads to the same D-clear pages
        num_active_pages = 3; p_store = 45; p_in_l2 = 70; p_squash = 1;
      end
      "fence": begin
        p_inv = 40; p_stale_slice = 2; p_stale_walk = 2; p_abandon = 30; num_active_pages = 3;
        p_fence_ack = 20; p_squash = 1; p_in_l2 = 30;
      end
      "abandon": begin
        num_active_pages = 2; p_squash = 4; p_squash_all = 20; p_abandon = 60;
        walk_min = 10; walk_max = 60; p_in_l2 = 20; p_drop = 5;
      end
      "squash_head": begin
        p_squash = 8; p_squash_all = 80; num_active_pages = 4; p_in_l2 = 30;
      end
      "reserve": begin
        reserve_mode = 1; p_squash = 0; p_in_l2 = 0; p_request = 80; num_cycles = 800;
        walk_min = 2; walk_max = 10;
      end
      "guest": begin
        guest_mode = 1; p_stale_slice = 2; p_stale_walk = 2; p_drop = 2; p_axi_error = 2;
        p_abandon = 20; p_inv = 10; num_active_pages = 6;
      end
      "stale": begin
        p_stale_slice = 25; p_stale_walk = 25; p_refuse = 30;
      end
      "hold": begin
        hold_mode = 1; p_request = 100; p_refuse = 0; p_squash = 0; p_fence_ack = 0;
        p_store = 20;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    // knobs that combine with any test
    if ($value$plusargs("AD=%d", p_ad)) ad_mode = p_ad > 0;
    void'($value$plusargs("SQUASH=%d", p_squash));
    void'($value$plusargs("SQUASH_ALL=%d", p_squash_all));
    void'($value$plusargs("CYCLES=%d", num_cycles));
    void'($value$plusargs("WALK_READY=%d", p_walk_ready));
    if ($test$plusargs("GUEST")) guest_mode = 1'b1;

    for (int i = 0; i < 256; i++) begin
      rob_id[i]   = -1;
      rob_last[i] = -1;
    end
    for (int p = 0; p < NumPages; p++) begin
      page_t pg;
      pg = random_page(p);
      // odd pages reuse the VPN of the page before them in the other address space
      if (p % 2 == 1) begin
        pg.base  = page_hist[p-1][0].base;
        pg.level = page_hist[p-1][0].level;
        if (pg.level == Level2M) pg.ppn[8:0] = '0;
      end
      page_hist[p].push_back(pg);
      page_start[p].push_back(0);
    end
    if (test_name == "abandon") begin
      for (int p = 0; p < 4; p += 2) begin
        page_hist[p][0].valid  = 1'b1;
        page_hist[p][0].perm.a = 1'b1;
        page_hist[p][0].in_l2  = 1'b0;
        page_hist[p][0].level  = Level4K;
      end
    end
    if (guest_mode) begin
      // one page faults at a VS-stage table read and one at its final GPA
      page_hist[0][0].g_valid    = 1'b0;
      page_hist[0][0].g_implicit = 1'b1;
      page_hist[2][0].g_valid    = 1'b0;
      page_hist[2][0].g_implicit = 1'b0;
    end
    if (hold_mode) begin
      for (int p = 0; p < NumPages; p++) begin
        page_hist[p][0].valid  = 1'b1;
        page_hist[p][0].perm.a = 1'b1;
        page_hist[p][0].perm.d = 1'b1;
        page_hist[p][0].in_l2  = (p != 0);
      end
    end
    if (test_name == "dclear") begin
      for (int p = 0; p < 6; p += 2) begin
        page_hist[p][0].valid  = 1'b1;
        page_hist[p][0].perm   = '{r: 1, w: 1, x: 0, u: 1, a: 1, d: 0};
        page_hist[p][0].in_l2  = (p != 0);
      end
    end

    ctrl = '0;
    ctrl.ad_hardware = ad_mode;
    csr  = '0;
    csr.satp_mode = SatpSv48;
    csr.satp_ppn  = ppn_t'(44'h123);
    csr.vsatp_mode = SatpSv48;
    csr.vsatp_ppn  = ppn_t'(44'h456);
    csr.hgatp_mode = HgatpSv48x4;
    csr.hgatp_vmid = vmid_t'(Vmid);
    csr.hgatp_ppn  = ppn_t'(44'h788);
    rst_n = 1'b0;
    miss_valid = 1'b0; miss_req = '0; miss_ctx = '0; miss_sum = 0; miss_mxr = 0; miss_gmxr = 0;
    inflight = '0; retire_ptr = '0; squash_valid = 0; squash_idx = '0;
    fence_ack_valid = 0; fence_ack_rob = '0; slc_req_ready = 0; slc_rsp_valid = 0;
    slc_rsp = '0; walk_req_ready = 0; walk_rsp_valid = 0; walk_rsp = '0; epoch = '0;
    inv_apply = 0; inv_scope = '0;
    retire_q = '0; tail_q = '0; epoch_q = '0; stage1 = -1; stage2 = -1;
    fence_ack_expect = -1; errors = 0; cycle = 0;
    conflicts_seen = 0; conflicts_expected = 0; conflicts_last = 0; conflict_repeats = 0;
    hold_watch = -1; hold_ready = -1; hold_checks = 0;
    last_inv_cycle = -1; commit_waiter = -1; delivered_valid = 1'b0;
    head_withheld = reserve_mode;
    if (reserve_mode) tail_q = 1;   // ROB index 0 is the head, issued last
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < num_cycles + 3000; cycle++) begin
      @(negedge clk);
      if (cycle == num_cycles) stop_requests = 1'b1;
      if (stop_requests && live_count() == 0 && stage1 < 0 && stage2 < 0 &&
          slice_jobs.size() == 0 && !fence_pending && fence_ack_expect < 0 &&
          walk_jobs.size() == 0 && !walk_req_valid && !(reserve_mode && head_withheld) &&
          !topup_wanted() && !scope_topup_wanted()) begin
        break;
      end
      drive_inputs();
      #1;
      if (latency_mode) begin
        // find the request the reference schedule presents, for the answer check
        chosen_id = -1;
        foreach (pending_lookup[i]) begin
          if ((requests[pending_lookup[i]].arrive % 2) == (cycle % 2)) begin
            if (!requests[pending_lookup[i]].squashed ||
                requests[pending_lookup[i]].squash_cycle >= cycle) begin
              chosen_id = pending_lookup[i];
            end
            break;
          end
        end
      end
      update_model();
      if (latency_mode && slc_req_valid && slc_req_ready) begin
        slice_jobs[slice_jobs.size() - 1].id = chosen_id;
      end
      if (latency_mode) begin
        // every live request with a due answer got it
        foreach (requests[i]) begin
          if (requests[i].expect_cycle == cycle && !requests[i].answered &&
              !requests[i].squashed) begin
            $error("cycle %0d: request %0d missed its L2-hit answer", cycle, i);
            errors++;
          end
        end
      end
      prune_pending();
      arrive_next();
      if (errors > 10) $fatal(1, "too many errors");
    end

    if (live_count() != 0 || (reserve_mode && head_withheld)) begin
      $error("watchdog: %0d requests never answered", live_count());
      foreach (requests[i]) begin
        if (!requests[i].squashed && !requests[i].answered) begin
          $display("  request %0d rob %0d page %0d accepted %0d", i, requests[i].req.rob,
                   requests[i].page, requests[i].accept);
        end
      end
      errors++;
    end
    if (fence_acks == 0 && p_fence_ack > 0) begin
      $error("no fence acknowledgment went through");
      errors++;
    end
    if (answers < 20) begin
      $error("only %0d answers checked", answers);
      errors++;
    end

    $display("%s: %0d requests, %0d answers, %0d squashed, %0d fence acks, %0d cycles",
             test_name, requests.size(), answers, squashed_count, fence_acks, cycle);
    $display("merges %0d, walk repeats %0d, slice repeats %0d, scope repeats %0d, poisoned drops %0d",
             cov_merge, cov_walk_repeat, cov_slice_repeat, cov_scope_repeat, cov_poison_drop);
    $display("spare inserts %0d, hold cycles %0d, waiting answers %0d, multi-target results %0d",
             cov_spare, cov_hold, cov_pending_answer, cov_walk_multi);
    $display("late merges %0d, head squashes with a lookup or walk in flight %0d",
             cov_late_merge, cov_squash_all_inflight);
    if (test_name == "abandon" && cov_late_merge == 0) begin
      $error("no merge into an abandoned walk was exercised");
      errors++;
    end
    if (latency_mode) begin
      $display("bank conflicts %0d counted, %0d expected, %0d lookups repeated after a fence, %0d cycles lost to a squashed pick",
               conflicts_seen, conflicts_expected, conflict_repeats, cov_retry_squashed);
    end
    if (hold_mode) begin
      $display("walk answers held behind L2 hits for %0d cycles", hold_checks);
      if (hold_checks < 10) begin
        $error("the refill lane never kept a walk answer waiting");
        errors++;
      end
    end
    $display("guest-page faults %0d, on table reads %0d, guest slice hits sent to walk %0d (%0d directed offers)",
             cov_guest_fault, cov_guest_implicit, cov_guest_slice_walk, topup_offers);
    if (guest_mode && (cov_guest_fault == 0 || cov_guest_implicit == 0 ||
                       cov_guest_slice_walk == 0)) begin
      $error("guest-page faults or G-stage slice refusals were not exercised");
      errors++;
    end
    if (ad_mode) begin
      $display("update outcomes %0d (table %0d, VS leaf %0d, G leaf %0d), PTE updates %0d",
               cov_ad_update, cov_ad_kind[AdTable], cov_ad_kind[AdVsLeaf], cov_ad_kind[AdGLeaf],
               cov_ad_memory_update);
      $display("parked %0d (%0d more left unjudged), refused %0d (guest-page %0d), parked answered after a commit %0d, parked squashed %0d",
               cov_ad_parked, cov_ad_unsure, cov_ad_refused, cov_ad_refused_guest,
               cov_ad_commit_answered, cov_ad_parked_squashed);
      $display("commit walks %0d: translation %0d, fault %0d, update %0d, dropped %0d, abandoned %0d",
               cov_ad_commit_req, cov_ad_commit_translation, cov_ad_commit_fault,
               cov_ad_commit_update, cov_ad_commit_dropped, cov_ad_commit_abandoned);
      if (cov_ad_update == 0 || cov_ad_parked == 0 || cov_ad_refused == 0 ||
          cov_ad_commit_answered == 0 || cov_ad_commit_translation == 0 ||
          cov_ad_commit_update == 0 || cov_ad_parked_squashed == 0) begin
        $error("update outcomes, parking, refusal or commit walks were not exercised");
        errors++;
      end
      if (guest_mode && (cov_ad_kind[AdTable] == 0 || cov_ad_kind[AdGLeaf] == 0 ||
                         cov_ad_refused_guest == 0)) begin
        $error("G-stage update outcomes were not exercised");
        errors++;
      end
    end
    if (test_name == "squash_head" && cov_squash_all_inflight == 0) begin
      $error("no squash of the head with a miss in flight was exercised");
      errors++;
    end
    if (reserve_mode && reserve_used != 1) begin
      $error("the head request never needed the reserve");
      errors++;
    end
    if (!latency_mode && !hold_mode && (cov_merge == 0 || cov_pending_answer == 0)) begin
      $error("no merge or no waiting answer was exercised");
      errors++;
    end
    if ((p_drop > 0 || p_abandon > 0 || p_stale_walk > 0) && cov_walk_repeat == 0) begin
      $error("no repeated lookup after a walk result was exercised");
      errors++;
    end
    if (p_stale_slice > 0 && cov_slice_repeat == 0) begin
      $error("no repeated lookup after a stale slice answer was exercised");
      errors++;
    end
    if (p_inv > 0 && (cov_scope_repeat == 0 || cov_poison_drop == 0)) begin
      $error("no scope repeat or poisoned drop was exercised");
      errors++;
    end
    if (latency_mode) begin
      $display("L2-hit latency histogram:");
      foreach (latency_hist[l]) $display("  %0d cycles: %0d", l, latency_hist[l]);
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
