// Page-table memory, reference model of translation, fence records and histograms

// ---------------------------------------------------------------------------
// Memory holding the page tables, with a log of every write so that the
// reference model can walk any earlier contents
// ---------------------------------------------------------------------------
typedef struct {
  int unsigned version;
  bit [63:0]   value;
} mem_write_t;

class tb_memory;
  bit [63:0]  word [paddr_t];
  mem_write_t history [paddr_t][$];
  bit         error_at [paddr_t];
  int unsigned version;
  paddr_t     next_table;
  paddr_t     table_base;
  paddr_t     table_limit;
  // Guest page-table pages get GPAs from their own region, above every GPA
  // that a test maps for data, so the two never meet
  paddr_t     guest_table_base;
  paddr_t     next_guest_table;

  function new();
    table_base       = 56'h0000_8000_0000;
    table_limit      = 56'h0000_9000_0000;
    guest_table_base = 56'h0003_f000_0000_0000;
    clear();
  endfunction

  function void clear();
    word.delete();
    history.delete();
    error_at.delete();
    version          = 0;
    next_table       = table_base;
    next_guest_table = guest_table_base;
  endfunction

  function bit [63:0] read_now(paddr_t addr);
    paddr_t key = {addr[55:3], 3'b0};
    return word.exists(key) ? word[key] : 64'h0;
  endfunction

  function bit [63:0] read_at(paddr_t addr, int unsigned ver);
    paddr_t key = {addr[55:3], 3'b0};
    if (!history.exists(key)) return 64'h0;
    for (int i = history[key].size() - 1; i >= 0; i--) begin
      if (history[key][i].version <= ver) return history[key][i].value;
    end
    return 64'h0;
  endfunction

  function void write(paddr_t addr, bit [63:0] value);
    paddr_t key = {addr[55:3], 3'b0};
    version++;
    word[key] = value;
    history[key].push_back('{version, value});
  endfunction

  function paddr_t alloc_table();
    paddr_t page = next_table;
    if (next_table >= table_limit) $fatal(1, "page-table region exhausted");
    next_table += 56'h1000;
    return page;
  endfunction

  function bit is_table(paddr_t addr);
    return addr >= table_base && addr < next_table;
  endfunction

  // -------------------------------------------------------------------------
  // Single-stage tables
  // -------------------------------------------------------------------------
  // Map one page of the given level below a root of the given top level
  function void map_from(paddr_t root, int top, vaddr_t va, paddr_t pa, int level,
                         bit [7:0] flags, bit [9:0] high);
    paddr_t level_table = root;
    for (int i = top; i > level; i--) begin
      paddr_t    slot = level_table + 56'(va[12 + 9 * i +: 9]) * 8;
      bit [63:0] pte  = read_now(slot);
      if (!pte[0]) begin
        paddr_t next = alloc_table();
        pte = {10'b0, 44'(next >> 12), 2'b0, PteV};
        write(slot, pte);
      end else if (pte[3:1] != 3'b000) begin
        $fatal(1, "map: VA %h crosses a leaf at level %0d", va, i);
      end
      level_table = paddr_t'({pte[53:10], 12'b0});
    end
    write(level_table + 56'(va[12 + 9 * level +: 9]) * 8, {high, 44'(pa >> 12), 2'b0, flags});
  endfunction

  // Map one page of the given level (0 = 4 KiB .. 3 = 512 GiB)
  function void map(paddr_t root, vaddr_t va, paddr_t pa, int level, bit [7:0] flags,
                    bit [9:0] high = '0);
    map_from(root, 3, va, pa, level, flags, high);
  endfunction

  function void map_sv39(paddr_t root, vaddr_t va, paddr_t pa, int level, bit [7:0] flags,
                         bit [9:0] high = '0);
    map_from(root, 2, va, pa, level, flags, high);
  endfunction

  // Address of the PTE that maps va at the given level, 0 if the path ends
  // earlier
  function paddr_t pte_addr_from(paddr_t root, int top, vaddr_t va, int level);
    paddr_t level_table = root;
    for (int i = top; i > level; i--) begin
      bit [63:0] pte = read_now(level_table + 56'(va[12 + 9 * i +: 9]) * 8);
      if (!pte[0] || pte[3:1] != 3'b000) return '0;
      level_table = paddr_t'({pte[53:10], 12'b0});
    end
    return level_table + 56'(va[12 + 9 * level +: 9]) * 8;
  endfunction

  function paddr_t pte_addr(paddr_t root, vaddr_t va, int level);
    return pte_addr_from(root, 3, va, level);
  endfunction

  function paddr_t pte_addr_sv39(paddr_t root, vaddr_t va, int level);
    return pte_addr_from(root, 2, va, level);
  endfunction

  // -------------------------------------------------------------------------
  // G-stage (Sv48x4) tables. A g_root of zero stands for hgatp Bare.
  // -------------------------------------------------------------------------
  function paddr_t alloc_g_root();
    paddr_t root;
    while (next_table[13:12] != 2'b00) next_table += 56'h1000;
    root = alloc_table();
    repeat (3) void'(alloc_table());
    return root;
  endfunction

  // Slot of the G-stage PTE of level i in a table, the root indexed by
  // GPA[49:39]
  static function paddr_t g_slot(paddr_t level_table, paddr_t gpa, int i);
    if (i == 3) return level_table + 56'(gpa[49:39]) * 8;
    return level_table + 56'(gpa[12 + 9 * i +: 9]) * 8;
  endfunction

  function void map_g(paddr_t g_root, paddr_t gpa, paddr_t hpa, int level, bit [7:0] flags);
    paddr_t level_table = g_root;
    if (gpa[55:50] != 0) $fatal(1, "map_g: GPA %h is wider than Sv48x4", gpa);
    for (int i = 3; i > level; i--) begin
      paddr_t    slot = g_slot(level_table, gpa, i);
      bit [63:0] pte  = read_now(slot);
      if (!pte[0]) begin
        paddr_t next = alloc_table();
        pte = {10'b0, 44'(next >> 12), 2'b0, PteV};
        write(slot, pte);
      end else if (pte[3:1] != 3'b000) begin
        $fatal(1, "map_g: GPA %h crosses a leaf at level %0d", gpa, i);
      end
      level_table = paddr_t'({pte[53:10], 12'b0});
    end
    write(g_slot(level_table, gpa, level), {10'b0, 44'(hpa >> 12), 2'b0, flags});
  endfunction

  function paddr_t g_pte_addr(paddr_t g_root, paddr_t gpa, int level);
    paddr_t level_table = g_root;
    for (int i = 3; i > level; i--) begin
      bit [63:0] pte = read_now(g_slot(level_table, gpa, i));
      if (!pte[0] || pte[3:1] != 3'b000) return '0;
      level_table = paddr_t'({pte[53:10], 12'b0});
    end
    return g_slot(level_table, gpa, level);
  endfunction

  // Host address of a GPA through the G-stage as it is now, 0 if unmapped
  function paddr_t g_host(paddr_t g_root, paddr_t gpa);
    paddr_t level_table = g_root;
    if (g_root == '0) return gpa;
    for (int i = 3; i >= 0; i--) begin
      bit [63:0] pte = read_now(g_slot(level_table, gpa, i));
      bit [43:0] ppn = pte[53:10];
      if (!pte[0]) return '0;
      if (pte[3:1] != 3'b000) begin
        bit [43:0] low_mask = (44'd1 << (9 * i)) - 1;
        ppn = (ppn & ~low_mask) | (44'(gpa >> 12) & low_mask);
        return {ppn, gpa[11:0]};
      end
      level_table = paddr_t'({pte[53:10], 12'b0});
    end
    return '0;
  endfunction

  // A host page for a guest page table, with a fresh GPA mapped to it by a
  // 4 KiB G-stage leaf. Under hgatp Bare the GPA is the host address.
  function paddr_t alloc_guest_table(paddr_t g_root, output paddr_t gpa);
    paddr_t host = alloc_table();
    if (g_root == '0) begin
      gpa = host;
      return host;
    end
    gpa = next_guest_table;
    next_guest_table += 56'h1000;
    map_g(g_root, gpa, host, 0, PteV | PteR | PteW | PteU | PteA | PteD);
    return host;
  endfunction

  // -------------------------------------------------------------------------
  // VS-stage tables, built in guest physical memory
  // -------------------------------------------------------------------------
  function void map_vs(paddr_t vs_root_gpa, paddr_t g_root, vaddr_t va, paddr_t gpa, int level,
                       bit [7:0] flags, bit sv39 = 0);
    paddr_t table_gpa = vs_root_gpa;
    int     top       = sv39 ? 2 : 3;
    for (int i = top; i > level; i--) begin
      paddr_t    slot = g_host(g_root, table_gpa + 56'(va[12 + 9 * i +: 9]) * 8);
      bit [63:0] pte;
      if (slot == '0) $fatal(1, "map_vs: VS table GPA %h has no G-stage mapping", table_gpa);
      pte = read_now(slot);
      if (!pte[0]) begin
        paddr_t next_gpa;
        void'(alloc_guest_table(g_root, next_gpa));
        pte = {10'b0, 44'(next_gpa >> 12), 2'b0, PteV};
        write(slot, pte);
      end else if (pte[3:1] != 3'b000) begin
        $fatal(1, "map_vs: VA %h crosses a leaf at level %0d", va, i);
      end
      table_gpa = paddr_t'({pte[53:10], 12'b0});
    end
    begin
      paddr_t slot = g_host(g_root, table_gpa + 56'(va[12 + 9 * level +: 9]) * 8);
      if (slot == '0) $fatal(1, "map_vs: VS table GPA %h has no G-stage mapping", table_gpa);
      write(slot, {10'b0, 44'(gpa >> 12), 2'b0, flags});
    end
  endfunction

  function paddr_t vs_pte_addr(paddr_t vs_root_gpa, paddr_t g_root, vaddr_t va, int level,
                               bit sv39 = 0);
    paddr_t table_gpa = vs_root_gpa;
    int     top       = sv39 ? 2 : 3;
    for (int i = top; i > level; i--) begin
      paddr_t    slot = g_host(g_root, table_gpa + 56'(va[12 + 9 * i +: 9]) * 8);
      bit [63:0] pte;
      if (slot == '0) return '0;
      pte = read_now(slot);
      if (!pte[0] || pte[3:1] != 3'b000) return '0;
      table_gpa = paddr_t'({pte[53:10], 12'b0});
    end
    return g_host(g_root, table_gpa + 56'(va[12 + 9 * level +: 9]) * 8);
  endfunction
endclass

// ---------------------------------------------------------------------------
// Reference model of translation, both stages
// ---------------------------------------------------------------------------
localparam int unsigned RefMaxReads = 24;
localparam int unsigned RefMaxGpas  = 5;
localparam int unsigned RefMaxUpdates = 8;

typedef struct {
  cause_e    cause;
  paddr_t    pa;
  bit [63:0] gpa;          // guest-page faults only
  bit        implicit;
  bit        at_port;      // decided without a lookup, answered at T+2
  bit        virt;
  bit        global_page;
  int        level;        // page of the cached translation, -1 when none
  int        vs_level;     // VS-stage leaf, -1 for vsatp Bare
  int        g_level;      // G-stage leaf of the final GPA, -1 for hgatp Bare
  paddr_t    addrs [RefMaxReads];
  int        naddr;
  // GPAs the G-stage translated, with the level of the leaf that mapped each
  paddr_t    gpas [RefMaxGpas];
  int        gpa_levels [RefMaxGpas];
  int        ngpa;
  // PTEs that need A (and D when upd_d) before this outcome, in walk order
  paddr_t    upd_addrs [RefMaxUpdates];
  bit        upd_d [RefMaxUpdates];
  int        nupd;
  // G-stage reads that translate a VS-stage leaf's table page for its write
  paddr_t    write_addrs [4];
  int        nwrite;
} ref_result_t;

function automatic cause_e ref_page_fault(access_e access);
  if (access == AccFetch) return CauseFetchPage;
  if (access inside {AccStore, AccAmo, AccHsv}) return CauseStorePage;
  return CauseLoadPage;
endfunction

function automatic cause_e ref_access_fault(access_e access);
  if (access == AccFetch) return CauseFetchAccess;
  if (access inside {AccStore, AccAmo, AccHsv}) return CauseStoreAccess;
  return CauseLoadAccess;
endfunction

function automatic cause_e ref_guest_fault(access_e access);
  if (access == AccFetch) return CauseFetchGuestPage;
  if (access inside {AccStore, AccAmo, AccHsv}) return CauseStoreGuestPage;
  return CauseLoadGuestPage;
endfunction

function automatic bit ref_is_write(access_e access);
  return access inside {AccStore, AccAmo, AccHsv};
endfunction

// R, W and X of a leaf for one access; HLVX reads with execute permission
function automatic bit ref_type_ok(bit r, bit w, bit x, access_e access, bit mxr);
  if (access == AccFetch || access == AccHlvx) return x;
  if (ref_is_write(access)) return w;
  return r || (mxr && x);
endfunction

// Checks common to both stages on one PTE: 0 = non-leaf to follow,
// 1 = leaf, -1 = fault
function automatic int ref_pte_kind(bit [63:0] pte, int level);
  bit r = pte[1];
  bit w = pte[2];
  bit x = pte[3];
  if (!pte[0] || (!r && w) || pte[63:54] != '0) return -1;
  if (!r && !x) begin
    if (level == 0 || pte[7] || pte[6] || pte[4]) return -1;
    return 0;
  end
  if (level > 0 && (pte[10 +: 27] & ((27'd1 << (9 * level)) - 1)) != 0) return -1;
  return 1;
endfunction

function automatic void ref_note_update(inout ref_result_t res, input paddr_t addr, input bit set_d);
  if (res.nupd < RefMaxUpdates) begin
    res.upd_addrs[res.nupd] = addr;
    res.upd_d[res.nupd]     = set_d;
  end
  res.nupd++;
endfunction

function automatic void ref_read(tb_memory mem, paddr_t addr, int unsigned ver,
                                 inout ref_result_t res, output bit [63:0] pte,
                                 output bit error);
  if (res.naddr < RefMaxReads) res.addrs[res.naddr] = addr;
  res.naddr++;
  error = mem.error_at.exists({addr[55:3], 3'b0});
  pte   = mem.read_at(addr, ver);
endfunction

// G-stage translation of one GPA. An implicit access reads a VS-stage
// table page. Returns 0 on a fault, with the cause, gpa and implicit set.
function automatic bit ref_g_stage(tb_memory mem, core_req_t req, csr_t csr, int unsigned ver,
                                   paddr_t gpa, bit implicit, inout ref_result_t res,
                                   output paddr_t hpa, output int g_level, input bit ad = 0);
  paddr_t level_table = paddr_t'({csr.hgatp_ppn[43:2], 2'b00, 12'b0});
  hpa     = '0;
  g_level = -1;
  if (gpa[55:50] != '0) begin
    res.cause    = ref_guest_fault(req.access);
    res.gpa      = 64'(gpa);
    res.implicit = implicit;
    return 0;
  end
  for (int i = 3; i >= 0; i--) begin
    paddr_t    addr = tb_memory::g_slot(level_table, gpa, i);
    bit [63:0] pte;
    bit        error;
    int        kind;
    bit        ok;
    ref_read(mem, addr, ver, res, pte, error);
    if (error) begin
      res.cause = ref_access_fault(req.access);
      return 0;
    end
    kind = ref_pte_kind(pte, i);
    if (kind == 0) begin
      level_table = paddr_t'({pte[53:10], 12'b0});
      continue;
    end
    ok = kind == 1 && pte[4];
    if (ok && implicit) ok = pte[1] || (csr.mstatus_mxr && pte[3]);
    if (ok && !implicit) ok = ref_type_ok(pte[1], pte[2], pte[3], req.access, csr.mstatus_mxr);
    if (ok && (!pte[6] || (!implicit && ref_is_write(req.access) && !pte[7]))) begin
      if (ad) ref_note_update(res, addr, !implicit && ref_is_write(req.access));
      else ok = 0;
    end
    if (!ok) begin
      res.cause    = ref_guest_fault(req.access);
      res.gpa      = 64'(gpa);
      res.implicit = implicit;
      return 0;
    end
    begin
      bit [43:0] ppn      = pte[53:10];
      bit [43:0] low_mask = (44'd1 << (9 * i)) - 1;
      ppn     = (ppn & ~low_mask) | (44'(gpa >> 12) & low_mask);
      hpa     = {ppn, gpa[11:0]};
      g_level = i;
    end
    if (res.ngpa < RefMaxGpas) begin
      res.gpas[res.ngpa]       = gpa;
      res.gpa_levels[res.ngpa] = i;
    end
    res.ngpa++;
    return 1;
  end
  res.cause    = ref_guest_fault(req.access);
  res.gpa      = 64'(gpa);
  res.implicit = implicit;
  return 0;
endfunction

// Before a VS leaf is updated, its table page is translated at the G-stage
// for a store. Its reads are listed apart, because the walk that answers
// reads the same PTEs again. Returns 0 on the guest-page fault.
function automatic bit ref_g_write(tb_memory mem, core_req_t req, csr_t csr, int unsigned ver,
                                   paddr_t pte_gpa, inout ref_result_t res);
  paddr_t level_table = paddr_t'({csr.hgatp_ppn[43:2], 2'b00, 12'b0});
  for (int i = 3; i >= 0; i--) begin
    paddr_t    addr = tb_memory::g_slot(level_table, pte_gpa, i);
    bit [63:0] pte  = mem.read_at(addr, ver);
    int        kind = ref_pte_kind(pte, i);
    if (res.nwrite < 4) res.write_addrs[res.nwrite] = addr;
    res.nwrite++;
    if (kind == 0) begin
      level_table = paddr_t'({pte[53:10], 12'b0});
      continue;
    end
    if (kind == 1 && pte[4] && pte[2]) begin
      if (!pte[6] || !pte[7]) ref_note_update(res, addr, 1);
      return 1;
    end
    break;
  end
  res.cause    = ref_guest_fault(req.access);
  res.gpa      = 64'(pte_gpa);
  res.implicit = 1;
  return 0;
endfunction

// Address translation as the privileged specification gives it, with the
// page tables of version ver. With ad set, CTRL.AD_HARDWARE is on: a clear A
// or D that the access needs is listed for update instead of faulting.
function automatic ref_result_t ref_translate(tb_memory mem, core_req_t req, csr_t csr,
                                              int unsigned ver, bit ad = 0);
  ref_result_t res;
  bit [3:0]    mode;
  bit          g_on;
  bit          sum;
  bit          mxr;
  int          top;
  paddr_t      table_addr;
  paddr_t      gpa;
  paddr_t      pte_gpa;
  bit          vs_denied = 0;
  bit          need_ad;
  int          nupd_vs;
  res.cause       = CauseNone;
  res.pa          = '0;
  res.gpa         = '0;
  res.implicit    = 0;
  res.at_port     = 0;
  res.virt        = req.virt && req.priv != PrivM;
  res.global_page = 0;
  res.level       = -1;
  res.vs_level    = -1;
  res.g_level     = -1;
  res.naddr       = 0;
  res.ngpa        = 0;
  res.nupd        = 0;
  res.nwrite      = 0;

  // decided at the port
  mode = res.virt ? csr.vsatp_mode : csr.satp_mode;
  g_on = res.virt && csr.hgatp_mode == HgatpSv48x4;
  if (req.priv != PrivM &&
      (!(mode inside {SatpBare, SatpSv39, SatpSv48}) ||
       (res.virt && !(csr.hgatp_mode inside {SatpBare, HgatpSv48x4})))) begin
    res.at_port = 1;
    res.cause   = ref_page_fault(req.access);
    return res;
  end
  if (req.priv == PrivM || (mode == SatpBare && !g_on)) begin
    res.at_port = 1;
    if (req.va[63:56] != '0) res.cause = ref_access_fault(req.access);
    else res.pa = req.va[55:0];
    return res;
  end
  if ((mode == SatpSv39 && !(req.va[63:38] == '0 || req.va[63:38] == '1)) ||
      (mode == SatpSv48 && !(req.va[63:47] == '0 || req.va[63:47] == '1))) begin
    res.at_port = 1;
    res.cause   = ref_page_fault(req.access);
    return res;
  end
  if (mode == SatpBare && req.va[63:50] != '0) begin
    res.at_port = 1;
    res.cause   = ref_guest_fault(req.access);
    res.gpa     = req.va;
    return res;
  end

  // G-stage alone under vsatp Bare
  if (mode == SatpBare) begin
    paddr_t hpa;
    int     g_level;
    if (!ref_g_stage(mem, req, csr, ver, paddr_t'(req.va), 0, res, hpa, g_level, ad)) return res;
    res.pa      = hpa;
    res.g_level = g_level;
    res.level   = g_level > 2 ? 2 : g_level;
    return res;
  end

  // single stage or VS-stage
  sum        = res.virt ? csr.vsstatus_sum : csr.mstatus_sum;
  mxr        = res.virt ? (csr.vsstatus_mxr || csr.mstatus_mxr) : csr.mstatus_mxr;
  top        = mode == SatpSv39 ? 2 : 3;
  table_addr = paddr_t'({res.virt ? csr.vsatp_ppn : csr.satp_ppn, 12'b0});
  for (int i = top; i >= 0; i--) begin
    paddr_t    addr = table_addr + 56'(req.va[12 + 9 * i +: 9]) * 8;
    bit [63:0] pte;
    bit        error;
    int        kind;
    bit        ok;
    if (g_on) begin
      paddr_t hpa;
      int     g_level;
      pte_gpa = addr;
      if (!ref_g_stage(mem, req, csr, ver, addr, 1, res, hpa, g_level, ad)) return res;
      addr = hpa;
    end
    ref_read(mem, addr, ver, res, pte, error);
    if (error) begin
      res.cause = ref_access_fault(req.access);
      return res;
    end
    res.global_page |= pte[5];
    kind = ref_pte_kind(pte, i);
    if (kind < 0) begin
      res.cause = ref_page_fault(req.access);
      return res;
    end
    if (kind == 0) begin
      table_addr = paddr_t'({pte[53:10], 12'b0});
      continue;
    end

    // leaf of the single stage or VS-stage
    res.vs_level = res.virt ? i : -1;
    res.level    = i;
    need_ad      = !pte[6] || (ref_is_write(req.access) && !pte[7]);
    if (need_ad && !ad) begin
      res.cause = ref_page_fault(req.access);
      return res;
    end
    ok = ref_type_ok(pte[1], pte[2], pte[3], req.access, mxr);
    if (req.priv == PrivU && !pte[4]) ok = 0;
    if (req.priv == PrivS && pte[4] && (req.access == AccFetch || !sum)) ok = 0;
    vs_denied = !ok;
    // a refused leaf that needs an update ends the walk there, unwritten
    if (need_ad && !ok) begin
      res.cause = ref_page_fault(req.access);
      return res;
    end
    if (need_ad) begin
      if (g_on && !ref_g_write(mem, req, csr, ver, pte_gpa, res)) return res;
      ref_note_update(res, addr, ref_is_write(req.access));
    end
    begin
      bit [43:0] ppn      = pte[53:10];
      bit [43:0] low_mask = (44'd1 << (9 * i)) - 1;
      ppn = (ppn & ~low_mask) | (44'(req.va[55:12]) & low_mask);
      gpa = {ppn, req.va[11:0]};
    end
    break;
  end
  if (res.level < 0) begin
    res.cause = ref_page_fault(req.access);
    return res;
  end

  // Final GPA through the G-stage. A walk serves every access to its page,
  // so it reads the G-stage PTEs even when this access fails the VS-stage
  // check, and that page fault comes first.
  if (g_on) begin
    paddr_t hpa;
    int     g_level;
    bit     g_ok;
    nupd_vs = res.nupd;
    g_ok    = ref_g_stage(mem, req, csr, ver, gpa, 0, res, hpa, g_level, ad);
    if (vs_denied) begin
      res.nupd     = nupd_vs;
      res.cause    = ref_page_fault(req.access);
      res.gpa      = '0;
      res.implicit = 0;
      return res;
    end
    if (!g_ok) return res;
    res.pa      = hpa;
    res.g_level = g_level;
    if (g_level < res.level) res.level = g_level;
  end else if (vs_denied) begin
    res.cause = ref_page_fault(req.access);
    return res;
  end else begin
    res.pa = gpa;
  end
  if (res.virt && res.level > 2) res.level = 2;
  return res;
endfunction

// Single-stage name kept for older callers
function automatic ref_result_t ref_walk(tb_memory mem, core_req_t req, csr_t csr,
                                         int unsigned ver, bit ad = 0);
  return ref_translate(mem, req, csr, ver, ad);
endfunction

// Size names of a result, for coverage reports
function automatic string ref_size_name(int level, bit bare);
  if (bare) return "Bare";
  case (level)
    0:       return "4K";
    1:       return "2M";
    2:       return "1G";
    default: return "512G";
  endcase
endfunction

// ---------------------------------------------------------------------------
// One guest address space: a VS-stage table in guest physical memory (or
// vsatp Bare) over an Sv48x4 G-stage table (or hgatp Bare), with pages of
// every size pair and pages built to fault
// ---------------------------------------------------------------------------
class tb_guest_space;
  tb_memory    mem;
  string       name;
  bit [3:0]    vs_mode;
  bit          g_on;
  paddr_t      g_root;
  paddr_t      vs_root_gpa;
  asid_t       asid;
  vmid_t       vmid;
  vaddr_t      va_base;
  paddr_t      gpa_base;
  int          regions;

  // pages that translate, with their GPA and the level of each stage's leaf
  page_t       pages [$];
  paddr_t      page_gpa [$];
  int          page_vs_level [$];
  int          page_g_level [$];
  page_t       fault_pages [$];
  string       fault_names [$];
  // what a test on this space is built to reach
  bit          want_combo [string];
  bit          want_cause [cause_e];
  bit          want_implicit;

  function new(tb_memory mem, string name, bit [3:0] vs_mode, bit g_on, asid_t asid,
               vmid_t vmid, vaddr_t va_base, paddr_t gpa_base);
    this.mem      = mem;
    this.name     = name;
    this.vs_mode  = vs_mode;
    this.g_on     = g_on;
    this.asid     = asid;
    this.vmid     = vmid;
    this.va_base  = va_base;
    this.gpa_base = gpa_base;
    g_root        = g_on ? mem.alloc_g_root() : '0;
    vs_root_gpa   = '0;
    if (vs_mode != SatpBare) void'(mem.alloc_guest_table(g_root, vs_root_gpa));
  endfunction

  function csr_t with_csr(csr_t csr);
    csr.vsatp_mode = vs_mode;
    csr.vsatp_asid = asid;
    csr.vsatp_ppn  = ppn_t'(vs_root_gpa >> 12);
    csr.hgatp_mode = g_on ? HgatpSv48x4 : SatpBare;
    csr.hgatp_vmid = vmid;
    csr.hgatp_ppn  = ppn_t'(g_root >> 12);
    return csr;
  endfunction

  static function paddr_t level_size(int level);
    return 56'd1 << (12 + 9 * level);
  endfunction

  // A fresh 1 GiB VA window and GPA window, 2 GiB apart so that no two share
  // a VS-stage or G-stage table below the root levels
  function void new_region(output vaddr_t va, output paddr_t gpa);
    gpa = gpa_base + paddr_t'(regions) * 56'h8000_0000;
    va  = vs_mode == SatpBare ? vaddr_t'(gpa) : va_base + vaddr_t'(regions) * 64'h8000_0000;
    regions++;
  endfunction

  function paddr_t random_hpa(int level);
    paddr_t hpa = paddr_t'({$urandom_range(32'h3fff, 32'h0100), 30'h0}) |
                  paddr_t'({$urandom_range(32'h3ffff), 12'h000});
    return hpa & ~(level_size(level) - 1);
  endfunction

  function bit [7:0] vs_flags();
    bit [7:0] flags = PteV | PteR | PteW | PteX | PteA | PteD;
    if ($urandom_range(1)) flags |= PteU;
    if ($urandom_range(9) == 0) flags |= PteG;
    return flags;
  endfunction

  // Pages of one size pair; -1 stands for a Bare stage. Each page is the
  // part of the VS-stage page that one G-stage leaf maps.
  function void add_combo(int vs_level, int g_level, int count);
    int     vs_size  = vs_level < 0 ? 2 : vs_level;
    int     g_size   = g_level < 0 ? 2 : g_level;
    int     combined = vs_size < g_size ? vs_size : g_size;
    vaddr_t va;
    paddr_t gpa;
    want_combo[{ref_size_name(vs_level, vs_level < 0), " x ",
                ref_size_name(g_level, g_level < 0)}] = 1;
    for (int n = 0; n < count; n++) begin
      paddr_t offset;
      paddr_t page_gpa_now;
      if (n == 0 || combined == vs_size) begin
        new_region(va, gpa);
        if (vs_level >= 0)
          mem.map_vs(vs_root_gpa, g_root, va, gpa, vs_level, vs_flags(), vs_mode == SatpSv39);
      end
      offset = combined == vs_size ? '0 :
               (paddr_t'(n * 3 + 1) * level_size(combined)) & (level_size(vs_size) - 1);
      page_gpa_now = gpa + offset;
      if (g_on)
        mem.map_g(g_root, page_gpa_now & ~(level_size(g_size) - 1), random_hpa(g_size), g_size,
                  PteV | PteR | PteW | PteX | PteU | PteA | PteD);
      pages.push_back('{va + vaddr_t'(offset), combined});
      page_gpa.push_back(page_gpa_now);
      page_vs_level.push_back(vs_level);
      page_g_level.push_back(g_level);
    end
  endfunction

  function void add_fault(string what, vaddr_t va);
    fault_pages.push_back('{va, 0});
    fault_names.push_back(what);
  endfunction

  // One 4 KiB page in its own region, mapped at both stages, for a fault
  function void fault_region(output vaddr_t va, output paddr_t gpa, input bit [7:0] vs_fl,
                             input bit [7:0] g_fl, input bit map_g_leaf = 1);
    new_region(va, gpa);
    if (vs_mode != SatpBare) mem.map_vs(vs_root_gpa, g_root, va, gpa, 0, vs_fl, vs_mode == SatpSv39);
    if (g_on && map_g_leaf) mem.map_g(g_root, gpa, random_hpa(0), 0, g_fl);
  endfunction

  // Pages that fault at each stage, and the causes they are built to reach
  function void add_faults();
    bit [7:0] vs_ok = PteV | PteR | PteW | PteX | PteU | PteA | PteD;
    bit [7:0] g_ok  = PteV | PteR | PteW | PteX | PteU | PteA | PteD;
    vaddr_t   va;
    paddr_t   gpa;
    int       top = vs_mode == SatpSv39 ? 2 : 3;

    if (vs_mode != SatpBare) begin
      fault_region(va, gpa, vs_ok & ~PteV, g_ok);
      add_fault("VS leaf invalid", va);
      fault_region(va, gpa, vs_ok & ~PteA, g_ok);
      add_fault("VS leaf A clear", va);
      fault_region(va, gpa, vs_ok, g_ok);
      begin
        paddr_t slot = mem.vs_pte_addr(vs_root_gpa, g_root, va, 1, vs_mode == SatpSv39);
        mem.write(slot, mem.read_now(slot) | 64'(PteA));
      end
      add_fault("VS non-leaf with A", va);
      want_cause[CauseFetchPage] = 1;
      want_cause[CauseLoadPage]  = 1;
      want_cause[CauseStorePage] = 1;
    end

    if (g_on) begin
      fault_region(va, gpa, vs_ok, g_ok & ~PteU);
      add_fault("G leaf U clear", va);
      fault_region(va, gpa, vs_ok, PteV | PteR | PteX | PteU | PteA | PteD);
      add_fault("G leaf without W", va);
      fault_region(va, gpa, vs_ok, g_ok, 0);
      add_fault("G leaf missing", va);
      want_cause[CauseFetchGuestPage] = 1;
      want_cause[CauseLoadGuestPage]  = 1;
      want_cause[CauseStoreGuestPage] = 1;
    end

    if (g_on && vs_mode != SatpBare) begin
      // final GPA wider than Sv48x4
      new_region(va, gpa);
      mem.map_vs(vs_root_gpa, g_root, va, gpa | (56'd1 << 50), 0, vs_ok, vs_mode == SatpSv39);
      add_fault("GPA above bit 49", va);

      // G-stage leaf of the VS leaf table page loses U: implicit fault
      fault_region(va, gpa, vs_ok, g_ok);
      begin
        paddr_t    slot = mem.vs_pte_addr(vs_root_gpa, g_root, va, 1, vs_mode == SatpSv39);
        paddr_t    table_gpa = paddr_t'({mem.read_now(slot)[53:10], 12'b0});
        paddr_t    g_slot = mem.g_pte_addr(g_root, table_gpa, 0);
        mem.write(g_slot, mem.read_now(g_slot) & ~64'(PteU));
      end
      add_fault("G leaf of a VS table page without U", va);

      // a VS non-leaf pointing above the Sv48x4 range: implicit fault
      fault_region(va, gpa, vs_ok, g_ok);
      begin
        paddr_t slot = mem.vs_pte_addr(vs_root_gpa, g_root, va, 1, vs_mode == SatpSv39);
        mem.write(slot, {10'b0, 44'((56'd1 << 50) >> 12), 2'b0, PteV});
      end
      add_fault("VS table above bit 49", va);
      want_implicit = 1;
    end

    // an AXI error on the last PTE read of the walk
    if (g_on || vs_mode != SatpBare) begin
      fault_region(va, gpa, vs_ok, g_ok);
      if (g_on) mem.error_at[mem.g_pte_addr(g_root, gpa, 0)] = 1;
      else mem.error_at[mem.vs_pte_addr(vs_root_gpa, g_root, va, 0, vs_mode == SatpSv39)] = 1;
      add_fault("AXI error on the last PTE", va);
      want_cause[CauseFetchAccess] = 1;
      want_cause[CauseLoadAccess]  = 1;
      want_cause[CauseStoreAccess] = 1;
    end
  endfunction

  // Every size pair this space can reach, and its faults
  function void build(int count = 2);
    if (vs_mode == SatpBare && !g_on) begin
      // translated at the port, so any VA below 2^56 is a page
      for (int i = 0; i < 4; i++) begin
        vaddr_t va;
        paddr_t gpa;
        new_region(va, gpa);
        pages.push_back('{va, 0});
        page_gpa.push_back(gpa);
        page_vs_level.push_back(-1);
        page_g_level.push_back(-1);
      end
      want_combo["Bare x Bare"] = 1;
      return;
    end
    for (int v = (vs_mode == SatpBare ? -1 : 0); v <= (vs_mode == SatpBare ? -1 : 2); v++)
      for (int g = (g_on ? 0 : -1); g <= (g_on ? 2 : -1); g++)
        add_combo(v, g, count);
    add_faults();
  endfunction
endclass

// ---------------------------------------------------------------------------
// Acknowledged fences, as the reference model needs them
// ---------------------------------------------------------------------------
typedef struct {
  int unsigned accept_version;
  longint      ack_cycle;
  access_e     access;
  bit          virt;       // the fence ran with V = 1
  bit          rs1_zero;
  bit          rs2_zero;
  vaddr_t      va;
  bit [15:0]   asid;       // rs2
  vmid_t       vmid;       // hgatp VMID of the fencing core
} fence_record_t;

// A 512 GiB leaf is ordered by a fence at any address of its page.
function automatic bit fence_page_hit(vaddr_t a, vaddr_t b, int level, int top_bit);
  int shift = 12 + 9 * (level > 3 ? 3 : (level < 0 ? 0 : level));
  return ((a ^ b) & ((64'd1 << (top_bit + 1)) - 1)) >> shift == 0;
endfunction

// Does an acknowledged fence remove this translation? We claim only what the
// privileged specification requires, because removing more is legal. An
// address fence removes every translation built from a leaf that maps its
// address, so a guest translation is matched by its VS-stage leaf, whatever
// the size of the G-stage leaf below it.
function automatic bit fence_covers(fence_record_t f, core_req_t req, csr_t csr,
                                    ref_result_t res);
  bit        page_hit;
  bit [15:0] asid;
  access_e   kind = f.access;
  // SFENCE.VMA and SINVAL.VMA run with V = 1 act as HFENCE.VVMA and HINVAL.VVMA
  if (f.virt && kind == AccSfenceVma) kind = AccHfenceVvma;
  if (f.virt && kind == AccSinvalVma) kind = AccHinvalVvma;
  case (kind)
    AccSfenceVma, AccSinvalVma: begin
      if (res.virt) return 0;
      page_hit = fence_page_hit(f.va, req.va, res.level, 47);
      asid     = csr.satp_asid;
    end
    AccHfenceVvma, AccHinvalVvma: begin
      // only the VS-stage part, so not a guest translation under vsatp Bare
      if (!res.virt || res.vs_level < 0 || csr.hgatp_vmid != f.vmid) return 0;
      page_hit = fence_page_hit(f.va, req.va, res.vs_level, 47);
      asid     = csr.vsatp_asid;
    end
    AccHfenceGvma, AccHinvalGvma: begin
      bit gpa_hit = 0;
      if (!res.virt || csr.hgatp_mode != HgatpSv48x4) return 0;
      if (!f.rs2_zero && vmid_t'(f.asid) != csr.hgatp_vmid) return 0;
      if (f.rs1_zero) return 1;
      // rs1 holds the GPA shifted right by two
      for (int i = 0; i < res.ngpa && i < RefMaxGpas; i++)
        if (fence_page_hit(f.va << 2, 64'(res.gpas[i]), res.gpa_levels[i], 49)) gpa_hit = 1;
      return gpa_hit;
    end
    default: return 0;
  endcase
  if (f.rs1_zero && f.rs2_zero) return 1;
  if (f.rs1_zero) return !res.global_page && f.asid == asid;
  if (f.rs2_zero) return page_hit;
  return page_hit && !res.global_page && f.asid == asid;
endfunction

// ---------------------------------------------------------------------------
// Latency histogram per path
// ---------------------------------------------------------------------------
class tb_histogram;
  int unsigned counts [path_e][int];

  function void add(path_e path, int latency);
    counts[path][latency]++;
  endfunction

  function void print(string title);
    $display("latency histogram (%s)", title);
    foreach (counts[p]) begin
      string       line;
      int          total = 0;
      int unsigned per_latency [int];
      line        = "";
      per_latency = counts[p];
      foreach (per_latency[lat]) begin
        line = {line, $sformatf(" %0d:%0d", lat, per_latency[lat])};
        total += per_latency[lat];
      end
      $display("  %s n=%0d:%s", path_name(p), total, line);
    end
  endfunction

  function int count(path_e path);
    int          total = 0;
    int unsigned per_latency [int];
    if (!counts.exists(path)) return 0;
    per_latency = counts[path];
    foreach (per_latency[lat]) total += per_latency[lat];
    return total;
  endfunction

  static function string path_name(path_e path);
    case (path)
      PathHit:   return "L1 or shadow hit";
      PathL2:    return "L2 hit";
      PathWalk:  return "walk";
      default:   return "fence";
    endcase
  endfunction
endclass
