// Translation, scope, permission and age functions over the gdt_pkg types
package gdt_xlate_pkg;
  import gdt_pkg::*;

  // ---------------------------------------------------------------------------
  // Walk-cache matching
  // ---------------------------------------------------------------------------
  function automatic vpn_t wc_level_mask(logic [LevelWidth-1:0] level);
    return {VpnWidth{1'b1}} << (WcIndexWidth * level);
  endfunction

  // Lookup match of a valid entry. The probe carries the page, the context
  // tags and, in level, the top level of the walk, so an Sv39 walk never
  // takes a level-3 entry.
  function automatic logic wc_lookup_match(wc_entry_t entry, wc_entry_t probe, logic shared_ids,
                                           logic g_mxr);
    vpn_t mask;
    logic page_ok;
    logic asid_ok;
    logic vmid_ok;
    logic core_ok;
    logic perm_ok;
    mask    = (entry.kind == WcGpa) ? {VpnWidth{1'b1}} : wc_level_mask(entry.level);
    page_ok = ((entry.page ^ probe.page) & mask) == '0;
    asid_ok = (entry.kind != WcVs) || entry.g || (entry.asid == probe.asid);
    vmid_ok = !entry.virt || (entry.vmid == probe.vmid);
    core_ok = shared_ids || (entry.core == probe.core);
    perm_ok = (entry.kind != WcGpa) || entry.gperm.r || (g_mxr && entry.gperm.x);
    return page_ok && (entry.kind == probe.kind) && (entry.virt == probe.virt) &&
           (entry.level <= probe.level) && asid_ok && vmid_ok && core_ok && perm_ok;
  endfunction

  // Two entries that one lookup could both match at one level. The core tag
  // takes no part, so a change of the shared-IDs control can never make two
  // entries answer one lookup.
  function automatic logic wc_overlap(wc_entry_t a, wc_entry_t b);
    logic page_ok;
    logic asid_ok;
    page_ok = (a.kind == WcGpa) ? (a.page == b.page) :
              ((a.level == b.level) &&
               (((a.page ^ b.page) & wc_level_mask(a.level)) == '0));
    asid_ok = (a.kind != WcVs) || a.g || b.g || (a.asid == b.asid);
    return (a.kind == b.kind) && page_ok && (a.virt == b.virt) && asid_ok &&
           (!a.virt || (a.vmid == b.vmid));
  endfunction

  // ---------------------------------------------------------------------------
  // Walks
  // ---------------------------------------------------------------------------
  function automatic logic [WalkIndexWidth-1:0] walk_index(vpn_t vpn, logic [LevelWidth-1:0] level);
    return vpn[WalkIndexWidth*level+:WalkIndexWidth];
  endfunction

  // PPN bits below a page of the given level
  function automatic ppn_t level_low_ppn(logic [LevelWidth-1:0] level);
    ppn_t low;
    case (level)
      2'd1:    low = ppn_t'({9{1'b1}});
      2'd2:    low = ppn_t'({18{1'b1}});
      2'd3:    low = ppn_t'({27{1'b1}});
      default: low = '0;
    endcase
    return low;
  endfunction

  function automatic level_e entry_level(logic [LevelWidth-1:0] level);
    return (level == 2'd3) ? Level1G : level_e'(level);
  endfunction

  function automatic logic gpa_too_wide(pa_t gpa);
    return gpa[PaWidth-1:GpaWidth] != '0;
  endfunction

  // The Sv48x4 root is 16 KiB, so the low two bits of its PPN are taken as zero
  function automatic pa_t g_root_addr(ppn_t g_root_ppn, pa_t gpa);
    return {g_root_ppn[PpnWidth-1:2], gpa[GpaWidth-1:39], {PteAddrLsbs{1'b0}}};
  endfunction

  function automatic logic walk_g_translated(walk_info_t info);
    return info.virt && (info.g_mode == HgatpSv48x4);
  endfunction

  // Modes a walk can take. A VPN outside its mode's range is refused here
  // too, although the core already faults it.
  function automatic logic walk_mode_ok(walk_info_t info);
    logic vs_ok;
    logic g_ok;
    case (info.mode)
      SatpSv39: vs_ok = (info.vpn[VpnWidth-1:26] == '0) || (info.vpn[VpnWidth-1:26] == '1);
      SatpSv48: vs_ok = (info.vpn[VpnWidth-1:35] == '0) || (info.vpn[VpnWidth-1:35] == '1);
      SatpBare: vs_ok = info.virt;
      default:  vs_ok = 1'b0;
    endcase
    g_ok = !info.virt || (info.g_mode == SatpBare) || (info.g_mode == HgatpSv48x4);
    return vs_ok && g_ok;
  endfunction

  function automatic pa_t walk_root_table(walk_info_t info);
    logic [LevelWidth-1:0] top;
    top = (info.mode == SatpSv39) ? 2'd2 : 2'd3;
    return {info.root_ppn, walk_index(info.vpn, top), {PteAddrLsbs{1'b0}}};
  endfunction

  // First read of a walk. A nested walk starts in the G-stage with the
  // vsatp root table address, or with the VA itself under vsatp Bare.
  function automatic walk_state_t walk_start(walk_info_t info);
    walk_state_t state;
    state          = '0;
    state.vs_perm  = '1;
    state.vs_level = (info.mode == SatpSv39) ? 2'd2 : 2'd3;
    state.addr     = walk_root_table(info);
    if (walk_g_translated(info)) begin
      state.g_stage = 1'b1;
      state.g_level = 2'd3;
      state.g_final = info.mode == SatpBare;
      state.gpa     = state.g_final ? pa_t'({info.vpn, {PageOffWidth{1'b0}}}) : state.addr;
      state.addr    = g_root_addr(info.g_root_ppn, state.gpa);
    end
    return state;
  endfunction

  // A walk ends before its first read on a refused mode, on a vsatp root
  // beyond the guest physical width, and with both vsatp and hgatp Bare.
  function automatic logic walk_start_ends(walk_info_t info);
    return !walk_mode_ok(info) ||
      (info.virt && (info.mode == SatpBare) && !walk_g_translated(info)) ||
      (walk_g_translated(info) && (info.mode != SatpBare) && gpa_too_wide(walk_root_table(info)));
  endfunction

  function automatic walk_end_t walk_start_result(walk_info_t info);
    walk_end_t result;
    result       = '0;
    result.fault = 1'b1;
    result.cause = CauseLoadPage;
    if (walk_mode_ok(info) && (info.mode == SatpBare)) begin
      result.fault   = 1'b0;
      result.cause   = CauseNone;
      result.level   = Level1G;
      result.vs_level = Level1G;
      result.ppn     = ppn_t'(info.vpn) & ~level_low_ppn(2'd2);
      result.perm    = '1;
      result.gperm   = '1;
      result.vs_bare = 1'b1;
      result.gpa     = pa_t'({info.vpn, {PageOffWidth{1'b0}}});
    end else if (walk_mode_ok(info)) begin
      result.cause    = CauseLoadGuestPage;
      result.implicit = 1'b1;
      result.gpa      = walk_root_table(info);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Age and epoch arithmetic
  // ---------------------------------------------------------------------------
  // Distance of a ROB index from the oldest live instruction. Index X is
  // retired when it lies behind the retire pointer, that is when the
  // distance wraps past the ROB size.
  function automatic rob_idx_t rob_age(rob_idx_t idx, rob_idx_t retire_ptr);
    return rob_idx_t'(idx - retire_ptr);
  endfunction

  function automatic logic rob_retired(rob_idx_t idx, rob_idx_t retire_ptr);
    return rob_age(idx, retire_ptr) [RobIdxWidth-1];
  endfunction

  // Squash index S covers X when X is younger than S. S may be the retire
  // pointer minus one, which squashes everything not yet retired. The three
  // differences are taken side by side rather than in series, because the
  // squash index and the retire pointer arrive late: an unretired index lies
  // less than half the range ahead of the retire pointer, so its difference
  // to a squash index that does too orders the two.
  function automatic logic rob_squashed(rob_idx_t idx, rob_idx_t squash_idx, rob_idx_t retire_ptr);
    rob_idx_t age_idx;
    rob_idx_t age_squash;
    rob_idx_t ahead;
    age_idx    = idx - retire_ptr;
    age_squash = squash_idx - retire_ptr;
    ahead      = idx - squash_idx;
    return !age_idx[RobIdxWidth-1] &&
           ((age_squash == '1) ||
            (!age_squash[RobIdxWidth-1] && !ahead[RobIdxWidth-1] && (ahead != '0)));
  endfunction

  function automatic logic rob_older(rob_idx_t a, rob_idx_t b, rob_idx_t retire_ptr);
    return rob_age(a, retire_ptr) < rob_age(b, retire_ptr);
  endfunction

  // A received epoch is stale when it lies behind the receiver's own
  function automatic logic epoch_stale(epoch_t received, epoch_t own);
    epoch_t diff;
    diff = epoch_t'(own - received);
    return (diff != '0) && !diff[EpochWidth-1];
  endfunction

  // ---------------------------------------------------------------------------
  // Hashes
  // ---------------------------------------------------------------------------
  // The slice number keeps the low hash bits that the slice count, a power
  // of two, selects by, so a cluster of one slice sends every page to slice 0
  function automatic slice_id_t slice_hash(vpn_t vpn, int unsigned slices);
    slice_id_t hash;
    hash = slice_id_t'(vpn[1:0] ^ vpn[9:8] ^ vpn[17:16] ^ vpn[25:24]);
    return hash & slice_id_t'(slices - 1);
  endfunction

  // Each page size hashes the VPN bits above its own page offset. VPN bits
  // 1:0, which pick one of four slices, are skipped for 4 KiB pages, so each
  // of four slices uses all of its sets. With one slice, four neighbouring
  // pages share a set, and the whole VPN kept in each way tells them apart.
  function automatic set_idx_t set_hash_4k(vpn_t vpn);
    return set_idx_t'(vpn[9:2] ^ vpn[17:10] ^ vpn[25:18]);
  endfunction

  function automatic set_idx_t set_hash_2m(vpn_t vpn);
    return set_idx_t'(vpn[16:9] ^ vpn[24:17] ^ vpn[32:25]);
  endfunction

  function automatic set_idx_t set_hash_1g(vpn_t vpn);
    return set_idx_t'(vpn[25:18] ^ vpn[33:26] ^ {6'b0, vpn[35:34]});
  endfunction

  // ---------------------------------------------------------------------------
  // Matching
  // ---------------------------------------------------------------------------
  function automatic vpn_t level_mask(level_e level);
    vpn_t mask;
    case (level)
      Level2M: mask = {{(VpnWidth-9){1'b1}}, 9'b0};
      Level1G: mask = {{(VpnWidth-18){1'b1}}, 18'b0};
      default: mask = {VpnWidth{1'b1}};
    endcase
    return mask;
  endfunction

  // Size an address fence compares an entry by
  function automatic level_e fence_level(tlb_entry_t entry);
    return entry.virt ? entry.vs_level : entry.level;
  endfunction

  // Slice way format
  function automatic slice_entry_t slice_pack(tlb_entry_t entry);
    slice_entry_t way;
    way.vpn     = entry.vpn;
    way.level   = entry.level;
    way.vs_code = entry.vs_bare ? SliceVsBare : entry.vs_level;
    way.virt    = entry.virt;
    way.asid    = entry.asid;
    way.vmid    = entry.vmid;
    way.g       = entry.g;
    way.core    = entry.core;
    way.ppn     = entry.ppn;
    way.perm    = '{r: entry.perm.r, w: entry.perm.w, x: entry.perm.x, u: entry.perm.u,
                    d: entry.perm.d};
    way.gperm   = entry.gperm;
    return way;
  endfunction

  function automatic tlb_entry_t slice_unpack(slice_entry_t way);
    tlb_entry_t entry;
    entry.vpn      = way.vpn;
    entry.level    = way.level;
    entry.vs_bare  = way.vs_code == SliceVsBare;
    entry.vs_level = entry.vs_bare ? way.level : level_e'(way.vs_code);
    entry.virt     = way.virt;
    entry.asid     = way.asid;
    entry.vmid     = way.vmid;
    entry.g        = way.g;
    entry.core     = way.core;
    entry.ppn      = way.ppn;
    entry.perm     = '{r: way.perm.r, w: way.perm.w, x: way.perm.x, u: way.perm.u, a: 1'b1,
                       d: way.perm.d};
    entry.gperm    = way.gperm;
    return entry;
  endfunction

  // Lookup match of a valid entry against a VPN and context
  function automatic logic entry_match(tlb_entry_t entry, vpn_t vpn, tlb_ctx_t ctx,
                                       logic shared_ids);
    logic vpn_ok;
    logic asid_ok;
    logic vmid_ok;
    logic core_ok;
    vpn_ok  = ((entry.vpn ^ vpn) & level_mask(entry.level)) == '0;
    asid_ok = entry.g || (entry.asid == ctx.asid);
    vmid_ok = !ctx.virt || (entry.vmid == ctx.vmid);
    core_ok = shared_ids || (entry.core == ctx.core);
    return vpn_ok && (entry.virt == ctx.virt) && asid_ok && vmid_ok && core_ok;
  endfunction

  // Two entries cover a common page of one context
  function automatic logic entry_overlap(tlb_entry_t a, tlb_entry_t b);
    vpn_t mask;
    mask = level_mask(a.level) & level_mask(b.level);
    return (((a.vpn ^ b.vpn) & mask) == '0) && (a.virt == b.virt) &&
           (a.asid == b.asid) && (a.vmid == b.vmid) && (a.g == b.g) &&
           (a.core == b.core);
  endfunction

  // A fence scope covers an entry. An address scope reaches every page of
  // the leaf the entry was built from, so a guest entry compares by its
  // VS-stage leaf, which may be larger than the entry itself.
  function automatic logic scope_match(scope_t scope, tlb_entry_t entry);
    logic vpn_hit;
    logic covered;
    vpn_hit = ((entry.vpn ^ scope.vpn) & level_mask(fence_level(entry))) == '0;
    case (scope.kind)
      ScopeAll:      covered = scope.virt ? entry.virt : 1'b1;
      ScopeAsid:     covered = (entry.virt == scope.virt) && !entry.g &&
                               (entry.asid == scope.asid) &&
                               (!scope.virt || entry.vmid == scope.vmid);
      ScopeAddr:     covered = (entry.virt == scope.virt) && vpn_hit &&
                               (!scope.virt || entry.vmid == scope.vmid);
      ScopeAddrAsid: covered = (entry.virt == scope.virt) && vpn_hit && !entry.g &&
                               (entry.asid == scope.asid) &&
                               (!scope.virt || entry.vmid == scope.vmid);
      ScopeVmid:     covered = entry.virt && (entry.vmid == scope.vmid);
      ScopeVmidAddr: covered = entry.virt && (entry.vmid == scope.vmid) && vpn_hit;
      ScopeGpa:      covered = entry.virt && (entry.vmid == scope.vmid);
      default:       covered = 1'b1;
    endcase
    return covered;
  endfunction

  // A fence scope covers a walk-cache entry. SFENCE.VMA and HFENCE.VVMA
  // scopes reach VS-stage and single-stage entries, HFENCE.GVMA scopes reach
  // G-stage and GPA entries. A GVMA scope also takes every guest VS-stage
  // entry of its VMID, because such an entry was read through a G-stage
  // translation that no entry records.
  function automatic logic wc_scope_match(scope_t scope, wc_entry_t entry);
    logic vs;
    logic page_hit;
    logic vmid_ok;
    logic covered;
    vs       = entry.kind == WcVs;
    page_hit = ((entry.page ^ scope.vpn) & wc_level_mask(entry.level)) == '0;
    vmid_ok  = !scope.virt || (entry.vmid == scope.vmid);
    case (scope.kind)
      ScopeAll:      covered = !scope.virt || entry.virt;
      ScopeAsid:     covered = vs && (entry.virt == scope.virt) && vmid_ok && !entry.g &&
                               (entry.asid == scope.asid);
      ScopeAddr:     covered = vs && (entry.virt == scope.virt) && vmid_ok && page_hit;
      ScopeAddrAsid: covered = vs && (entry.virt == scope.virt) && vmid_ok && page_hit &&
                               !entry.g && (entry.asid == scope.asid);
      ScopeVmid:     covered = entry.virt && (entry.vmid == scope.vmid);
      ScopeVmidAddr: covered = vs && entry.virt && (entry.vmid == scope.vmid) && page_hit;
      ScopeGpa:      covered = entry.virt && (entry.vmid == scope.vmid) && (vs || page_hit);
      default:       covered = 1'b1;
    endcase
    return covered;
  endfunction

  // ---------------------------------------------------------------------------
  // Permission check of a leaf translation for one access
  // ---------------------------------------------------------------------------
  function automatic logic is_fetch(access_e access);
    return access == AccFetch;
  endfunction

  function automatic logic is_write(access_e access);
    return access inside {AccStore, AccAmo, AccHsv};
  endfunction

  function automatic cause_e page_fault_cause(access_e access);
    cause_e cause;
    if (is_fetch(access)) cause = CauseFetchPage;
    else if (is_write(access)) cause = CauseStorePage;
    else cause = CauseLoadPage;
    return cause;
  endfunction

  function automatic cause_e access_fault_cause(access_e access);
    cause_e cause;
    if (is_fetch(access)) cause = CauseFetchAccess;
    else if (is_write(access)) cause = CauseStoreAccess;
    else cause = CauseLoadAccess;
    return cause;
  endfunction

  // Single-stage permission check. A clear A, or a clear D for a write, is
  // reported separately because it is a miss in the TLBs and a fault (or an
  // update) at the walker.
  function automatic logic perm_ok(perm_t perm, access_e access, priv_e priv, logic sum, logic mxr);
    logic priv_ok;
    logic type_ok;
    if (priv == PrivU) priv_ok = perm.u;
    else priv_ok = !perm.u || (sum && !is_fetch(access));
    if (is_fetch(access)) type_ok = perm.x;
    else if (is_write(access)) type_ok = perm.w;
    else if (access == AccHlvx) type_ok = perm.x;
    else type_ok = perm.r || (mxr && perm.x);
    return priv_ok && type_ok;
  endfunction

  function automatic logic ad_ok(perm_t perm, access_e access);
    return perm.a && (!is_write(access) || perm.d);
  endfunction

  // G-stage check of a guest access. Every G-stage access counts as a user
  // access (U is checked at the walk), and only mstatus.MXR applies.
  function automatic logic gperm_ok(gperm_t gperm, access_e access, logic mxr);
    logic allowed;
    if (is_fetch(access) || (access == AccHlvx)) allowed = gperm.x;
    else if (is_write(access)) allowed = gperm.w;
    else allowed = gperm.r || (mxr && gperm.x);
    return allowed;
  endfunction

  function automatic cause_e guest_page_fault_cause(access_e access);
    cause_e cause;
    if (is_fetch(access)) cause = CauseFetchGuestPage;
    else if (is_write(access)) cause = CauseStoreGuestPage;
    else cause = CauseLoadGuestPage;
    return cause;
  endfunction

  // VS-stage (or single-stage) check of an entry
  function automatic logic entry_perm_ok(tlb_entry_t entry, access_e access, priv_e priv, logic sum,
                                         logic mxr);
    return entry.vs_bare || perm_ok(entry.perm, access, priv, sum, mxr);
  endfunction

  // A waiter of a walk that stopped at a PTE needing A or D. The checks are
  // those that come before the update in the privileged specification.
  function automatic ad_verdict_e ad_verdict(ad_kind_e kind, tlb_entry_t entry, access_e access,
                                             priv_e priv, logic sum, logic mxr, logic gmxr);
    ad_verdict_e verdict;
    if (kind == AdTable) verdict = AdNeeded;
    else if (!entry_perm_ok(entry, access, priv, sum, mxr)) verdict = AdPageFault;
    else if ((kind == AdGLeaf) && !gperm_ok(entry.gperm, access, gmxr)) verdict = AdGuestFault;
    else verdict = AdNeeded;
    return verdict;
  endfunction

  // PTE after the update
  function automatic logic [XLEN-1:0] pte_updated(logic [XLEN-1:0] pte, logic set_d);
    logic [XLEN-1:0] updated;
    updated    = pte;
    updated[6] = 1'b1;
    if (set_d) updated[7] = 1'b1;
    return updated;
  endfunction

  // An entry can answer an access when A is set, D is set for a write, and
  // for a guest entry the G-stage allows it. A guest entry that fails the
  // G-stage check is passed over, so the access walks and gets its
  // guest-page fault with the guest physical address, which no entry holds.
  function automatic logic entry_usable(tlb_entry_t entry, access_e access, logic gmxr);
    return ad_ok(entry.perm, access) && (!entry.virt || gperm_ok(entry.gperm, access, gmxr));
  endfunction

  function automatic logic va_canonical_sv48(logic [XLEN-1:0] va);
    return (va[XLEN-1:47] == '0) || (va[XLEN-1:47] == '1);
  endfunction

  function automatic logic va_canonical_sv39(logic [XLEN-1:0] va);
    return (va[XLEN-1:38] == '0) || (va[XLEN-1:38] == '1);
  endfunction

  function automatic pa_t make_pa(tlb_entry_t entry, logic [XLEN-1:0] va);
    ppn_t ppn;
    ppn = entry.ppn;
    case (entry.level)
      Level2M: ppn[8:0]  = va[20:12];
      Level1G: ppn[17:0] = va[29:12];
      default: ;
    endcase
    return {ppn, va[PageOffWidth-1:0]};
  endfunction

  function automatic logic is_fence(access_e access);
    return access[3];
  endfunction

endpackage
