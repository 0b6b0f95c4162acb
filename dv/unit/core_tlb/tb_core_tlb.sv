// Core-level testbench of gdt_core_tlb with slice, walk and shootdown models
module tb_core_tlb;
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;

  localparam gdt_cfg_t    Cfg          = ReleaseCfg;
  localparam int unsigned CoreId       = 2;
  localparam int unsigned NumPages     = 96;
  localparam int unsigned SliceLatency = 5;
  localparam logic [3:0]  Asid         = 4'd7;
  localparam logic [13:0] Vmid         = 14'h1b3;
  localparam logic [3:0]  ModeBad      = 4'd10;

  // ---------------------------------------------------------------------------
  // Knobs, set from +TEST
  // ---------------------------------------------------------------------------
  string test_name;
  int    num_cycles     = 5000;
  int    p_request      = 60;
  int    p_refuse       = 20;
  int    p_squash       = 2;
  int    p_squash_all   = 25;
  int    p_retire       = 80;
  int    p_drop         = 2;
  int    p_axi_error    = 2;
  int    p_walk_ready   = 70;
  int    p_prm_ready    = 70;
  int    p_wc_ready     = 70;
  int    p_abandon      = 30;
  int    p_fence        = 0;    // per mille, per idle cycle
  int    p_in_l2        = 50;
  int    p_store        = 25;
  int    p_special      = 4;    // M-mode and non-canonical requests
  int    walk_min       = 6;
  int    walk_max       = 40;
  int    p_remote       = 0;    // per mille
  int    num_active_pages = 10;
  int    p_guest        = 0;    // share of guest pages, looked up with V = 1
  int    p_modes        = 0;    // per mille, per cycle: new satp, vsatp and hgatp modes
  int    topup_cycles   = 4000; // directed requests after the random phase, at most
  bit    fence_virt     = 0;    // a fence of a guest page is issued with V = 1
  bit    fence_wanted;
  int    squash_at      = -1;   // directed: squash a lookup this many cycles after T
  bit    squash_turns   = 0;    // directed: squash the head as a fence or an A/D turn starts
  bit    superpages     = 0;    // every page is a 2 MiB page

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic         clk;
  logic         rst_n;
  ctrl_t        ctrl;
  logic         req_valid;
  logic         req_ready;
  core_req_t    req;
  logic         hit_valid;
  core_rsp_t    hit;
  logic         refill_valid;
  core_rsp_t    refill;
  rob_idx_t     retire_ptr;
  logic         squash_valid;
  rob_idx_t     squash_idx;
  csr_t         csr;
  logic         slc_req_valid;
  logic         slc_req_ready;
  slice_req_t   slc_req;
  logic         slc_rsp_valid;
  slice_rsp_t   slc_rsp;
  logic         prm_valid;
  logic         prm_ready;
  promo_t       prm;
  logic         wc_valid;
  logic         wc_ready;
  wc_fill_t     wc_fill;
  logic         walk_req_valid;
  logic         walk_req_ready;
  walk_req_t    walk_req;
  logic         walk_rsp_valid;
  walk_rsp_t    walk_rsp;
  logic [MaxMissEntries-1:0] miss_live;
  logic [MaxMissEntries-1:0] miss_nonspec;
  logic         fence_valid;
  logic         fence_ready;
  fence_req_t   fence;
  logic         fence_done;
  logic         inv_valid;
  inv_flit_t    inv_flit;
  logic         ack_valid;
  logic         ack_ready;
  inv_flit_t    ack_flit;
  core_events_t events;

  gdt_core_tlb #(
    .Cfg    (Cfg),
    .CoreId (CoreId),
    .req_t  (core_req_t),
    .rsp_t  (core_rsp_t)
  ) dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .ctrl_i           (ctrl),
    .req_valid_i      (req_valid),
    .req_ready_o      (req_ready),
    .req_i            (req),
    .hit_valid_o      (hit_valid),
    .hit_o            (hit),
    .refill_valid_o   (refill_valid),
    .refill_o         (refill),
    .retire_ptr_i     (retire_ptr),
    .squash_valid_i   (squash_valid),
    .squash_idx_i     (squash_idx),
    .csr_i            (csr),
    .slc_req_valid_o  (slc_req_valid),
    .slc_req_ready_i  (slc_req_ready),
    .slc_req_o        (slc_req),
    .slc_rsp_valid_i  (slc_rsp_valid),
    .slc_rsp_i        (slc_rsp),
    .prm_valid_o      (prm_valid),
    .prm_ready_i      (prm_ready),
    .prm_o            (prm),
    .wc_fill_valid_o  (wc_valid),
    .wc_fill_ready_i  (wc_ready),
    .wc_fill_o        (wc_fill),
    .walk_req_valid_o (walk_req_valid),
    .walk_req_ready_i (walk_req_ready),
    .walk_req_o       (walk_req),
    .walk_rsp_valid_i (walk_rsp_valid),
    .walk_rsp_i       (walk_rsp),
    .miss_live_o      (miss_live),
    .miss_nonspec_o   (miss_nonspec),
    .fence_valid_o    (fence_valid),
    .fence_ready_i    (fence_ready),
    .fence_o          (fence),
    .fence_done_i     (fence_done),
    .inv_valid_i      (inv_valid),
    .inv_flit_i       (inv_flit),
    .ack_valid_o      (ack_valid),
    .ack_ready_i      (ack_ready),
    .ack_flit_o       (ack_flit),
    .events_o         (events)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference page table. A page changes when its scope reaches the leaves,
  // and the core applies a scope in the cycle after it arrives, so an answer
  // in cycle c is judged against the page as it was in c - 2.
  // ---------------------------------------------------------------------------
  typedef struct {
    bit     valid;
    vpn_t   base;
    level_e level;
    ppn_t   ppn;
    perm_t  perm;
    bit     guest;
    gperm_t gperm;
    ppn_t   gppn;     // GPA of a guest page
  } page_t;

  page_t pages [NumPages];
  page_t page_hist  [NumPages][$];
  int    page_start [NumPages][$];

  // a page as it was at the end of a cycle
  function automatic page_t page_at(int p, int at);
    page_t result;
    result = page_hist[p][0];
    for (int i = 0; i < page_hist[p].size(); i++) begin
      if (page_start[p][i] <= at) result = page_hist[p][i];
    end
    return result;
  endfunction

  function automatic void record_page(int p, int at);
    page_hist[p].push_back(pages[p]);
    page_start[p].push_back(at);
  endfunction

  function automatic vpn_t tb_level_mask(level_e level);
    return (level == Level2M) ? {{(VpnWidth-9){1'b1}}, 9'b0} : {VpnWidth{1'b1}};
  endfunction

  function automatic int find_page(vpn_t vpn);
    for (int p = 0; p < NumPages; p++) begin
      if (((pages[p].base ^ vpn) & tb_level_mask(pages[p].level)) == '0) return p;
    end
    return -1;
  endfunction

  function automatic tlb_entry_t page_entry(int p);
    tlb_entry_t entry;
    entry       = '0;
    entry.vpn   = pages[p].base;
    entry.level    = pages[p].level;
    entry.vs_level = pages[p].level;
    entry.asid  = asid_t'(Asid);
    entry.core  = core_id_t'(CoreId);
    entry.ppn   = pages[p].ppn;
    entry.perm  = pages[p].perm;
    if (pages[p].guest) begin
      entry.virt  = 1'b1;
      entry.vmid  = vmid_t'(Vmid);
      entry.gperm = pages[p].gperm;
    end
    return entry;
  endfunction

  function automatic pa_t page_gpa(page_t pg, vpn_t vpn);
    ppn_t gppn;
    gppn = pg.gppn | (ppn_t'(vpn) & ~ppn_t'(tb_level_mask(pg.level)));
    return {gppn, 12'h000};
  endfunction

  function automatic void random_mapping(int p);
    int kind;
    kind                = $urandom_range(0, 5);
    pages[p].valid      = $urandom_range(0, 11) != 0;
    pages[p].ppn        = ppn_t'({$urandom(), $urandom()});
    if (pages[p].level == Level2M) pages[p].ppn[8:0] = '0;
    pages[p].perm       = '0;
    pages[p].perm.r     = (kind != 0);
    pages[p].perm.x     = (kind == 0) || (kind == 3) || (kind == 5);
    pages[p].perm.w     = (kind >= 2);
    pages[p].perm.u     = $urandom_range(0, 1);
    pages[p].perm.a     = $urandom_range(0, 9) != 0;
    pages[p].perm.d     = $urandom_range(0, 1);
    pages[p].gperm      = '{r: $urandom_range(0, 3) != 0, w: $urandom_range(0, 2) != 0,
                            x: $urandom_range(0, 1)};
    pages[p].gppn       = ppn_t'({$urandom(), $urandom()}) & ppn_t'(38'h3f_ffff_ffff);
    if (pages[p].level == Level2M) pages[p].gppn[8:0] = '0;
  endfunction

  function automatic bit ref_is_write(access_e access);
    return access == AccStore || access == AccAmo || access == AccHsv;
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
    core_req_t req;
    csr_t      csr;
    bit        sum;
    bit        mxr;
    bit        fence;
    int        accept;
    bit        squashed;
    bit        answered;
    bit        on_hit_lane;
  } request_t;

  request_t requests [$];
  int       rob_id [256];
  rob_idx_t retire_q;
  rob_idx_t tail_q;
  int       cycle;
  int       errors;
  int       answers_hit;
  int       answers_refill;
  int       fences_done;
  int       l2_hist [int];
  int       access_error_cycle [int];   // by 4 KiB VPN
  bit       fence_phase;                // a fence is in flight, no other request issues

  // Walk-cache fills. Each successful walk result carries fills numbered by
  // the result (ppn holds the number and the fill's index), so an accepted
  // fill names the walk it came from.
  typedef struct {
    int        cycle;
    int        page;
    wc_fills_t fills;
  } fill_walk_t;

  fill_walk_t fill_walks [int];
  bit         fill_done [int];
  int         fill_serial;
  int         fill_last_serial;
  int         fill_last_index;
  int         fills_accepted;
  int         fill_results;
  int         page_retired [NumPages];
  int         fence_cycles [$];
  scope_t     fence_scopes [$];
  bit         wc_stalled;
  wc_fill_t   wc_stalled_fill;
  wc_fills_t  walk_fills;
  epoch_t     walk_epoch;
  epoch_t     walk_epoch_prev;   // the core's epoch, one cycle behind the flits it took
  bit         scope_prev;        // the core applies a scope in this cycle
  bit       stop_requests;
  int       cov_guest_hit_fault;    // VS-stage refusal of a guest entry at T+2
  int       cov_guest_walk_fault;   // G-stage refusal answered after a walk
  int       cov_guest_translated;
  int       cov_gpa_range;
  int       cov_bad_mode;
  int       cov_sv39;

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

  function automatic void sample_answer(int id, core_rsp_t rsp, bit hit_lane);
    request_t r;
    r = requests[id];
    case (ref_decode(r))
      RefGuest: cov_gpa_range++;
      RefFault: begin
        if (r.req.virt ? !(r.csr.vsatp_mode inside {SatpBare, SatpSv39, SatpSv48}) ||
                         !(r.csr.hgatp_mode inside {SatpBare, HgatpSv48x4}) :
                         !(r.csr.satp_mode inside {SatpBare, SatpSv39, SatpSv48})) begin
          cov_bad_mode++;
        end
      end
      RefLookup: begin
        if (!r.req.virt && r.csr.satp_mode == SatpSv39 && rsp.cause == CauseNone) cov_sv39++;
        if (r.req.virt && hit_lane && rsp.cause == ref_page_fault(r.req.access)) begin
          cov_guest_hit_fault++;
        end
        if (r.req.virt && !hit_lane && rsp.cause == ref_guest_fault(r.req.access)) begin
          cov_guest_walk_fault++;
        end
        if (r.req.virt && rsp.cause == CauseNone) cov_guest_translated++;
      end
      default: ;
    endcase
  endfunction

  // What the privileged specification makes of a request under the modes
  // it was accepted with, before any table is read
  typedef enum {RefLookup, RefBare, RefFault, RefGuest} ref_kind_e;

  function automatic bit ref_canonical(logic [XLEN-1:0] va, logic [3:0] mode);
    if (mode == SatpSv39) return va[63:38] == '0 || va[63:38] == '1;
    return va[63:47] == '0 || va[63:47] == '1;
  endfunction

  function automatic ref_kind_e ref_decode(request_t r);
    csr_t c;
    c = r.csr;
    if (r.req.virt) begin
      if (!(c.vsatp_mode inside {SatpBare, SatpSv39, SatpSv48}) ||
          !(c.hgatp_mode inside {SatpBare, HgatpSv48x4})) return RefFault;
      if (c.vsatp_mode == SatpBare && c.hgatp_mode == SatpBare) return RefBare;
      if (c.vsatp_mode == SatpBare) return (r.req.va[63:50] != '0) ? RefGuest : RefLookup;
      return ref_canonical(r.req.va, c.vsatp_mode) ? RefLookup : RefFault;
    end
    if (r.req.priv == PrivM || c.satp_mode == SatpBare) return RefBare;
    if (!(c.satp_mode inside {SatpSv39, SatpSv48})) return RefFault;
    return ref_canonical(r.req.va, c.satp_mode) ? RefLookup : RefFault;
  endfunction

  // expected answer of a translated request
  task automatic check_answer(int id, core_rsp_t rsp, string lane);
    request_t r;
    int       p;
    cause_e   exp_cause;
    pa_t      exp_pa;
    logic [XLEN-1:0] exp_gpa;
    logic [XLEN-1:0] va;
    r         = requests[id];
    va        = r.req.va;
    exp_cause = CauseNone;
    exp_pa    = '0;
    exp_gpa   = '0;
    case (ref_decode(r))
      RefBare: begin
        if (va[XLEN-1:PaWidth] != '0) exp_cause = ref_access_fault(r.req.access);
        else                          exp_pa    = va[PaWidth-1:0];
      end
      RefFault: exp_cause = ref_page_fault(r.req.access);
      RefGuest: begin
        exp_cause = ref_guest_fault(r.req.access);
        exp_gpa   = va;
      end
      default: begin
        bit    ok;
        bit    gmxr;
        page_t pg;
        p    = find_page(va[49:12]);
        gmxr = r.csr.mstatus_mxr;
        if (p >= 0) pg = page_at(p, cycle - 2);
        ok = (p >= 0) && pg.valid && (ctrl.ad_hardware ||
             (pg.perm.a && (!ref_is_write(r.req.access) || pg.perm.d)));
        if (ok && r.req.priv == PrivU && !pg.perm.u) ok = 0;
        if (ok && r.req.priv == PrivS && pg.perm.u && (r.req.access == AccFetch || !r.sum)) ok = 0;
        if (ok) begin
          if (r.req.access == AccFetch || r.req.access == AccHlvx) ok = pg.perm.x;
          else if (ref_is_write(r.req.access)) ok = pg.perm.w && pg.perm.r;
          else                                 ok = pg.perm.r || (r.mxr && pg.perm.x);
        end
        if (ok && ctrl.ad_hardware && !pg.guest &&
            (!pg.perm.a || (ref_is_write(r.req.access) && !pg.perm.d))) begin
          // With hardware A/D the access waits for its turn, which the
          // driver always squashes, so it gets no answer at all.
          $error("cycle %0d: %s answer to request %0d (rob %0d), which waits for an A/D update",
                 cycle, lane, id, r.req.rob);
          errors++;
          return;
        end
        if (!ok) begin
          exp_cause = ref_page_fault(r.req.access);
        end else if (pg.guest &&
                     !((r.req.access == AccFetch || r.req.access == AccHlvx) ? pg.gperm.x :
                       ref_is_write(r.req.access) ? pg.gperm.w :
                       (pg.gperm.r || (gmxr && pg.gperm.x)))) begin
          exp_cause = ref_guest_fault(r.req.access);
          exp_gpa   = XLEN'(page_gpa(pg, va[49:12])) | XLEN'(va[11:0]);
        end else if (pg.level == Level2M) begin
          exp_pa = {pg.ppn[PpnWidth-1:9], va[20:0]};
        end else begin
          exp_pa = {pg.ppn, va[11:0]};
        end
      end
    endcase
    if (lane == "refill" && rsp.cause == ref_access_fault(r.req.access) &&
        access_error_cycle.exists(int'(va[47:12])) &&
        access_error_cycle[int'(va[47:12])] >= r.accept) begin
      return;
    end
    if (rsp.cause != exp_cause || (exp_cause == CauseNone && rsp.pa != exp_pa) ||
        rsp.gpa != exp_gpa || rsp.implicit) begin
      $error("cycle %0d: %s answer to request %0d (rob %0d %s priv %0d virt %0d va %h): cause %0d pa %h gpa %h, expected %0d %h %h",
             cycle, lane, id, r.req.rob, r.req.access.name(), r.req.priv, r.req.virt, va,
             rsp.cause, rsp.pa, rsp.gpa, exp_cause, exp_pa, exp_gpa);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Slice model: an L2 of promoted and preloaded translations
  // ---------------------------------------------------------------------------
  typedef struct {
    int         due;
    miss_id_t   miss;
    core_id_t   core;
    vpn_t       vpn;
    slice_id_t  slice;
    bit         hit;
    tlb_entry_t entry;
    epoch_t     epoch;
  } slice_job_t;

  slice_job_t slice_jobs [$];
  bit         in_l2 [NumPages];
  epoch_t     epoch_q;
  int         l2_answer_due;

  // ---------------------------------------------------------------------------
  // Source slices. Every slice hit and every walk result this core takes can
  // become a shadow entry, whose source slice is the slice that the missing
  // page selects. A shadow hit must come from a source of the request's own
  // slice, and a slice record goes to its source slice: a touch at the set
  // and way of an L2 hit, a fill for a walk. Some request of that slice and
  // translation must have retired by then.
  // ---------------------------------------------------------------------------
  typedef struct {
    tlb_entry_t entry;
    vpn_t       vpn;
    slice_id_t  slice;
    bit         walk;
    set_idx_t   set;
    way_t       way;
  } source_t;

  source_t sources [$];
  bit      retired_slices [NumPages][4];
  int      records_checked;
  int      shadow_hits_checked;
  int      shadow_hits_other_page;

  function automatic bit source_covers(source_t src, vpn_t vpn);
    return ((src.entry.vpn ^ vpn) & tb_level_mask(src.entry.level)) == '0;
  endfunction

  task automatic check_shadow_hit(int id);
    vpn_t      vpn;
    slice_id_t slice;
    bit        found;
    bit        same_page;
    vpn   = requests[id].req.va[PageOffWidth+:VpnWidth];
    slice = slice_hash(vpn, Cfg.NumSlices);
    found = 1'b0;
    same_page = 1'b0;
    foreach (sources[k]) begin
      if (sources[k].slice == slice && source_covers(sources[k], vpn)) begin
        found = 1'b1;
        same_page |= sources[k].vpn == vpn;
      end
    end
    shadow_hits_checked++;
    shadow_hits_other_page += found && !same_page;
    if (!found) begin
      $error("cycle %0d: shadow hit for request %0d (va %h, slice %0d), which no lookup of its slice brought",
             cycle, id, requests[id].req.va, slice);
      errors++;
    end
  endtask

  task automatic check_record();
    bit found;
    int p;
    found = 1'b0;
    foreach (sources[k]) begin
      if (sources[k].entry == prm.entry && sources[k].slice == prm.slice &&
          sources[k].walk == (prm.kind == PromoFill) &&
          (sources[k].walk || (sources[k].set == prm.set && sources[k].way == prm.way))) begin
        found = 1'b1;
      end
    end
    records_checked++;
    if (!found) begin
      $error("cycle %0d: %s record of %h to slice %0d (set %0d way %0d) from no source of that slice",
             cycle, prm.kind.name(), prm.entry.vpn, prm.slice, prm.set, prm.way);
      errors++;
    end
    p = find_page(prm.entry.vpn);
    if (p >= 0 && !retired_slices[p][prm.slice]) begin
      $error("cycle %0d: record of %h to slice %0d before any request of that slice retired",
             cycle, prm.entry.vpn, prm.slice);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Walk model
  // ---------------------------------------------------------------------------
  typedef struct {
    miss_id_t   miss;
    vpn_t       vpn;
    bit         needs_d;
    int         due;
    bit         abandoned;
    tlb_entry_t entry;
    pa_t        gpa;
    bit         fault;
    bit         update;
    epoch_t     epoch;
  } walk_job_t;

  walk_job_t walk_jobs [$];
  int        walk_cycle [string];   // last cycle a walk of a 4 KiB page and needs-D was outstanding

  function automatic string walk_key(core_req_t r);
    return $sformatf("%h_%0d", r.va[49:12], ref_is_write(r.access));
  endfunction

  // ---------------------------------------------------------------------------
  // Shootdown model
  // ---------------------------------------------------------------------------
  int       fence_state;      // 0 idle, 1 accepted, 2 flit sent, 3 acknowledged
  int       fence_timer;
  scope_t   fence_scope;
  rob_idx_t fence_rob;
  int       fence_page;
  int       fence_issue_cycle;
  int       fence_id;
  bit       fence_remote;
  int       remote_fences;

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  bit        offer;
  core_req_t offer_req;
  bit        retire_now;

  function automatic wc_fills_t make_fills(vpn_t vpn, bit guest);
    wc_fills_t fills;
    fills = '0;
    fill_serial++;
    for (int k = 0; k < WalkFills; k++) begin
      wc_entry_t fill;
      fill       = '0;
      fill.kind  = guest ? wc_kind_e'($urandom_range(0, 2)) : WcVs;
      fill.level = (fill.kind == WcGpa) ? 2'd0 : 2'(k + 1);
      fill.page  = vpn & ~vpn_t'((64'd1 << (9 * int'(fill.level))) - 1);
      fill.virt  = guest || (fill.kind != WcVs);
      fill.asid  = asid_t'(Asid);
      fill.vmid  = fill.virt ? vmid_t'(Vmid) : '0;
      fill.g     = $urandom_range(0, 3) == 0;
      fill.core  = core_id_t'(CoreId);
      fill.ppn   = ppn_t'({fill_serial, 2'(k)});
      fills.valid[k] = $urandom_range(0, 3) != 0;
      fills.entry[k] = fill;
    end
    return fills;
  endfunction

  // A fence drops a fill of the context it names, and for an address scope
  // only a fill whose table lies over the address. G-stage and GPA fills
  // belong to the VMID alone.
  function automatic bit ref_fill_in_scope(scope_t scope, wc_entry_t fill);
    bit   stage_vs;
    bit   under;
    bit   ctx_ok;
    vpn_t low;
    stage_vs = fill.kind == WcVs;
    low      = vpn_t'((64'd1 << (9 * int'(fill.level))) - 1);
    under    = (scope.vpn & ~low) == (fill.page & ~low);
    ctx_ok   = (fill.virt == scope.virt) && (!scope.virt || fill.vmid == scope.vmid);
    case (scope.kind)
      ScopeAll:      return !scope.virt || fill.virt || !stage_vs;
      ScopeVmid:     return (fill.virt || !stage_vs) && fill.vmid == scope.vmid;
      ScopeGpa:      return (fill.virt || !stage_vs) && fill.vmid == scope.vmid &&
                            (stage_vs || under);
      ScopeAsid:     return stage_vs && ctx_ok && !fill.g && fill.asid == scope.asid;
      ScopeAddr:     return stage_vs && ctx_ok && under;
      ScopeAddrAsid: return stage_vs && ctx_ok && under && !fill.g && fill.asid == scope.asid;
      ScopeVmidAddr: return stage_vs && fill.virt && fill.vmid == scope.vmid && under;
      default:       return 1'b1;
    endcase
  endfunction

  // An accepted fill comes from a walk result this core took, after a
  // request of its page retired, in index order and without interleaving
  // with another walk's fills. A fill that still carries the current epoch
  // was not covered by any fence since its walk.
  task automatic check_fill();
    int serial;
    int index;
    if (wc_stalled && (!wc_valid || wc_fill !== wc_stalled_fill)) begin
      $error("cycle %0d: walk-cache fill changed under backpressure", cycle);
      errors++;
    end
    wc_stalled      = wc_valid && !wc_ready;
    wc_stalled_fill = wc_fill;
    if (!(wc_valid && wc_ready)) return;
    fills_accepted++;
    serial = int'(wc_fill.entry.ppn >> 2);
    index  = int'(wc_fill.entry.ppn[1:0]);
    if (!fill_walks.exists(serial)) begin
      $error("cycle %0d: fill of walk %0d, which no usable result brought", cycle, serial);
      errors++;
      return;
    end
    if (!fill_walks[serial].fills.valid[index] ||
        wc_fill.entry !== fill_walks[serial].fills.entry[index]) begin
      $error("cycle %0d: fill %0d of walk %0d differs from the walk result", cycle, index,
             serial);
      errors++;
    end
    if (page_retired[fill_walks[serial].page] < fill_walks[serial].cycle) begin
      $error("cycle %0d: fill of walk %0d before any request of its page retired", cycle,
             serial);
      errors++;
    end
    if (serial == fill_last_serial) begin
      if (index <= fill_last_index) begin
        $error("cycle %0d: fills of walk %0d out of order", cycle, serial);
        errors++;
      end
    end else begin
      if (fill_done.exists(serial)) begin
        $error("cycle %0d: fills of walk %0d interleaved with another walk", cycle, serial);
        errors++;
      end
      if (fill_last_serial >= 0) fill_done[fill_last_serial] = 1'b1;
    end
    fill_last_serial = serial;
    fill_last_index  = index;
    if (wc_fill.epoch == epoch_q) begin
      foreach (fence_cycles[i]) begin
        if (fence_cycles[i] >= fill_walks[serial].cycle &&
            ref_fill_in_scope(fence_scopes[i], wc_fill.entry)) begin
          $error("cycle %0d: fill of walk %0d survived the fence of cycle %0d", cycle, serial,
                 fence_cycles[i]);
          errors++;
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed squashes. A lookup is squashed a fixed number of cycles after its
  // acceptance, or the head is squashed in the cycle its fence or A/D turn
  // would start, and the first squashed index is presented again in the next
  // cycle. The DUT is probed only to time the squash and to count what was
  // reached, never for an expected value.
  // ---------------------------------------------------------------------------
  typedef struct {
    int   accept;
    vpn_t vpn;
    bit   write;
  } probe_t;

  int       target_id = -1;
  probe_t   probes [$];
  int       reuse_due = -1;
  rob_idx_t reuse_rob;
  int       reuse_accepted;
  int       refused_squashed;
  int       targets_squashed;
  int       targets_hit;
  int       targets_l2;
  int       fence_turns;
  int       ad_turns;
  int       head_squash_cycle = -100;

  task automatic directed_squash();
    bit fire;
    fire = 1'b0;
    if (squash_turns) begin
      bit turn;
      turn = dut.u_miss.u_walk_req.load_o && dut.u_miss.u_walk_req.load_commit_o;
      if (turn) ad_turns++;
      if (fence_phase && fence_state == 0 && dut.u_fence.reach[dut.u_fence.head_q] &&
          !dut.u_fence.started_q[dut.u_fence.head_q] && $urandom_range(0, 1) == 0) begin
        turn = 1'b1;
        fence_turns++;
      end
      // a random squash of the same cycle is widened to the head
      if (turn) begin
        squash_valid = 1'b1;
        squash_idx   = retire_ptr - 1'b1;
        fire         = 1'b1;
      end
    end
    if (squash_valid && !fire) return;
    if (squash_at == 0 && !stop_requests && req_valid && !is_fence(req.access) && cycle != reuse_due &&
        $urandom_range(0, 3) == 0) begin
      squash_valid = 1'b1;
      squash_idx   = req.rob - 1'b1;
      targets_squashed++;
      fire = 1'b1;
    end
    if (squash_at > 0 && target_id >= 0 && cycle == requests[target_id].accept + squash_at) begin
      squash_valid = 1'b1;
      squash_idx   = ($urandom_range(0, 2) == 0) ? retire_ptr - 1'b1 :
                                                   requests[target_id].req.rob - 1'b1;
      targets_squashed++;
      probes.push_back('{accept: requests[target_id].accept,
                         vpn: requests[target_id].req.va[PageOffWidth+:VpnWidth],
                         write: ref_is_write(requests[target_id].req.access)});
      target_id    = -1;
      fire         = 1'b1;
    end
    if (fire) begin
      if (squash_at != 0) req_valid = 1'b0;
      reuse_due = cycle + 1;
      reuse_rob = squash_idx + 1'b1;
      #1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed top-up. The random phase may miss a case that the reach checks
  // ask for, depending on the random stream of the simulator. When it does,
  // requests aimed at the missing cases follow until each is reached.
  // ---------------------------------------------------------------------------
  typedef enum int {
    ReachGpaRange,
    ReachBadMode,
    ReachSv39,
    ReachGuestTranslated,
    ReachGuestHitFault,
    ReachGuestWalkFault,
    ReachCount
  } reach_e;

  bit topup;
  int topup_next;
  int topup_requests;
  bit hit_fault_user;

  function automatic bit reach_missing(reach_e item);
    case (item)
      ReachGpaRange:        return p_modes > 0 && cov_gpa_range == 0;
      ReachBadMode:         return p_modes > 0 && cov_bad_mode == 0;
      ReachSv39:            return p_modes > 0 && cov_sv39 == 0;
      ReachGuestTranslated: return p_guest > 0 && cov_guest_translated == 0;
      ReachGuestHitFault:   return p_guest > 0 && cov_guest_hit_fault == 0;
      default:              return p_guest > 0 && cov_guest_walk_fault == 0;
    endcase
  endfunction

  function automatic bit any_reach_missing();
    for (int k = 0; k < int'(ReachCount); k++) begin
      if (reach_missing(reach_e'(k))) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit vs_allows(page_t pg, access_e access, priv_e priv, bit sum, bit mxr);
    if (!pg.valid || !pg.perm.a) return 1'b0;
    if (priv == PrivU && !pg.perm.u) return 1'b0;
    if (priv == PrivS && pg.perm.u && (access == AccFetch || !sum)) return 1'b0;
    if (access == AccFetch) return pg.perm.x;
    if (ref_is_write(access)) return pg.perm.w && pg.perm.r && pg.perm.d;
    return pg.perm.r || (mxr && pg.perm.x);
  endfunction

  function automatic bit g_allows(page_t pg, access_e access, bit gmxr);
    if (access == AccFetch) return pg.gperm.x;
    if (ref_is_write(access)) return pg.gperm.w;
    return pg.gperm.r || (gmxr && pg.gperm.x);
  endfunction

  // a page of the wanted kind and an access and privilege that VS allows,
  // and that the G-stage allows or refuses as asked
  function automatic bit find_guest_case(bit g_ok, output int page, output access_e access,
                                         output priv_e priv);
    access_e accesses [3] = '{AccLoad, AccFetch, AccStore};
    for (int p = 0; p < NumPages; p++) begin
      if (!pages[p].guest) continue;
      foreach (accesses[a]) begin
        priv_e try_priv;
        try_priv = pages[p].perm.u ? PrivU : PrivS;
        if (vs_allows(pages[p], accesses[a], try_priv, csr.vsstatus_sum,
                      csr.mstatus_mxr || csr.vsstatus_mxr) &&
            (g_allows(pages[p], accesses[a], csr.mstatus_mxr) == g_ok)) begin
          page   = p;
          access = accesses[a];
          priv   = try_priv;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic void aim_at(output core_req_t aimed, input int p, input access_e access,
                                 input priv_e priv, input bit virt);
    aimed               = '0;
    aimed.access        = access;
    aimed.priv          = priv;
    aimed.virt          = virt;
    aimed.va[47:12]     = pages[p].base;
    if (pages[p].level == Level2M) aimed.va[20:12] = 9'($urandom());
    aimed.va[11:0]      = 12'($urandom());
    aimed.va[63:48]     = {16{aimed.va[47]}};
    aimed.spec          = $urandom_range(0, 1);
  endfunction

  // One request at the next missing case, round robin. Returns 0 when no
  // page serves that case.
  function automatic bit directed_request(output core_req_t aimed);
    reach_e  item;
    int      p;
    access_e access;
    priv_e   priv;
    aimed = '0;
    item  = ReachCount;
    for (int k = 0; k < int'(ReachCount); k++) begin
      reach_e candidate;
      candidate = reach_e'((topup_next + k) % int'(ReachCount));
      if (reach_missing(candidate)) begin
        item = candidate;
        break;
      end
    end
    if (item == ReachCount) return 1'b0;
    topup_next = (int'(item) + 1) % int'(ReachCount);
    case (item)
      // G-stage only, with a guest VA beyond the GPA range
      ReachGpaRange: begin
        csr.vsatp_mode = SatpBare;
        csr.hgatp_mode = HgatpSv48x4;
        aim_at(aimed, $urandom_range(0, NumPages - 1), AccLoad, PrivS, 1'b1);
        aimed.va[63:50] = 14'($urandom_range(1, 16383));
        return 1'b1;
      end
      ReachBadMode: begin
        csr.satp_mode = ModeBad;
        aim_at(aimed, $urandom_range(0, NumPages - 1), AccLoad, PrivS, 1'b0);
        return 1'b1;
      end
      // Every third page lies in the Sv39 range
      ReachSv39: begin
        for (int q = 0; q < NumPages; q += 3) begin
          priv_e try_priv;
          try_priv = pages[q].perm.u ? PrivU : PrivS;
          if (!pages[q].guest && vs_allows(pages[q], AccLoad, try_priv, csr.mstatus_sum,
                                           csr.mstatus_mxr)) begin
            csr.satp_mode = SatpSv39;
            aim_at(aimed, q, AccLoad, try_priv, 1'b0);
            return 1'b1;
          end
        end
        return 1'b0;
      end
      ReachGuestTranslated, ReachGuestWalkFault: begin
        if (!find_guest_case(item == ReachGuestTranslated, p, access, priv)) return 1'b0;
        csr.vsatp_mode = SatpSv48;
        csr.hgatp_mode = HgatpSv48x4;
        aim_at(aimed, p, access, priv, 1'b1);
        return 1'b1;
      end
      // An S-mode load brings a page without U into the TLBs, and a U-mode
      // load then hits it and is refused at T+2.
      default: begin
        for (int q = 0; q < NumPages; q++) begin
          if (pages[q].guest && !pages[q].perm.u &&
              vs_allows(pages[q], AccLoad, PrivS, csr.vsstatus_sum,
                        csr.mstatus_mxr || csr.vsstatus_mxr) &&
              g_allows(pages[q], AccLoad, csr.mstatus_mxr)) begin
            csr.vsatp_mode = SatpSv48;
            csr.hgatp_mode = HgatpSv48x4;
            aim_at(aimed, q, AccLoad, hit_fault_user ? PrivU : PrivS, 1'b1);
            hit_fault_user = !hit_fault_user;
            return 1'b1;
          end
        end
        return 1'b0;
      end
    endcase
  endfunction

  task automatic drive_inputs();
    int       head;
    rob_idx_t new_retire;

    // retire
    new_retire = retire_q;
    head       = rob_id[retire_q];
    retire_now = 1'b0;
    if (head >= 0 && head != target_id && requests[head].answered &&
        $urandom_range(0, 99) < p_retire) begin
      retire_now = 1'b1;
      new_retire = retire_q + 1'b1;
    end
    retire_ptr = new_retire;

    // squash, judged after the retire; never while a fence runs
    squash_valid = 1'b0;
    squash_idx   = '0;
    if (!stop_requests && !fence_phase && $urandom_range(0, 99) < p_squash) begin
      int window;
      window       = int'(rob_idx_t'(tail_q - new_retire));
      squash_valid = 1'b1;
      if (window == 0 || $urandom_range(0, 99) < p_squash_all) begin
        squash_idx = new_retire - 1'b1;
      end else begin
        squash_idx = new_retire + rob_idx_t'($urandom_range(0, window - 1));
      end
    end

    // sideband
    if ($urandom_range(0, 199) == 0) begin
      csr.mstatus_sum  = $urandom_range(0, 1);
      csr.mstatus_mxr  = $urandom_range(0, 1);
      csr.vsstatus_sum = $urandom_range(0, 1);
      csr.vsstatus_mxr = $urandom_range(0, 1);
    end
    // Lookups translate alike under every mode that reaches them, so modes
    // may change without a fence here.
    if ($urandom_range(0, 999) < p_modes) begin
      int k;
      k = $urandom_range(0, 9);
      csr.satp_mode  = (k < 5) ? SatpSv48 : (k < 7) ? SatpSv39 : (k < 8) ? SatpBare : ModeBad;
      k = $urandom_range(0, 9);
      csr.vsatp_mode = (k < 5) ? SatpSv48 : (k < 7) ? SatpSv39 : (k < 9) ? SatpBare : ModeBad;
      k = $urandom_range(0, 9);
      csr.hgatp_mode = (k < 6) ? HgatpSv48x4 : (k < 9) ? SatpBare : SatpSv39;
    end

    // request
    offer     = 1'b0;
    offer_req = '0;
    if (!stop_requests && !fence_phase && int'(rob_idx_t'(tail_q - retire_q)) < 100) begin
      if (p_fence > 0 && !fence_wanted && $urandom_range(0, 999) < p_fence) begin
        fence_wanted = 1'b1;
      end
      if (fence_wanted && live_count() == 0 && tail_q == retire_q) begin
        fence_wanted        = 1'b0;
        // SFENCE.VMA on one page or on everything
        fence_page          = $urandom_range(0, num_active_pages - 1);
        offer_req.access    = AccSfenceVma;
        offer_req.priv      = PrivS;
        offer_req.rs1_zero  = ($urandom_range(0, 3) == 0);
        offer_req.rs2_zero  = 1'b1;
        offer_req.virt      = pages[fence_page].guest && fence_virt;
        offer_req.va[47:12] = pages[fence_page].base;
        if (pages[fence_page].level == Level2M) offer_req.va[20:12] = 9'($urandom());
        offer_req.va[63:48] = {16{offer_req.va[47]}};
        offer = 1'b1;
      end else if (!fence_wanted && topup) begin
        if ($urandom_range(0, 99) < p_request) begin
          offer = directed_request(offer_req);
          topup_requests += offer;
        end
      end else if (!fence_wanted && (cycle == reuse_due || $urandom_range(0, 99) < p_request)) begin
        int k;
        int p;
        k = $urandom_range(0, 99);
        offer_req.access = (k < p_store) ? (($urandom_range(0, 3) == 0) ? AccAmo : AccStore) :
                           (k < p_store + 25) ? AccFetch : AccLoad;
        k = $urandom_range(0, 99);
        offer_req.priv = (k < p_special) ? PrivM : (k < 55) ? PrivU : PrivS;
        p = $urandom_range(0, num_active_pages - 1);
        offer_req.va[47:12] = pages[p].base;
        if (pages[p].level == Level2M) offer_req.va[20:12] = 9'($urandom());
        offer_req.va[11:0]  = 12'($urandom());
        offer_req.va[63:48] = {16{offer_req.va[47]}};
        if ($urandom_range(0, 99) < p_special) offer_req.va[63:48] = 16'h5a5a;
        offer_req.virt = pages[p].guest;
        if (offer_req.virt) begin
          if (offer_req.priv == PrivM) offer_req.priv = PrivS;
          if ($urandom_range(0, 3) == 0) begin
            offer_req.access = ref_is_write(offer_req.access) ? AccHsv :
                               (offer_req.access == AccFetch) ? AccHlvx : AccHlv;
          end
          // G-stage-only translation is checked by its GPA range only
          if (csr.vsatp_mode == SatpBare && csr.hgatp_mode == HgatpSv48x4) begin
            offer_req.va[63:50] = 14'($urandom_range(1, 16383));
          end
        end
        offer_req.spec = $urandom_range(0, 1);
        offer = 1'b1;
      end
    end
    // A squash covers every index from the squash index on, so nothing
    // issues in a squash cycle.
    offer_req.rob = tail_q;
    if (squash_valid) offer = 1'b0;
    req_valid = offer;
    req       = offer_req;

    // slice answer
    slc_rsp_valid = 1'b0;
    slc_rsp       = '0;
    if (slice_jobs.size() > 0 && slice_jobs[0].due == cycle) begin
      slc_rsp_valid = 1'b1;
      slc_rsp.core  = slice_jobs[0].core;
      slc_rsp.miss  = slice_jobs[0].miss;
      slc_rsp.hit   = slice_jobs[0].hit;
      slc_rsp.entry = slice_jobs[0].entry;
      slc_rsp.set   = set_idx_t'($urandom());
      slc_rsp.way   = way_t'($urandom());
      slc_rsp.epoch = slice_jobs[0].epoch;
    end
    slc_req_ready = $urandom_range(0, 99) >= p_refuse;

    // walk answer
    walk_rsp_valid = 1'b0;
    walk_rsp       = '0;
    foreach (walk_jobs[i]) begin
      if (walk_jobs[i].due > cycle) continue;
      walk_rsp_valid = 1'b1;
      walk_rsp.targets[CoreId][walk_jobs[i].miss] = 1'b1;
      walk_rsp.targets[CoreId ^ 1] = MaxMissEntries'($urandom());
      walk_rsp.epoch   = walk_jobs[i].epoch;
      walk_rsp.dropped = walk_jobs[i].abandoned || ($urandom_range(0, 99) < p_drop);
      walk_rsp.entry   = walk_jobs[i].entry;
      walk_rsp.gpa     = walk_jobs[i].gpa;
      if (walk_jobs[i].update && !walk_rsp.dropped) begin
        walk_rsp.update  = 1'b1;
        walk_rsp.ad_kind = AdVsLeaf;
      end else if (walk_jobs[i].fault) begin
        walk_rsp.fault = 1'b1;
        walk_rsp.cause = CauseLoadPage;
      end else if ($urandom_range(0, 99) < p_axi_error) begin
        walk_rsp.fault = 1'b1;
        walk_rsp.cause = CauseLoadAccess;
        if (!walk_rsp.dropped) access_error_cycle[int'(walk_jobs[i].vpn)] = cycle;
      end
      if (walk_rsp.dropped) begin
        walk_rsp.fault     = 1'b0;
        walk_rsp.entry.ppn = walk_rsp.entry.ppn ^ ppn_t'(44'h777000);
      end
      walk_rsp.fills = make_fills(walk_jobs[i].vpn, walk_rsp.entry.virt);
      if (walk_rsp.update) walk_rsp.fills = '0;
      if (!walk_rsp.dropped && !walk_rsp.fault && !walk_rsp.update) begin
        sources.push_back('{entry: walk_rsp.entry, vpn: walk_jobs[i].vpn,
                            slice: slice_hash(walk_jobs[i].vpn, Cfg.NumSlices), walk: 1'b1, set: '0, way: '0});
      end
      walk_jobs.delete(i);
      break;
    end
    walk_req_ready = $urandom_range(0, 99) < p_walk_ready;
    prm_ready      = $urandom_range(0, 99) < p_prm_ready;
    wc_ready       = $urandom_range(0, 99) < p_wc_ready;
    walk_epoch     = epoch_q;

    // shootdown engine
    fence_ready = (fence_state == 0) && ($urandom_range(0, 1) == 0);
    fence_done  = 1'b0;
    inv_valid   = 1'b0;
    inv_flit    = '0;
    if (fence_state == 0 && !fence_phase && !stop_requests &&
        $urandom_range(0, 999) < p_remote) begin
      // a fence of another core: the page changes as the scope reaches the leaves
      int p;
      p = $urandom_range(0, num_active_pages - 1);
      fence_scope      = '0;
      fence_scope.kind = ($urandom_range(0, 3) == 0) ? ScopeAll : ScopeAddr;
      fence_scope.vpn  = pages[p].base;
      fence_scope.virt = pages[p].guest;
      fence_scope.vmid = pages[p].guest ? vmid_t'(Vmid) : '0;
      random_mapping(p);
      record_page(p, cycle);
      fence_remote = 1'b1;
      fence_state  = 1;
      fence_timer  = cycle;
      remote_fences++;
    end
    if (fence_state == 1 && fence_timer <= cycle) begin
      // broadcast: the slices and the walker apply the scope in this cycle too
      epoch_q        = epoch_q + 1'b1;
      inv_valid      = 1'b1;
      inv_flit.kind  = FlitScope;
      inv_flit.last  = 1'b1;
      inv_flit.epoch = epoch_q;
      inv_flit.scope = fence_scope;
      // Pages change as the scope reaches the leaves. No request is in
      // flight around a local fence, so the answers cannot tell the two apart.
      if (!fence_remote) begin
        if (fence_scope.kind == ScopeAll) begin
          for (int p = 0; p < num_active_pages; p++) begin
            if ($urandom_range(0, 2) == 0) begin
              random_mapping(p);
              record_page(p, cycle);
            end
          end
        end else begin
          random_mapping(fence_page);
          record_page(fence_page, cycle);
        end
      end
      for (int p = 0; p < NumPages; p++) begin
        if (fence_scope.kind == ScopeAll ||
            ((pages[p].base ^ fence_scope.vpn) & tb_level_mask(pages[p].level)) == '0) begin
          in_l2[p] = 1'b0;
        end
      end
      fence_state = 2;
    end else if (fence_state == 3 && fence_timer <= cycle) begin
      fence_done  = 1'b1;
      fence_state = 0;
    end
    ack_ready = $urandom_range(0, 2) != 0;
  endtask

  task automatic update_model();
    // walk results this core takes, and the fences that reach it
    if (walk_rsp_valid && (|walk_rsp.targets[CoreId]) && !walk_rsp.dropped && !walk_rsp.fault &&
        !walk_rsp.update && walk_rsp.epoch == walk_epoch_prev && !scope_prev) begin
      fill_walks[fill_serial] = '{cycle: cycle, page: find_page(walk_rsp.entry.vpn),
                                  fills: walk_rsp.fills};
      fill_results++;
    end
    if (inv_valid && inv_flit.kind == FlitScope) begin
      fence_cycles.push_back(cycle + 1);
      fence_scopes.push_back(inv_flit.scope);
    end
    check_fill();

    // retire, then squash
    if (retire_now) begin
      if (rob_id[retire_q] >= 0) begin
        int p;
        p = find_page(requests[rob_id[retire_q]].req.va[PageOffWidth+:VpnWidth]);
        if (p >= 0) page_retired[p] = cycle;
        if (p >= 0) begin
          retired_slices[p][slice_hash(requests[rob_id[retire_q]].req.va[PageOffWidth+:VpnWidth], Cfg.NumSlices)] =
            1'b1;
        end
      end
      rob_id[retire_q] = -1;
      retire_q = retire_q + 1'b1;
    end
    if (squash_valid) begin
      for (rob_idx_t x = retire_q; x != tail_q; x++) begin
        if (ref_squashed(x, squash_idx, retire_q) && rob_id[x] >= 0) begin
          requests[rob_id[x]].squashed = 1'b1;
          rob_id[x] = -1;
        end
      end
      tail_q = squash_idx + 1'b1;
      if (squash_idx == retire_q - 1'b1) head_squash_cycle = cycle;
      if (fence_phase && fence_state == 0 && requests[fence_id].squashed) fence_phase = 1'b0;
    end

    // A squash of the head leaves no walk of the core non-speculative from
    // its own cycle on, and none live from the next, so no read goes out as
    // non-speculative and no AtomicCompare after the squash cycle.
    if ((cycle - head_squash_cycle <= 2 && miss_nonspec != '0) ||
        (cycle - head_squash_cycle >= 1 && cycle - head_squash_cycle <= 2 && miss_live != '0))
    begin
      $error("cycle %0d: miss entries %h live, %h non-speculative after a squash of the head",
             cycle, miss_live, miss_nonspec);
      errors++;
    end
    if (fence_valid && requests[fence_id].squashed && fence_state == 0) begin
      $error("cycle %0d: fence of rob %0d started after its squash", cycle,
             requests[fence_id].req.rob);
      errors++;
    end

    // what a squashed target would have been: the L1s and the shadow buffer
    // compare at T+1 whatever the squash, and the slice model says the rest
    while (probes.size() > 0 && probes[0].accept + 2 <= cycle) begin
      probe_t pr;
      int     p;
      pr = probes.pop_front();
      p  = find_page(pr.vpn);
      if (dut.itlb_hit || dut.dtlb_hit || dut.shadow_hit) begin
        targets_hit++;
      end else if (p >= 0 && in_l2[p] && pages[p].valid && pages[p].perm.a &&
                   (!pr.write || pages[p].perm.d)) begin
        targets_l2++;
      end
    end

    // hit lane: exactly two cycles after acceptance
    if (hit_valid) begin
      int id;
      id = rob_id[hit.rob];
      if (id < 0 || requests[id].accept != cycle - 2 || requests[id].answered ||
          requests[id].fence) begin
        $error("cycle %0d: hit-lane answer for rob %0d that no request expects", cycle, hit.rob);
        errors++;
      end else begin
        requests[id].answered    = 1'b1;
        requests[id].on_hit_lane = 1'b1;
        answers_hit++;
        check_answer(id, hit, "hit");
        if (events.shadow_hit) check_shadow_hit(id);
        sample_answer(id, hit, 1'b1);
      end
    end

    // refill lane
    if (refill_valid) begin
      int id;
      id = rob_id[refill.rob];
      if (id < 0 || requests[id].answered || requests[id].accept > cycle - 3 ||
          refill.fence_ack != requests[id].fence) begin
        $error("cycle %0d: refill answer for rob %0d (fence %0d) that no request expects",
               cycle, refill.rob, refill.fence_ack);
        errors++;
      end else begin
        requests[id].answered = 1'b1;
        answers_refill++;
        if (refill.fence_ack) begin
          fences_done++;
          fence_phase = 1'b0;
        end else begin
          check_answer(id, refill, "refill");
          sample_answer(id, refill, 1'b0);
          // A request that merged into a walk and then repeated its lookup
          // is not an L2 hit in the latency sense, so requests whose page
          // walked during their lifetime are left out.
          if (l2_answer_due == cycle &&
              !(walk_cycle.exists(walk_key(requests[id].req)) &&
                walk_cycle[walk_key(requests[id].req)] >= requests[id].accept)) begin
            int latency;
            latency = cycle - requests[id].accept;
            l2_hist[latency]++;
            if (latency < 8 || (latency % 2) != 0) begin
              $error("cycle %0d: L2-hit latency %0d is not 8 + 2k", cycle, latency);
              errors++;
            end
          end
        end
      end
    end

    // slice lookups
    if (slc_req_valid && slc_req_ready) begin
      slice_job_t sj;
      int p;
      if (slc_req.core != core_id_t'(CoreId) || slc_req.slice != slice_hash(slc_req.vpn, Cfg.NumSlices) ||
          slc_req.ctx.asid != asid_t'(Asid)) begin
        $error("cycle %0d: malformed slice lookup", cycle);
        errors++;
      end
      p        = find_page(slc_req.vpn);
      sj.due   = cycle + SliceLatency;
      sj.miss  = slc_req.miss;
      sj.core  = slc_req.core;
      sj.vpn   = slc_req.vpn;
      sj.slice = slc_req.slice;
      sj.hit   = (p >= 0) && in_l2[p] && pages[p].valid && pages[p].perm.a;
      sj.entry = (p >= 0) ? page_entry(p) : '0;
      sj.epoch = epoch_q;
      slice_jobs.push_back(sj);
    end
    if (slc_rsp_valid) begin
      slice_job_t sj;
      sj = slice_jobs.pop_front();
      if (sj.hit) begin
        sources.push_back('{entry: slc_rsp.entry, vpn: sj.vpn, slice: sj.slice, walk: 1'b0,
                            set: slc_rsp.set, way: slc_rsp.way});
      end
    end
    if (events.l2_hit && !(slc_rsp_valid && slc_rsp.hit)) begin
      $error("cycle %0d: L2-hit event without a slice hit", cycle);
      errors++;
    end
    l2_answer_due = events.l2_hit ? cycle + 1 : -1;

    // promotions: fills enter the L2 only with a current epoch and a current translation
    if (prm_valid && prm_ready) check_record();
    if (prm_valid && prm_ready) begin
      if (prm.kind == PromoFill && !epoch_stale(prm.epoch, epoch_q)) begin
        int p;
        p = find_page(prm.entry.vpn);
        if (p < 0 || prm.entry != page_entry(p)) begin
          $error("cycle %0d: promotion of a stale or wrong translation %h", cycle,
                 prm.entry.vpn);
          errors++;
        end else begin
          in_l2[p] = 1'b1;
        end
      end
    end

    // walks
    if (walk_req_valid && walk_req_ready) begin
      walk_job_t wj;
      int p;
      p            = find_page(walk_req.vpn);
      wj.miss      = walk_req.miss;
      wj.vpn       = walk_req.vpn;
      wj.needs_d   = walk_req.needs_d;
      wj.due       = cycle + $urandom_range(walk_min, walk_max);
      wj.abandoned = 1'b0;
      wj.epoch     = epoch_q;
      wj.entry     = (p >= 0) ? page_entry(p) : '0;
      wj.gpa       = (p >= 0 && pages[p].guest) ? page_gpa(pages[p], walk_req.vpn) : '0;
      wj.fault     = (p < 0) || !pages[p].valid || !pages[p].perm.a ||
                     (wj.needs_d && !pages[p].perm.d);
      wj.update    = ctrl.ad_hardware && (p >= 0) && pages[p].valid && wj.fault;
      if (walk_req.commit) begin
        // every A/D turn of this bench is squashed as it starts
        $error("cycle %0d: commit walk for miss entry %0d after the squash of its turn", cycle,
               walk_req.miss);
        errors++;
      end
      if (walk_req.core != core_id_t'(CoreId) || walk_req.ctx.asid != asid_t'(Asid)) begin
        $error("cycle %0d: malformed walk request", cycle);
        errors++;
      end
      walk_jobs.push_back(wj);
    end
    if (walk_req_valid) walk_cycle[$sformatf("%h_%0d", walk_req.vpn, walk_req.needs_d)] = cycle;
    foreach (walk_jobs[i]) walk_cycle[$sformatf("%h_%0d", walk_jobs[i].vpn, walk_jobs[i].needs_d)] = cycle;
    foreach (walk_jobs[i]) begin
      if (!walk_jobs[i].abandoned && !miss_live[walk_jobs[i].miss] &&
          $urandom_range(0, 99) < p_abandon) begin
        walk_jobs[i].abandoned = 1'b1;
        walk_jobs[i].due       = cycle + $urandom_range(1, 3);
      end
    end

    // shootdown engine
    if (fence_valid && fence_ready) begin
      if (fence_state != 0 || fence.rob != retire_q || fence.core != core_id_t'(CoreId)) begin
        $error("cycle %0d: fence sent out of turn", cycle);
        errors++;
      end
      fence_scope = fence.scope;
      // with V = 1 the scope is the guest space of the hgatp VMID
      if (fence.scope.kind != (!requests[fence_id].req.rs1_zero ? ScopeAddr :
                               requests[fence_id].req.virt ? ScopeVmid : ScopeAll) ||
          fence.scope.virt != requests[fence_id].req.virt ||
          (requests[fence_id].req.virt && fence.scope.vmid != vmid_t'(Vmid)) ||
          (!requests[fence_id].req.rs1_zero &&
           fence.scope.vpn != requests[fence_id].req.va[49:12])) begin
        $error("cycle %0d: fence scope does not match the request", cycle);
        errors++;
      end
      fence_state = 1;
      fence_timer = cycle + $urandom_range(1, 6);
    end
    if (fence_state == 2 && ack_valid && ack_ready) begin
      if (ack_flit.kind != FlitAck || ack_flit.epoch != epoch_q ||
          ack_flit.leaf != leaf_id_t'(CoreId)) begin
        $error("cycle %0d: malformed acknowledgment from the core leaf", cycle);
        errors++;
      end
      fence_state = fence_remote ? 0 : 3;
      fence_remote = 1'b0;
      fence_timer = cycle + $urandom_range(1, 4);
    end

    // acceptance
    if (req_valid && req_ready && squash_valid && ref_squashed(req.rob, squash_idx, retire_q)) begin
      refused_squashed++;
    end
    if (req_valid && req_ready && cycle == reuse_due && req.rob == reuse_rob) reuse_accepted++;
    if (req_valid && req_ready && !(squash_valid && ref_squashed(req.rob, squash_idx, retire_q)))
    begin
      request_t r;
      r.req         = req;
      r.csr         = csr;
      r.sum         = req.virt ? csr.vsstatus_sum : csr.mstatus_sum;
      r.mxr         = csr.mstatus_mxr || (req.virt && csr.vsstatus_mxr);
      r.fence       = is_fence(req.access);
      r.accept      = cycle;
      r.squashed    = 1'b0;
      r.answered    = 1'b0;
      r.on_hit_lane = 1'b0;
      requests.push_back(r);
      rob_id[req.rob] = requests.size() - 1;
      tail_q          = req.rob + 1'b1;
      if (squash_at > 0 && target_id < 0 && !r.fence && !stop_requests && cycle != reuse_due &&
          $urandom_range(0, 3) == 0) begin
        target_id = requests.size() - 1;
      end
      if (r.fence) begin
        fence_phase = 1'b1;
        fence_id    = requests.size() - 1;
      end
    end

    walk_epoch_prev = walk_epoch;
    scope_prev      = inv_valid && inv_flit.kind == FlitScope;
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    case (test_name)
      "random": ;
      "l2": begin
        num_active_pages = NumPages; p_in_l2 = 100; p_squash = 0; p_drop = 0; p_axi_error = 0; p_refuse = 30;
        p_special = 0;
      end
      "fence": begin
        p_fence = 15; num_cycles = 6000;
      end
      "fence_guest": begin
        p_fence = 15; num_cycles = 6000; p_guest = 100; fence_virt = 1;
      end
      "remote": begin
        p_remote = 20; p_squash = 1;
      end
      "guest": begin
        p_guest = 50; p_squash = 2; p_in_l2 = 60;
      end
      "modes": begin
        p_guest = 40; p_modes = 20; p_special = 10;
      end
      "squash": begin
        p_squash = 8; p_squash_all = 60; p_abandon = 60;
      end
      "squash_at": begin
        // no bank conflicts, so an L2 hit answers at exactly T+8
        if (!$value$plusargs("SQUASH_AT=%d", squash_at)) squash_at = 0;
        num_active_pages = 40; p_in_l2 = 70; p_squash = 0; p_refuse = 0; p_drop = 0;
        p_axi_error = 0; p_special = 0; p_request = 70;
      end
      "turn_fence": begin
        squash_turns = 1; p_fence = 25; p_squash = 0; num_cycles = 8000;
      end
      "turn_ad": begin
        squash_turns = 1; p_squash = 1; p_store = 50; p_special = 0;
      end
      "source_slice": begin
        // Few 2 MiB pages, so requests of one translation come from every
        // slice, and slow retirement keeps their shadow entries for longer.
        superpages = 1; num_active_pages = 4; p_in_l2 = 50; p_squash = 1; p_retire = 30;
        p_request = 80; p_remote = 30;
      end
      "fills": begin
        num_active_pages = NumPages; p_in_l2 = 20; p_guest = 30; p_wc_ready = 30;
        p_squash = 4; p_remote = 10;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    for (int i = 0; i < 256; i++) rob_id[i] = -1;
    for (int p = 0; p < NumPages; p++) begin
      pages[p].level = (($urandom_range(0, 3) == 0) || superpages) ? Level2M : Level4K;
      pages[p].base  = vpn_t'({$urandom(), $urandom()}) & tb_level_mask(pages[p].level);
      pages[p].base[VpnWidth-1:36] = {(VpnWidth-36){pages[p].base[35]}};
      if (p % 3 == 0) pages[p].base[VpnWidth-1:27] = {(VpnWidth-27){pages[p].base[26]}};
      pages[p].guest = $urandom_range(0, 99) < p_guest;
      random_mapping(p);
      if (test_name == "l2") begin
        pages[p].valid  = 1'b1;
        pages[p].perm.a = 1'b1;
        pages[p].perm.d = 1'b1;
      end
      in_l2[p] = $urandom_range(0, 99) < p_in_l2;
      record_page(p, 0);
    end

    ctrl = '0;
    ctrl.ad_hardware = (test_name == "turn_ad");
    csr  = '0;
    csr.satp_mode = SatpSv48;
    csr.satp_asid = asid_t'(Asid);
    csr.satp_ppn  = ppn_t'(44'h321);
    csr.vsatp_mode = SatpSv48;
    csr.vsatp_asid = asid_t'(Asid);
    csr.vsatp_ppn  = ppn_t'(44'h654);
    csr.hgatp_mode = HgatpSv48x4;
    csr.hgatp_vmid = vmid_t'(Vmid);
    csr.hgatp_ppn  = ppn_t'(44'h987);
    rst_n = 1'b0;
    req_valid = 0; req = '0; retire_ptr = '0; squash_valid = 0; squash_idx = '0;
    slc_req_ready = 0; slc_rsp_valid = 0; slc_rsp = '0; prm_ready = 0;
    walk_req_ready = 0; walk_rsp_valid = 0; walk_rsp = '0; fence_ready = 0; fence_done = 0;
    inv_valid = 0; inv_flit = '0; ack_ready = 0;
    retire_q = '0; tail_q = '0; epoch_q = '0; errors = 0; fence_state = 0;
    walk_epoch_prev = '0; scope_prev = 1'b0;
    wc_ready = 0; fill_serial = 0; fill_last_serial = -1; fill_last_index = -1;
    fills_accepted = 0; fill_results = 0; wc_stalled = 1'b0;
    foreach (page_retired[p]) page_retired[p] = -1;
    l2_answer_due = -1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    topup          = 1'b0;
    topup_next     = 0;
    topup_requests = 0;
    hit_fault_user = 1'b0;
    for (cycle = 0; cycle < num_cycles + topup_cycles + 3000; cycle++) begin
      @(negedge clk);
      if (cycle == num_cycles) begin
        if (any_reach_missing()) topup = 1'b1;
        else                     stop_requests = 1'b1;
      end
      if (topup && (!any_reach_missing() || cycle == num_cycles + topup_cycles)) begin
        topup         = 1'b0;
        stop_requests = 1'b1;
      end
      if (stop_requests && live_count() == 0 && fence_state == 0 && slice_jobs.size() == 0 &&
          walk_jobs.size() == 0 && !walk_req_valid && !wc_valid) begin
        break;
      end
      drive_inputs();
      #1;
      directed_squash();
      if ($test$plusargs("TRACE")) begin
        $display("%0d: req %0d/%0d rob %0d va %h | hit %0d rob %0d c%0d | refill %0d rob %0d f%0d | retire %0d squash %0d/%0d | fence %0d/%0d done %0d inv %0d ack %0d/%0d | room %0d/%0d hold %0d",
          cycle, req_valid, req_ready, req.rob, req.va, hit_valid, hit.rob, hit.cause,
          refill_valid, refill.rob, refill.fence_ack, retire_ptr, squash_valid, squash_idx,
          fence_valid, fence_ready, fence_done, inv_valid, ack_valid, ack_ready,
          dut.room, dut.room_head, dut.hold);
      end
      update_model();

      // a request that found no hit at T+2 must be answered later
      foreach (requests[i]) begin
        if (requests[i].accept == cycle - 2 && requests[i].fence == 0 &&
            !requests[i].squashed && !requests[i].answered &&
            ref_decode(requests[i]) != RefLookup) begin
          $error("cycle %0d: request %0d (rob %0d priv %0d va %h access %s) with a fixed answer missed the hit lane",
                 cycle, i, requests[i].req.rob, requests[i].req.priv, requests[i].req.va,
                 requests[i].req.access.name());
          errors++;
        end
      end
      if (errors > 10) $fatal(1, "too many errors");
    end

    if (live_count() != 0) begin
      $error("watchdog: %0d requests never answered", live_count());
      errors++;
    end
    if (answers_hit < 20 || answers_refill < 20) begin
      $error("too few answers checked (%0d hit, %0d refill)", answers_hit, answers_refill);
      errors++;
    end
    if (p_remote > 0 && remote_fences < 20) begin
      $error("only %0d remote fences", remote_fences);
      errors++;
    end
    if (squash_at >= 0) begin
      $display("directed squash at T+%0d: %0d targets, %0d would hit, %0d would hit L2, %0d refused in the squash cycle, %0d reused indices accepted",
               squash_at, targets_squashed, targets_hit, targets_l2, refused_squashed,
               reuse_accepted);
      if (targets_squashed < 50 || reuse_accepted < 20 ||
          (squash_at == 0 && refused_squashed < 20) ||
          (squash_at > 0 && squash_at <= 2 && targets_hit < 20) ||
          (squash_at > 0 && targets_l2 < 10)) begin
        $error("directed squashes did not reach their cases");
        errors++;
      end
    end
    if (squash_turns) begin
      $display("squashed turns: %0d fence starts, %0d A/D turns", fence_turns, ad_turns);
      if ((p_fence > 0 && fence_turns < 5) || (ctrl.ad_hardware && ad_turns < 5)) begin
        $error("too few squashed turns");
        errors++;
      end
    end
    if (p_fence > 0 && fences_done < 5) begin
      $error("only %0d fences completed", fences_done);
      errors++;
    end
    $display("%s: %0d requests, %0d hit-lane and %0d refill answers, %0d fences, %0d cycles",
             test_name, requests.size(), answers_hit, answers_refill, fences_done, cycle);
    $display("walk-cache fills: %0d accepted from %0d usable walk results", fills_accepted,
             fill_results);
    if (fill_results >= 20 && fills_accepted < 10) begin
      $error("walk-cache fills were not promoted");
      errors++;
    end
    if (wc_valid) begin
      $error("walk-cache fill left at the end");
      errors++;
    end
    $display("source slices: %0d slice records and %0d shadow hits checked, %0d hits at another page of the source slice",
             records_checked, shadow_hits_checked, shadow_hits_other_page);
    if (records_checked == 0) begin
      $error("no slice record checked");
      errors++;
    end
    if (superpages && shadow_hits_other_page < 10) begin
      $error("too few shadow hits at another page of the source slice");
      errors++;
    end
    $display("L2-hit latency histogram:");
    foreach (l2_hist[l]) $display("  %0d cycles: %0d", l, l2_hist[l]);
    $display("guest: %0d translated, %0d VS refusals at T+2, %0d G-stage refusals after a walk",
             cov_guest_translated, cov_guest_hit_fault, cov_guest_walk_fault);
    $display("modes: %0d GPA range faults, %0d unsupported-mode faults, %0d Sv39 translations",
             cov_gpa_range, cov_bad_mode, cov_sv39);
    $display("directed top-up: %0d requests", topup_requests);
    if (p_guest > 0 && (cov_guest_translated == 0 || cov_guest_hit_fault == 0 ||
                        cov_guest_walk_fault == 0)) begin
      $error("guest translations and refusals were not all exercised");
      errors++;
    end
    if (p_modes > 0 && (cov_gpa_range == 0 || cov_bad_mode == 0 || cov_sv39 == 0)) begin
      $error("mode decode cases were not all exercised");
      errors++;
    end
    if (l2_hist.size() == 0) begin
      $error("no L2-hit answer was seen");
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
