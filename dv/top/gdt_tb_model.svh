// Page-table memory, reference model of Sv48 translation, fence records and histograms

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

  function new();
    table_base  = 56'h0000_8000_0000;
    table_limit = 56'h0000_9000_0000;
    clear();
  endfunction

  function void clear();
    word.delete();
    history.delete();
    error_at.delete();
    version    = 0;
    next_table = table_base;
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

  // Map one page of the given level (0 = 4 KiB .. 3 = 512 GiB)
  function void map(paddr_t root, vaddr_t va, paddr_t pa, int level, bit [7:0] flags,
                    bit [9:0] high = '0);
    paddr_t level_table = root;
    for (int i = 3; i > level; i--) begin
      paddr_t   slot = level_table + 56'(va[12 + 9 * i +: 9]) * 8;
      bit [63:0] pte = read_now(slot);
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

  // Address of the PTE that maps va at the given level, 0 if the path ends
  // earlier
  function paddr_t pte_addr(paddr_t root, vaddr_t va, int level);
    paddr_t level_table = root;
    for (int i = 3; i > level; i--) begin
      bit [63:0] pte = read_now(level_table + 56'(va[12 + 9 * i +: 9]) * 8);
      if (!pte[0] || pte[3:1] != 3'b000) return '0;
      level_table = paddr_t'({pte[53:10], 12'b0});
    end
    return level_table + 56'(va[12 + 9 * level +: 9]) * 8;
  endfunction
endclass

// ---------------------------------------------------------------------------
// Reference model of Sv48 translation
// ---------------------------------------------------------------------------
typedef struct {
  cause_e cause;
  paddr_t pa;
  bit     global_page;
  int     level;
  paddr_t addrs [4];
  int     naddr;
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

function automatic bit ref_is_write(access_e access);
  return access inside {AccStore, AccAmo};
endfunction

function automatic ref_result_t ref_walk(tb_memory mem, core_req_t req, csr_t csr,
                                         int unsigned ver);
  ref_result_t res;
  paddr_t      level_table;
  bit          global_page;
  res.cause       = CauseNone;
  res.pa          = '0;
  res.global_page = 0;
  res.level       = 0;
  res.naddr       = 0;

  // no translation
  if (req.priv == PrivM || csr.satp_mode == SatpBare) begin
    if (req.va[63:56] != '0) res.cause = ref_access_fault(req.access);
    else res.pa = req.va[55:0];
    return res;
  end
  if (req.virt || req.access inside {AccHlv, AccHlvx, AccHsv} ||
      csr.satp_mode != SatpSv48) begin
    res.cause = ref_page_fault(req.access);
    return res;
  end
  if (req.va[63:47] != '0 && req.va[63:47] != '1) begin
    res.cause = ref_page_fault(req.access);
    return res;
  end

  level_table       = paddr_t'({csr.satp_ppn, 12'b0});
  global_page = 0;
  for (int i = 3; i >= 0; i--) begin
    paddr_t    addr = level_table + 56'(req.va[12 + 9 * i +: 9]) * 8;
    bit [63:0] pte;
    bit        r, w, x, u;
    res.addrs[res.naddr++] = addr;
    if (mem.error_at.exists(addr)) begin
      res.cause = ref_access_fault(req.access);
      return res;
    end
    pte = mem.read_at(addr, ver);
    r = pte[1];
    w = pte[2];
    x = pte[3];
    u = pte[4];
    global_page |= pte[5];
    if (!pte[0] || (!r && w) || pte[63:54] != '0) begin
      res.cause = ref_page_fault(req.access);
      return res;
    end
    if (!r && !x) begin
      if (i == 0 || pte[7] || pte[6] || u) begin
        res.cause = ref_page_fault(req.access);
        return res;
      end
      level_table = paddr_t'({pte[53:10], 12'b0});
      continue;
    end

    // leaf
    res.level       = i;
    res.global_page = global_page;
    if (i > 0 && (pte[10 +: 27] & ((44'd1 << (9 * i)) - 1)) != 0) begin
      res.cause = ref_page_fault(req.access);
      return res;
    end
    if (req.access == AccFetch) begin
      if (!x) res.cause = ref_page_fault(req.access);
    end else if (ref_is_write(req.access)) begin
      if (!w) res.cause = ref_page_fault(req.access);
    end else begin
      if (!(r || (csr.mstatus_mxr && x))) res.cause = ref_page_fault(req.access);
    end
    if (req.priv == PrivU && !u) res.cause = ref_page_fault(req.access);
    if (req.priv == PrivS && u && (req.access == AccFetch || !csr.mstatus_sum))
      res.cause = ref_page_fault(req.access);
    if (!pte[6] || (ref_is_write(req.access) && !pte[7]))
      res.cause = ref_page_fault(req.access);
    if (res.cause == CauseNone) begin
      bit [43:0] ppn = pte[53:10];
      bit [43:0] low_mask = (44'd1 << (9 * i)) - 1;
      ppn    = (ppn & ~low_mask) | (44'(req.va[47:12]) & low_mask);
      res.pa = {ppn, req.va[11:0]};
    end
    return res;
  end
  res.cause = ref_page_fault(req.access);
  return res;
endfunction

// ---------------------------------------------------------------------------
// Acknowledged fences, as the reference model needs them
// ---------------------------------------------------------------------------
typedef struct {
  int unsigned accept_version;
  longint      ack_cycle;
  bit          rs1_zero;
  bit          rs2_zero;
  vaddr_t      va;
  bit [15:0]   asid;
} fence_record_t;

function automatic bit fence_covers(fence_record_t f, vaddr_t va, bit [15:0] asid,
                                    bit global_page, int level);
  bit page_hit;
  int shift;
  shift    = 12 + 9 * (level > 2 ? 2 : level);
  page_hit = ((f.va[47:0] ^ va[47:0]) >> shift) == 0;
  if (f.rs1_zero && f.rs2_zero) return 1;
  if (f.rs1_zero) return !global_page && f.asid == asid;
  if (f.rs2_zero) return page_hit;
  return page_hit && !global_page && f.asid == asid;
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
