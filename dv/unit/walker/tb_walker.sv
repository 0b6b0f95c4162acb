// Walker step unit against a reference step written from the privileged spec
module tb_walker;
  import gdt_pkg::*;

  localparam int unsigned MaxCycles = 80000;

  // PTE kinds the generator draws from
  typedef enum int {
    KindPointer,
    KindLeaf,
    KindInvalid,
    KindWriteOnly,
    KindReserved,
    KindPointerAdu,
    KindPointerLast,
    KindMisaligned,
    KindNoAccessed,
    KindNoDirty,
    KindBusError,
    KindNoUser,
    KindNoRead,
    KindWide,
    KindNoWrite,
    NumKinds
  } pte_kind_e;

  // Where the PTE sits in the walk
  typedef enum int {
    StageSingle,
    StageVsBareG,
    StageVsNested,
    StageGTable,
    StageGFinal,
    StageGWrite,   // G-stage leaf of a VS leaf's table page, for its update
    NumStages
  } stage_e;

  typedef struct {
    ctx_id_t     ctx;
    bit          walk_end;
    walk_end_t   result;
    walk_state_t next;
    bit          gleaf;
    vpn_t        gleaf_page;
    int          gleaf_level;
    bit          fill;        // walk-cache entry read by the step
    wc_entry_t   fill_entry;
    bit          atomic;
    logic [63:0] pte_old;
    logic [63:0] pte_new;
    string       want;        // outcome a directed step was written for
    bit          ad_on;
    stage_e      stage;
    pte_kind_e   kind;
    int          level;
    bit          sv39;
  } expect_t;

  logic                  clk;
  logic                  rst_n;

  logic                  step_valid;
  ctx_id_t               step_ctx;
  logic     [XLEN-1:0]   step_pte;
  logic                  step_error;
  walk_state_t           step_state;
  walk_info_t            step_info;

  logic                  done_valid;
  ctx_id_t               done_ctx;
  logic                  done_end;
  walk_state_t           done_state;
  walk_end_t             done_result;
  logic                  done_gleaf_valid;
  vpn_t                  done_gleaf_page;
  logic [LevelWidth-1:0] done_gleaf_level;
  logic                  done_fill_valid;
  wc_entry_t             done_fill;
  logic                  done_atomic;
  logic     [XLEN-1:0]   done_pte;
  logic     [     1:0]   done_pte_new;
  logic     [XLEN-1:0]   done_swap;

  gdt_walker dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .step_valid_i      (step_valid),
      .step_ctx_i        (step_ctx),
      .step_pte_i        (step_pte),
      .step_error_i      (step_error),
      .step_state_i      (step_state),
      .step_info_i       (step_info),
      .done_valid_o      (done_valid),
      .done_ctx_o        (done_ctx),
      .done_end_o        (done_end),
      .done_state_o      (done_state),
      .done_result_o     (done_result),
      .done_gleaf_valid_o(done_gleaf_valid),
      .done_gleaf_page_o (done_gleaf_page),
      .done_gleaf_level_o(done_gleaf_level),
      .done_fill_valid_o (done_fill_valid),
      .done_fill_o       (done_fill),
      .done_atomic_o     (done_atomic),
      .done_pte_o        (done_pte),
      .done_pte_new_o    (done_pte_new)
  );

  // the swap value the scheduler builds from the PTE and its new A and D
  assign done_swap = {done_pte[XLEN-1:8], done_pte_new, done_pte[5:0]};

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Reference step
  // ---------------------------------------------------------------------------
  function automatic longint unsigned pages_of(int level);
    return 64'd1 << (9 * level);
  endfunction

  function automatic longint unsigned sv48x4_root_slot(longint unsigned g_root,
                                                       longint unsigned gpa);
    return (g_root >> 2 << 2) * 4096 + ((gpa >> 39) & 2047) * 8;
  endfunction

  // A requester that the leaves allow waits for the update (the checks
  // that come before it in the privileged specification)
  function automatic bit requester_allowed(ad_kind_e kind, perm_t p, gperm_t gp, bit vs_bare,
                                           walk_info_t info);
    bit fetch;
    bit write;
    bit exec;
    fetch = info.access == AccFetch;
    write = info.access inside {AccStore, AccAmo, AccHsv};
    exec  = fetch || info.access == AccHlvx;
    if (kind == AdTable) return 1;
    if (!vs_bare) begin
      if (info.priv == PrivU ? !p.u : (p.u && (!info.sum || fetch))) return 0;
      if (exec ? !p.x : write ? !p.w : !(p.r || (info.mxr && p.x))) return 0;
    end
    if (kind == AdGLeaf && (exec ? !gp.x : write ? !gp.w : !(gp.r || (info.g_mxr && gp.x))))
      return 0;
    return 1;
  endfunction

  function automatic expect_t reference(ctx_id_t ctx, logic [63:0] pte, bit bus_error,
                                        walk_state_t st, walk_info_t info);
    expect_t         e;
    bit              leaf;
    bit              bad;
    bit              g_stage;
    bit              two_stage;
    int              level;
    longint unsigned ppn;
    longint unsigned va_page;
    longint unsigned gpa_page;
    longint unsigned page;
    longint unsigned table_addr;
    int              entry_lvl;
    int              vs_lvl;
    bit              need_d;
    bit              ad_missing;
    ad_kind_e        ad_kind;
    perm_t           leaf_perm;

    e            = '{default: '0};
    e.stage      = StageSingle;
    e.kind       = KindPointer;
    e.ctx        = ctx;
    e.next       = st;
    e.next.write_ok = 0;
    e.result     = '0;
    e.result.cause = CauseNone;
    ppn          = pte[53:10];
    leaf         = pte[1] || pte[3];
    g_stage      = st.g_stage;
    two_stage    = info.virt && info.g_mode == HgatpSv48x4;
    level        = g_stage ? st.g_level : st.vs_level;
    va_page      = info.vpn;
    gpa_page     = st.gpa >> 12;

    // a fault in the final translation, or in that of a VS leaf's table
    // page for its update, reports the VS-stage leaf
    if (g_stage && (st.g_final || st.g_write)) begin
      e.result.perm    = st.vs_perm;
      e.result.perm.a  = 1;
      e.result.vs_bare = info.mode == SatpBare;
    end
    if (bus_error) begin
      e.walk_end     = 1;
      e.result.fault = 1;
      e.result.cause = CauseLoadAccess;
      return e;
    end

    bad = !pte[0] || (pte[2] && !pte[1]) || pte[63:54] != 0;
    ad_missing = 0;
    need_d = 0;
    if (leaf) begin
      if (ppn % pages_of(level) != 0) bad = 1;
      need_d     = st.g_write || (info.needs_d && (!g_stage || st.g_final));
      ad_missing = !pte[6] || (need_d && !pte[7]);
      if (ad_missing && !info.ad) bad = 1;
      // every G-stage access is a user access, table reads are loads and the
      // write to a VS leaf is a store
      if (g_stage && !pte[4]) bad = 1;
      if (g_stage && st.g_write && !pte[2]) bad = 1;
      if (g_stage && !st.g_final && !st.g_write && !(pte[1] || (info.g_mxr && pte[3]))) bad = 1;
    end else begin
      if (level == 0 || pte[7] || pte[6] || pte[4]) bad = 1;
    end
    if (bad) begin
      e.walk_end     = 1;
      e.result.fault = 1;
      e.result.cause = g_stage ? CauseLoadGuestPage : CauseLoadPage;
      if (g_stage) begin
        e.result.implicit = !st.g_final;
        e.result.gpa      = st.gpa;
      end
      return e;
    end

    // a leaf that needs A or D under hardware update
    leaf_perm = '{r: pte[1], w: pte[2], x: pte[3], u: pte[4], a: pte[6], d: pte[7]};
    if (leaf && ad_missing) begin
      ad_kind = (g_stage && !st.g_final && !st.g_write) ? AdTable :
                (g_stage && st.g_final) ? AdGLeaf : AdVsLeaf;
      if (g_stage && !st.g_write) begin
        e.gleaf       = 1;
        e.gleaf_page  = vpn_t'(gpa_page);
        e.gleaf_level = level;
      end
      if (info.commit && requester_allowed(ad_kind, g_stage ? st.vs_perm : leaf_perm,
                                           '{r: pte[1], w: pte[2], x: pte[3]},
                                           g_stage && info.mode == SatpBare, info)) begin
        if (!g_stage && two_stage && !st.write_ok) begin
          e.next.g_stage = 1;
          e.next.g_final = 0;
          e.next.g_write = 1;
          e.next.g_level = 3;
          e.next.addr    = sv48x4_root_slot(info.g_root_ppn, st.gpa);
          e.next.vs_perm = leaf_perm;
          return e;
        end
        // the G leaf is recorded when it is read again after its update
        e.gleaf   = 0;
        e.atomic  = 1;
        e.pte_old = pte;
        e.pte_new = pte | 64'h40 | (need_d ? 64'h80 : 64'h0);
        return e;
      end
      e.walk_end       = 1;
      e.result.update  = 1;
      e.result.ad_kind = ad_kind;
      page             = ppn + (g_stage ? gpa_page : va_page) % pages_of(level);
      if (g_stage && st.g_final) begin
        entry_lvl        = (st.vs_level < level) ? st.vs_level : level;
        vs_lvl           = (info.mode == SatpBare) ? entry_lvl : st.vs_level;
        e.result.huge_leaf = vs_lvl == 3;
        if (entry_lvl > 2) entry_lvl = 2;
        e.result.level   = level_e'(entry_lvl);
        e.result.vs_level = level_e'((vs_lvl > 2) ? 2 : vs_lvl);
        e.result.ppn     = page >> (9 * entry_lvl) << (9 * entry_lvl);
        e.result.perm.d  = st.vs_perm.d && pte[7];
        e.result.gperm   = '{r: pte[1], w: pte[2], x: pte[3]};
        e.result.g       = st.any_global;
        e.result.gpa     = st.gpa;
      end else if (!g_stage) begin
        e.result.huge_leaf = level == 3;
        entry_lvl        = (level > 2) ? 2 : level;
        e.result.level   = level_e'(entry_lvl);
        e.result.vs_level = level_e'(entry_lvl);
        e.result.ppn     = page >> (9 * entry_lvl) << (9 * entry_lvl);
        e.result.perm    = leaf_perm;
        e.result.perm.a  = 1;
        e.result.gperm   = info.virt ? 3'b111 : 3'b000;
        e.result.g       = st.any_global || pte[5];
        e.result.gpa     = info.virt ? page * 4096 : 0;
      end
      return e;
    end

    if (g_stage) begin
      if (!leaf) begin
        // the final page's G-stage pointers go to the G cache
        e.fill               = st.g_final;
        e.fill_entry.kind    = WcG;
        e.fill_entry.level   = level;
        e.fill_entry.page    = vpn_t'(gpa_page >> (9 * level) << (9 * level));
        e.fill_entry.virt    = 1;
        e.fill_entry.ppn     = ppn;
        e.next.g_level = level - 1;
        e.next.addr    = ppn * 4096 + ((gpa_page >> (9 * (level - 1))) & 511) * 8;
        return e;
      end
      page          = ppn + gpa_page % pages_of(level);
      // the table page allows the write: read the VS leaf again
      if (st.g_write) begin
        e.next.g_stage  = 0;
        e.next.g_write  = 0;
        e.next.write_ok = 1;
        e.next.addr     = page * 4096 + st.gpa % 4096;
        return e;
      end
      e.gleaf       = 1;
      e.gleaf_page  = vpn_t'(gpa_page);
      e.gleaf_level = level;
      if (!st.g_final) begin
        // a table page goes to the GPA cache
        e.fill               = 1;
        e.fill_entry.kind    = WcGpa;
        e.fill_entry.level   = level;
        e.fill_entry.page    = vpn_t'(gpa_page);
        e.fill_entry.virt    = 1;
        e.fill_entry.ppn     = page;
        e.fill_entry.gperm   = '{r: pte[1], w: pte[2], x: pte[3]};
        e.next.g_stage = 0;
        e.next.addr    = page * 4096 + st.gpa % 4096;
        return e;
      end
      // a guest entry is the smaller of the two leaves, and keeps the size of
      // its VS-stage leaf for fences (the G-stage leaf's under vsatp Bare)
      entry_lvl              = (st.vs_level < level) ? st.vs_level : level;
      vs_lvl                 = (info.mode == SatpBare) ? entry_lvl : st.vs_level;
      e.result.huge_leaf     = vs_lvl == 3;
      if (entry_lvl > 2) entry_lvl = 2;
      e.walk_end             = 1;
      e.result.level         = level_e'(entry_lvl);
      e.result.vs_level      = level_e'((vs_lvl > 2) ? 2 : vs_lvl);
      e.result.ppn           = page >> (9 * entry_lvl) << (9 * entry_lvl);
      e.result.perm          = st.vs_perm;
      e.result.perm.a        = 1;
      e.result.perm.d        = st.vs_perm.d && pte[7];
      e.result.gperm         = '{r: pte[1], w: pte[2], x: pte[3]};
      e.result.vs_bare       = info.mode == SatpBare;
      e.result.g             = st.any_global;
      e.result.gpa           = st.gpa;
      return e;
    end

    if (!leaf) begin
      table_addr               = ppn * 4096 + ((va_page >> (9 * (level - 1))) & 511) * 8;
      e.next.vs_level     = level - 1;
      e.next.any_global   = st.any_global || pte[5];
      e.next.addr         = table_addr;
      if (two_stage) begin
        if (table_addr >> 50 != 0) begin
          e.walk_end        = 1;
          e.result.fault    = 1;
          e.result.cause    = CauseLoadGuestPage;
          e.result.implicit = 1;
          e.result.gpa      = table_addr;
          return e;
        end
        e.next.g_stage = 1;
        e.next.g_final = 0;
        e.next.g_level = 3;
        e.next.gpa     = table_addr;
        e.next.addr    = sv48x4_root_slot(info.g_root_ppn, table_addr);
      end
      e.fill             = 1;
      e.fill_entry.kind  = WcVs;
      e.fill_entry.level = level;
      e.fill_entry.page  = vpn_t'(va_page >> (9 * level) << (9 * level));
      e.fill_entry.g     = st.any_global || pte[5];
      e.fill_entry.ppn   = ppn;
      return e;
    end

    page = ppn + va_page % pages_of(level);
    if (two_stage) begin
      if (page >> 38 != 0) begin
        e.walk_end     = 1;
        e.result.fault = 1;
        e.result.cause = CauseLoadGuestPage;
        e.result.gpa   = page * 4096;
        e.result.perm  = '{r: pte[1], w: pte[2], x: pte[3], u: pte[4], a: pte[6], d: pte[7]};
        return e;
      end
      e.next.g_stage    = 1;
      e.next.g_final    = 1;
      e.next.g_level    = 3;
      e.next.gpa        = page * 4096;
      e.next.addr       = sv48x4_root_slot(info.g_root_ppn, page * 4096);
      e.next.any_global = st.any_global || pte[5];
      e.next.vs_perm    = '{r: pte[1], w: pte[2], x: pte[3], u: pte[4], a: pte[6], d: pte[7]};
      return e;
    end
    e.result.huge_leaf = level == 3;
    entry_lvl        = (level > 2) ? 2 : level;
    e.walk_end       = 1;
    e.result.level   = level_e'(entry_lvl);
    e.result.vs_level = level_e'(entry_lvl);
    e.result.ppn     = page >> (9 * entry_lvl) << (9 * entry_lvl);
    e.result.perm    = '{r: pte[1], w: pte[2], x: pte[3], u: pte[4], a: pte[6], d: pte[7]};
    e.result.gperm   = info.virt ? 3'b111 : 3'b000;
    e.result.g       = st.any_global || pte[5];
    e.result.gpa     = info.virt ? page * 4096 : 0;
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // PTE generator
  // ---------------------------------------------------------------------------
  function automatic logic [43:0] random_ppn(bit narrow);
    logic [43:0] ppn;
    ppn = {$urandom(), $urandom()};
    if (narrow) ppn[43:38] = '0;
    return ppn;
  endfunction

  function automatic logic [43:0] aligned_ppn(int level, bit narrow);
    logic [43:0] ppn;
    ppn = random_ppn(narrow);
    for (int i = 0; i < 9 * level; i++) ppn[i] = 1'b0;
    return ppn;
  endfunction

  // A clean PTE of the given kind: V set, reserved bits clear, and for a
  // leaf A set, D set when needed, U set at the G-stage and the PPN aligned
  // to the level. Then the one flaw of the kind.
  function automatic logic [63:0] make_pte(pte_kind_e kind, int level, bit needs_d, stage_e stage);
    logic [63:0] pte;
    logic [ 2:0] rwx;
    bit          narrow;
    bit          g_stage;
    narrow   = (stage == StageVsNested);
    g_stage  = stage inside {StageGTable, StageGFinal, StageGWrite};
    pte      = '0;
    pte[0]   = 1'b1;
    pte[5]   = $urandom_range(0, 1);
    pte[9:8] = $urandom_range(0, 3);
    do rwx = $urandom_range(1, 7); while (rwx[1] && !rwx[0]);
    if (stage == StageGTable) rwx[0] = 1'b1;
    if (stage == StageGWrite) rwx[1:0] = 2'b11;
    case (kind)
      KindPointer, KindPointerAdu, KindPointerLast: begin
        pte[53:10] = random_ppn(narrow);
        if (kind == KindPointerAdu) begin
          case ($urandom_range(0, 2))
            0: pte[4] = 1'b1;
            1: pte[6] = 1'b1;
            default: pte[7] = 1'b1;
          endcase
        end
      end
      default: begin
        pte[3:1]   = {rwx[2], rwx[1], rwx[0]};
        pte[4]     = g_stage ? 1'b1 : 1'($urandom_range(0, 1));
        pte[6]     = 1'b1;
        pte[7]     = needs_d ? 1'b1 : 1'($urandom_range(0, 1));
        pte[53:10] = aligned_ppn(level, narrow);
      end
    endcase
    case (kind)
      KindInvalid:    pte[0] = 1'b0;
      KindWriteOnly: begin
        pte[1] = 1'b0;
        pte[2] = 1'b1;
      end
      KindReserved:   pte[$urandom_range(54, 63)] = 1'b1;
      KindMisaligned: pte[10+$urandom_range(0, 9*level-1)] = 1'b1;
      KindNoAccessed: pte[6] = 1'b0;
      KindNoDirty:    pte[7] = 1'b0;
      KindNoUser:     pte[4] = 1'b0;
      KindNoRead:     pte[3:1] = 3'b100;
      KindNoWrite:    pte[2] = 1'b0;
      KindWide: begin
        pte[53:48] = $urandom_range(1, 63);
        if (level > 0 && $urandom_range(0, 1)) pte[7:1] = '0;
      end
      default: ;
    endcase
    return pte;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------
  expect_t expected                                    [$];
  int      fault_seen [NumStages][NumKinds][4];
  int      leaf_count [NumStages][4];
  int      mode_count [2];
  int      ad_seen    [string];
  int      checked;
  int      cycle;

  function automatic bit kind_fits(pte_kind_e kind, stage_e stage, int level);
    bit g_stage;
    g_stage = stage inside {StageGTable, StageGFinal, StageGWrite};
    case (kind)
      KindPointer, KindPointerAdu, KindMisaligned: return level > 0;
      KindPointerLast: return level == 0;
      KindNoDirty:     return stage != StageGTable;
      KindNoUser:      return g_stage;
      KindNoRead:      return stage == StageGTable;
      KindWide:        return stage == StageVsNested;
      KindNoWrite:     return stage == StageGWrite;
      default:         return 1;
    endcase
  endfunction

  // The kinds that end a walk in a fault. Under hardware A/D update a clear
  // A or D is an update point instead.
  function automatic bit kind_faults(pte_kind_e kind, bit ad);
    if (ad && kind inside {KindNoAccessed, KindNoDirty}) return 0;
    return !(kind inside {KindPointer, KindLeaf});
  endfunction

  stage_e    pending_stage;
  pte_kind_e pending_kind;
  int        pending_level;
  bit        pending_sv39;
  string     pending_want;

  // A random step, or with the arguments given a directed one. want names
  // the outcome a directed step is written for, as the reference must see it.
  task automatic drive_one(int force_stage = -1, int force_kind = -1, int force_level = -1,
                           int force_ad = -1, int force_commit = -1, int force_access = -1,
                           int force_priv = -1, int force_sum = -1, int force_write_ok = -1,
                           bit vs_open = 0, logic [63:0] pte_set = '0,
                           logic [63:0] pte_clear = '0, string want = "");
    pte_kind_e   kind;
    stage_e      stage;
    int          level;
    bit          needs_d;
    walk_state_t st;
    walk_info_t  info;
    bit          sv39;
    logic [63:0] pte;

    access_e     access;
    bit          ad;
    bit          commit;

    stage = (force_stage >= 0) ? stage_e'(force_stage) : stage_e'($urandom_range(0, NumStages - 1));
    do begin
      kind  = (force_kind >= 0) ? pte_kind_e'(force_kind) : pte_kind_e'($urandom_range(0, NumKinds - 1));
      level = (force_level >= 0) ? force_level : $urandom_range(0, 3);
    end while (!kind_fits(kind, stage, level));
    sv39 = $urandom_range(0, 1);
    if (stage inside {StageSingle, StageVsBareG, StageVsNested} && sv39 && level == 3) sv39 = 0;
    if (stage == StageGWrite) sv39 = 0;
    needs_d = (kind == KindNoDirty) ? 1'b1 : 1'($urandom_range(0, 1));

    // the requester of a commit walk, whose need for D is the walk's
    ad     = (force_ad >= 0) ? 1'(force_ad) : $urandom_range(0, 2) == 0;
    ad     = ad || stage == StageGWrite;
    commit = (force_commit >= 0) ? 1'(force_commit) : ad && $urandom_range(0, 1);
    commit = ad && (commit || stage == StageGWrite);
    access = (force_access >= 0) ? access_e'(force_access) : access_e'($urandom_range(0, 6));
    if (commit && kind == KindNoDirty && force_access < 0) begin
      access = access_e'($urandom_range(0, 2) == 0 ? AccStore : $urandom_range(0, 1) ? AccAmo : AccHsv);
    end
    if (commit && stage != StageGWrite) needs_d = access inside {AccStore, AccAmo, AccHsv};

    info            = '0;
    info.vpn        = vpn_t'({$urandom(), $urandom()});
    info.virt       = stage != StageSingle;
    info.needs_d    = needs_d;
    info.mode       = sv39 ? SatpSv39 : SatpSv48;
    info.root_ppn   = random_ppn(0);
    info.g_mode     = (stage == StageVsBareG) ? SatpBare : HgatpSv48x4;
    info.g_root_ppn = random_ppn(0);
    info.g_mxr      = (kind == KindNoRead) ? 1'b0 : 1'($urandom_range(0, 1));
    if (stage == StageGFinal && $urandom_range(0, 3) == 0) info.mode = SatpBare;
    info.ad         = ad;
    info.commit     = commit;
    info.access     = access;
    info.priv       = (force_priv >= 0) ? priv_e'(force_priv) : ($urandom_range(0, 1) ? PrivS : PrivU);
    info.sum        = (force_sum >= 0) ? 1'(force_sum) : 1'($urandom_range(0, 1));
    info.mxr        = $urandom_range(0, 1);

    st            = '0;
    st.any_global = $urandom_range(0, 1);
    // the VS leaf kept for the final G-stage walk passed its own checks
    do st.vs_perm = perm_t'($urandom());
    while (!(st.vs_perm.r || st.vs_perm.x) || (st.vs_perm.w && !st.vs_perm.r));
    st.vs_perm.a  = 1'b1;
    if (vs_open) st.vs_perm = '1;
    st.addr       = pa_t'({$urandom(), $urandom()});
    if (stage inside {StageGTable, StageGFinal, StageGWrite}) begin
      st.g_stage  = 1'b1;
      st.g_final  = stage == StageGFinal;
      st.g_write  = stage == StageGWrite;
      st.g_level  = level;
      st.vs_level = $urandom_range(0, sv39 ? 2 : 3);
      st.gpa      = pa_t'({$urandom(), $urandom()}) & ((64'd1 << 50) - 1);
      if (st.g_final) st.gpa[11:0] = '0;
      else st.gpa[2:0] = '0;
      if (info.mode == SatpBare) begin
        st.vs_level = 3;
        st.vs_perm  = '1;
      end
    end else begin
      st.vs_level = level;
      // the VS PTE's guest physical address, for a nested leaf's update
      st.gpa      = pa_t'({$urandom(), $urandom()}) & ((64'd1 << 50) - 8);
      st.write_ok = stage == StageVsNested && commit &&
                    ((force_write_ok >= 0) ? 1'(force_write_ok) : $urandom_range(0, 2) == 0);
    end

    pte = make_pte(kind, level, needs_d || stage == StageGWrite, stage);
    // an execute-only page holds VS-stage tables under mstatus.MXR
    if (stage == StageGTable && info.g_mxr && (pte[1] || pte[3]) && kind != KindWriteOnly &&
        $urandom_range(0, 1)) begin
      pte[3:1] = 3'b100;
    end
    step_valid <= 1'b1;
    step_ctx   <= ctx_id_t'($urandom());
    step_error <= (kind == KindBusError);
    step_state <= st;
    pte = (pte | pte_set) & ~pte_clear;
    step_pte   <= pte;
    step_info  <= info;
    pending_want  <= want;
    pending_stage <= stage;
    pending_kind  <= kind;
    pending_level <= level;
    pending_sv39  <= sv39;
    if (want != "") @(posedge clk);
  endtask

  always @(posedge clk) begin
    if (rst_n && step_valid) begin
      expect_t e;
      e       = reference(step_ctx, step_pte, step_error, step_state, step_info);
      e.stage = pending_stage;
      e.kind  = pending_kind;
      e.level = pending_level;
      e.sv39  = pending_sv39;
      e.want  = pending_want;
      e.ad_on = step_info.ad;
      expected.push_back(e);
      ad_seen[outcome_name(e, step_state)]++;
      if (e.want != "" && e.want != outcome_name(e, step_state)) begin
        $error("directed %s %s level %0d: the reference sees %s, the step was written for %s",
               e.stage.name(), e.kind.name(), e.level, outcome_name(e, step_state), e.want);
      end
    end
  end

  function automatic string outcome_name(expect_t e, walk_state_t st);
    if (e.atomic) return "atomic";
    if (e.walk_end && e.result.fault) return "fault";
    if (e.walk_end && e.result.update) return e.result.ad_kind.name();
    if (e.walk_end) return "leaf";
    if (e.next.g_write && !st.g_write) return "write_start";
    if (e.next.write_ok) return "write_ok";
    return "next";
  endfunction

  function automatic bit same_end(walk_end_t got, walk_end_t exp);
    if (got.fault != exp.fault || got.cause != exp.cause) return 0;
    if (exp.fault) begin
      return got.implicit == exp.implicit && got.gpa == exp.gpa && got.perm == exp.perm &&
             got.vs_bare == exp.vs_bare;
    end
    return got == exp;
  endfunction

  always @(posedge clk) begin
    if (rst_n && done_valid) begin
      expect_t e;
      if (expected.size() == 0) begin
        $error("outcome with nothing expected");
      end else begin
        e = expected.pop_front();
        if (done_ctx != e.ctx || done_end != e.walk_end) begin
          $error("%s %s level %0d: ctx %0d end %0d, expected ctx %0d end %0d", e.stage.name(),
                 e.kind.name(), e.level, done_ctx, done_end, e.ctx, e.walk_end);
        end else if (e.walk_end && !same_end(done_result, e.result)) begin
          $error("%s %s level %0d: result %p, expected %p", e.stage.name(), e.kind.name(), e.level,
                 done_result, e.result);
        end else if (!e.walk_end && done_state != e.next) begin
          $error("%s %s level %0d: next state %p, expected %p", e.stage.name(), e.kind.name(),
                 e.level, done_state, e.next);
        end else if (done_atomic != e.atomic || (e.atomic && (done_pte != e.pte_old ||
                     done_swap != e.pte_new))) begin
          $error("%s %s level %0d: atomic %0d %h to %h, expected %0d %h to %h", e.stage.name(),
                 e.kind.name(), e.level, done_atomic, done_pte, done_swap, e.atomic, e.pte_old,
                 e.pte_new);
        end else if (done_fill_valid != e.fill || (e.fill && done_fill != e.fill_entry)) begin
          $error("%s %s level %0d: walk-cache entry %0d %p, expected %0d %p", e.stage.name(),
                 e.kind.name(), e.level, done_fill_valid, done_fill, e.fill, e.fill_entry);
        end else if (done_gleaf_valid != e.gleaf || (e.gleaf && (done_gleaf_page != e.gleaf_page ||
                     done_gleaf_level != e.gleaf_level))) begin
          $error("%s %s level %0d: G leaf %0d page %h level %0d, expected %0d %h %0d",
                 e.stage.name(), e.kind.name(), e.level, done_gleaf_valid, done_gleaf_page,
                 done_gleaf_level, e.gleaf, e.gleaf_page, e.gleaf_level);
        end else begin
          if (kind_faults(e.kind, e.ad_on) != (e.walk_end && e.result.fault)) begin
            $error("%s %s level %0d: the bench drew a fault kind that did not fault",
                   e.stage.name(), e.kind.name(), e.level);
          end
          if (e.walk_end && e.result.fault) fault_seen[e.stage][e.kind][e.level]++;
          if (e.walk_end && !e.result.fault) leaf_count[e.stage][e.level]++;
          if (e.stage inside {StageSingle, StageVsBareG, StageVsNested}) mode_count[e.sv39]++;
        end
        checked++;
      end
    end
  end

  localparam string OutcomeNames[9] = '{"atomic", "fault", "AdTable", "AdVsLeaf", "AdGLeaf", "leaf",
                                        "write_start", "write_ok", "next"};

  // One step per update point of hardware A/D update, each checked against
  // the reference and against the outcome it was written for
  localparam logic [63:0] BitR = 64'h2;
  localparam logic [63:0] BitW = 64'h4;
  localparam logic [63:0] BitX = 64'h8;
  localparam logic [63:0] BitU = 64'h10;

  task automatic directed_ad();
    // single stage: A clear, D clear for a store, refused, not a commit walk, A/D update off
    drive_one(StageSingle, KindNoAccessed, 0, 1, 1, AccLoad, PrivS, 1, -1, 0, BitR, 0, "atomic");
    drive_one(StageSingle, KindNoDirty, 1, 1, 1, AccStore, PrivU, -1, -1, 0, BitR | BitW | BitU, 0,
              "atomic");
    drive_one(StageSingle, KindNoAccessed, 0, 1, 1, AccStore, PrivS, 0, -1, 0, BitR | BitW | BitU, 0,
              "AdVsLeaf");
    drive_one(StageSingle, KindNoAccessed, 2, 1, 0, AccLoad, -1, -1, -1, 0, 0, 0, "AdVsLeaf");
    drive_one(StageSingle, KindNoDirty, 0, 1, 0, AccStore, -1, -1, -1, 0, 0, 0, "AdVsLeaf");
    drive_one(StageSingle, KindNoAccessed, 0, 0, 0, AccLoad, -1, -1, -1, 0, 0, 0, "fault");
    drive_one(StageSingle, KindNoDirty, 1, 0, 0, AccStore, -1, -1, -1, 0, 0, 0, "fault");
    // G-stage leaf of a VS-stage table page: A only, for every requester
    drive_one(StageGTable, KindNoAccessed, 0, 1, 1, AccFetch, PrivS, 0, -1, 0, 0, 0, "atomic");
    drive_one(StageGTable, KindNoAccessed, 1, 1, 0, AccLoad, -1, -1, -1, 0, 0, 0, "AdTable");
    drive_one(StageGTable, KindNoAccessed, 0, 0, 0, AccLoad, -1, -1, -1, 0, 0, 0, "fault");
    // G-stage leaf of the final GPA: allowed, refused at the G-stage, D for a store
    drive_one(StageGFinal, KindNoAccessed, 0, 1, 1, AccLoad, PrivU, -1, -1, 1, BitR, 0, "atomic");
    drive_one(StageGFinal, KindNoAccessed, 0, 1, 1, AccStore, PrivU, -1, -1, 1, 0, BitW, "AdGLeaf");
    drive_one(StageGFinal, KindNoDirty, 1, 1, 1, AccAmo, PrivU, -1, -1, 1, BitR | BitW, 0, "atomic");
    drive_one(StageGFinal, KindNoAccessed, 2, 1, 0, AccLoad, -1, -1, -1, 0, 0, 0, "AdGLeaf");
    // VS leaf of a nested walk: its table page is translated for a store first
    drive_one(StageVsNested, KindNoAccessed, 0, 1, 1, AccLoad, PrivS, 1, 0, 0, BitR, 0,
              "write_start");
    drive_one(StageVsNested, KindNoDirty, 1, 1, 1, AccHsv, PrivU, -1, 0, 0, BitR | BitW | BitU, 0,
              "write_start");
    drive_one(StageVsNested, KindNoDirty, 1, 1, 1, AccStore, PrivU, -1, 1, 0, BitR | BitW | BitU, 0,
              "atomic");
    drive_one(StageVsNested, KindNoAccessed, 0, 1, 1, AccFetch, PrivS, 1, 0, 0, BitX | BitU, 0,
              "AdVsLeaf");
    drive_one(StageVsNested, KindLeaf, 0, 1, 1, AccLoad, PrivU, -1, 1, 0, BitR | BitU, 0, "next");
    // the G-stage leaf of that table page: W clear, A or D clear, all set
    drive_one(StageGWrite, KindNoWrite, 0, 1, 1, AccStore, PrivU, -1, -1, 1, 0, 0, "fault");
    drive_one(StageGWrite, KindNoUser, 1, 1, 1, AccLoad, PrivU, -1, -1, 1, 0, 0, "fault");
    drive_one(StageGWrite, KindNoDirty, 0, 1, 1, AccLoad, PrivU, -1, -1, 1, 0, 0, "atomic");
    drive_one(StageGWrite, KindNoAccessed, 2, 1, 1, AccStore, PrivU, -1, -1, 1, 0, 0, "atomic");
    drive_one(StageGWrite, KindLeaf, 1, 1, 1, AccStore, PrivU, -1, -1, 1, 0, 0, "write_ok");
    drive_one(StageGWrite, KindPointer, 2, 1, 1, AccStore, PrivU, -1, -1, 1, 0, 0, "next");
    // hgatp Bare: the VS PTE address is host physical, so no G-stage write check
    drive_one(StageVsBareG, KindNoAccessed, 0, 1, 1, AccLoad, PrivU, -1, -1, 0, BitR | BitU, 0,
              "atomic");
    drive_one(StageVsBareG, KindNoDirty, 1, 1, 0, AccStore, -1, -1, -1, 0, 0, 0, "AdVsLeaf");
    step_valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Whole nested walks over page tables the bench builds
  // ---------------------------------------------------------------------------
  // The VS-stage tables live in the first 512 GiB of guest physical space,
  // each table page mapped by its own 4 KiB G-stage leaf, and the data
  // region lies above it, so the two never share a G-stage leaf.
  localparam longint GRootPpn = 64'h400;
  localparam longint GuestTableBase = 64'h1000;
  localparam logic [63:0] PtePointer = 64'h1;
  localparam logic [63:0] PteLeafRwxuad = 64'hdf;

  logic [63:0] host_mem      [longint];
  longint      next_host_table;
  longint      next_host_data;
  longint      next_guest_table;

  function automatic longint g_slot(longint table_ppn, longint gpa_page, int level);
    if (level == 3) return table_ppn * 4096 + ((gpa_page >> 27) & 2047) * 8;
    return table_ppn * 4096 + ((gpa_page >> (9 * level)) & 511) * 8;
  endfunction

  // A fresh host region for a leaf of the given level, aligned to its size
  function automatic longint host_region(int level);
    longint ppn;
    ppn            = (next_host_data + pages_of(level) - 1) / pages_of(level) * pages_of(level);
    next_host_data = ppn + pages_of(level);
    return ppn;
  endfunction

  // G-stage leaf at a level for a guest physical page, tables made on the way
  function automatic void g_map_leaf(longint gpa_page, int level, longint host_ppn,
                                     logic [63:0] flags);
    longint table_ppn;
    longint slot;
    table_ppn = GRootPpn;
    for (int l = 3; l > level; l--) begin
      slot = g_slot(table_ppn, gpa_page, l);
      if (!host_mem.exists(slot)) host_mem[slot] = (next_host_table++ << 10) | PtePointer;
      table_ppn = host_mem[slot][53:10];
    end
    host_mem[g_slot(table_ppn, gpa_page, level)] = (host_ppn << 10) | flags;
  endfunction

  // Host address of a guest physical address through the bench's G-stage
  // tables, -1 when nothing maps it
  function automatic longint g_host(longint gpa);
    longint      table_ppn;
    logic [63:0] pte;
    table_ppn = GRootPpn;
    for (int l = 3; l >= 0; l--) begin
      longint slot;
      slot = g_slot(table_ppn, gpa >> 12, l);
      if (!host_mem.exists(slot)) return -1;
      pte = host_mem[slot];
      if (pte[1] || pte[3]) return (pte[53:10] + (gpa >> 12) % pages_of(l)) * 4096 + gpa % 4096;
      table_ppn = pte[53:10];
    end
    return -1;
  endfunction

  function automatic longint new_guest_table();
    longint page;
    page = next_guest_table++;
    g_map_leaf(page, 0, next_host_table++, PteLeafRwxuad);
    return page;
  endfunction

  // VS-stage leaf at a level for a VPN, tables made on the way
  function automatic void vs_map_leaf(longint root, int top, vpn_t vpn, int level, longint gpa_ppn,
                                      logic [63:0] flags);
    longint table_page;
    longint host;
    table_page = root;
    for (int l = top; l > level; l--) begin
      host = g_host(table_page * 4096 + ((vpn >> (9 * l)) & 511) * 8);
      if (!host_mem.exists(host)) host_mem[host] = (new_guest_table() << 10) | PtePointer;
      table_page = host_mem[host][53:10];
    end
    host = g_host(table_page * 4096 + ((vpn >> (9 * level)) & 511) * 8);
    host_mem[host] = (gpa_ppn << 10) | flags;
  endfunction

  function automatic walk_state_t nested_start(walk_info_t info, int top);
    walk_state_t st;
    st          = '0;
    st.vs_perm  = '1;
    st.vs_level = top;
    st.g_stage  = 1'b1;
    st.g_level  = 3;
    st.g_final  = info.mode == SatpBare;
    st.gpa      = st.g_final ? pa_t'(longint'(info.vpn) * 4096) :
                  pa_t'(info.root_ppn * 4096 + ((info.vpn >> (9 * top)) & 511) * 8);
    st.addr     = pa_t'(g_slot(info.g_root_ppn >> 2 << 2, st.gpa >> 12, 3));
    return st;
  endfunction

  // One walk, step by step, each step also checked by the reference above
  task automatic nested_walk(walk_info_t info, int top, output walk_end_t result, output int reads);
    walk_state_t st;
    st     = nested_start(info, top);
    result = '0;
    for (reads = 1; reads <= NestedReadLimit; reads++) begin
      logic [63:0] pte;
      pte = host_mem.exists(st.addr) ? host_mem[st.addr] : '0;
      step_valid    <= 1'b1;
      step_ctx      <= ctx_id_t'(reads);
      step_error    <= 1'b0;
      step_state    <= st;
      step_pte      <= pte;
      step_info     <= info;
      pending_want  <= "";
      pending_stage <= !st.g_stage ? StageVsNested : st.g_final ? StageGFinal : StageGTable;
      pending_kind  <= (pte[1] || pte[3]) ? KindLeaf : KindPointer;
      pending_level <= st.g_stage ? st.g_level : st.vs_level;
      pending_sv39  <= info.mode == SatpSv39;
      @(posedge clk);
      step_valid <= 1'b0;
      @(negedge clk);
      if (done_end) begin
        result = done_result;
        return;
      end
      st = done_state;
    end
    $error("nested walk of VPN %h did not end in %0d reads", info.vpn, NestedReadLimit);
  endtask

  // A VS-stage leaf at vs_level over G-stage leaves at g_level (vs_level -1
  // for vsatp Bare). Each walk goes to a random page of the VS-stage leaf,
  // and the result must be the smaller of the two leaves with the VS-stage
  // leaf's size beside it.
  int leaf_walks;

  task automatic directed_vs_leaf(int vs_level, int g_level, int rounds);
    next_host_table  = GRootPpn + 4;
    next_host_data   = 64'h100_0000;
    next_guest_table = GuestTableBase;
    for (int round = 0; round < rounds; round++) begin
      walk_info_t  info;
      walk_end_t   result;
      int          reads;
      int          top;
      bit          bare;
      longint      region;
      longint      gpa_page;
      longint      host;
      logic [63:0] vs_flags;
      logic [63:0] g_flags;
      int          want_level;
      int          want_vs_level;
      bit          want_huge;

      host_mem.delete();
      bare = vs_level < 0;
      top  = (!bare && vs_level < 3 && round % 2) ? 2 : 3;
      info            = '0;
      info.virt       = 1'b1;
      info.mode       = bare ? SatpBare : (top == 2) ? SatpSv39 : SatpSv48;
      info.g_mode     = HgatpSv48x4;
      info.g_root_ppn = GRootPpn;
      info.root_ppn   = bare ? '0 : ppn_t'(new_guest_table());
      info.vpn        = vpn_t'({$urandom(), $urandom()});
      if (top == 2) info.vpn[37:26] = '0;
      else info.vpn[37:35] = '0;

      // the data region starts above the table region's 512 GiB
      vs_flags = PteLeafRwxuad;
      vs_flags[7] = $urandom_range(0, 1);
      vs_flags[5] = $urandom_range(0, 1);
      g_flags  = PteLeafRwxuad;
      g_flags[7] = $urandom_range(0, 1);
      g_flags[2] = $urandom_range(0, 1);
      if (bare) begin
        gpa_page = longint'(info.vpn);
      end else begin
        region   = longint'($urandom_range(1, 1023)) << 27;
        region  += longint'($urandom()) % (64'd1 << 27) >> (9 * vs_level) << (9 * vs_level);
        gpa_page = region + longint'(info.vpn) % pages_of(vs_level);
        vs_map_leaf(info.root_ppn, top, info.vpn, vs_level, region, vs_flags);
      end
      host = host_region(g_level);
      g_map_leaf(gpa_page >> (9 * g_level) << (9 * g_level), g_level, host, g_flags);

      nested_walk(info, top, result, reads);
      leaf_walks++;

      want_level    = bare ? g_level : (vs_level < g_level) ? vs_level : g_level;
      want_vs_level = bare ? g_level : vs_level;
      want_huge     = want_vs_level == 3;
      if (result.fault || result.update) begin
        $error("VS leaf %0d over G leaf %0d: fault %0d cause %0d update %0d", vs_level, g_level,
               result.fault, result.cause, result.update);
        continue;
      end
      if (result.level != level_e'((want_level > 2) ? 2 : want_level) ||
          result.vs_level != level_e'((want_vs_level > 2) ? 2 : want_vs_level) ||
          result.huge_leaf != want_huge) begin
        $error("VS leaf %0d over G leaf %0d: level %0d vs_level %0d huge %0d, expected %0d %0d %0d",
               vs_level, g_level, result.level, result.vs_level, result.huge_leaf, want_level,
               want_vs_level, want_huge);
      end
      if (want_level > 2) want_level = 2;
      if (longint'(result.ppn) != (host + gpa_page % pages_of(g_level)) >> (9 * want_level) <<
          (9 * want_level)) begin
        $error("VS leaf %0d over G leaf %0d: ppn %h, expected the page of host %h", vs_level,
               g_level, result.ppn, host + gpa_page % pages_of(g_level));
      end
      if (longint'(result.gpa) != gpa_page * 4096 || result.vs_bare != bare ||
          result.perm.d != ((bare || vs_flags[7]) && g_flags[7]) ||
          result.gperm != gperm_t'{r: g_flags[1], w: g_flags[2], x: g_flags[3]}) begin
        $error("VS leaf %0d over G leaf %0d: gpa %h vs_bare %0d d %0d gperm %b", vs_level, g_level,
               result.gpa, result.vs_bare, result.perm.d, result.gperm);
      end
      if (reads != (bare ? 4 - g_level : (top - vs_level + 1) * 5 + 4 - g_level)) begin
        $error("VS leaf %0d over G leaf %0d: %0d reads", vs_level, g_level, reads);
      end
    end
  endtask

  initial begin
    int    steps;
    string test_name;
    if (!$value$plusargs("STEPS=%d", steps)) steps = 40000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    rst_n      = 1'b0;
    step_valid = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (test_name == "vs_leaf") begin
      int vs_level;
      int g_level;
      if (!$value$plusargs("VS_LEVEL=%d", vs_level)) vs_level = 1;
      if (!$value$plusargs("G_LEVEL=%d", g_level)) g_level = 0;
      directed_vs_leaf(vs_level, g_level, 24);
      repeat (4) @(posedge clk);
      if (expected.size() != 0) $error("%0d steps never came back", expected.size());
      $display("%0d walks of a VS leaf at level %0d over G leaves at level %0d, %0d steps checked",
               leaf_walks, vs_level, g_level, checked);
      if (leaf_walks != 24) $error("%0d walks made", leaf_walks);
      $display("TEST PASSED");
      $finish;
    end
    if (test_name == "ad") begin
      for (int i = 0; i < 4; i++) begin
        directed_ad();
        @(posedge clk);
      end
      repeat (4) @(posedge clk);
      if (expected.size() != 0) $error("%0d steps never came back", expected.size());
      $display("checked %0d directed steps", checked);
      if (checked != 4 * 27) $error("%0d directed steps checked, expected %0d", checked, 4 * 27);
      $display("TEST PASSED");
      $finish;
    end
    for (int i = 0; i < steps; i++) begin
      if ($urandom_range(0, 3) == 0) step_valid <= 1'b0;
      else drive_one();
      @(posedge clk);
    end
    step_valid <= 1'b0;
    repeat (4) @(posedge clk);

    if (expected.size() != 0) $error("%0d steps never came back", expected.size());
    // every fault of each stage at every level it can occur at
    for (int s = 0; s < NumStages; s++) begin
      for (int k = 0; k < NumKinds; k++) begin
        for (int l = 0; l < 4; l++) begin
          if (kind_faults(pte_kind_e'(k), s == StageGWrite) &&
              kind_fits(pte_kind_e'(k), stage_e'(s), l) &&
              fault_seen[s][k][l] == 0) begin
            $error("%s never faulted on %s at level %0d", stage_e'(s), pte_kind_e'(k), l);
          end
        end
      end
    end
    for (int s = 0; s < NumStages; s++) begin
      if (s == StageVsNested || s == StageGTable || s == StageGWrite) continue;
      for (int l = 0; l < 4; l++) begin
        if (leaf_count[s][l] == 0) $error("%s: no good leaf at level %0d", stage_e'(s), l);
      end
    end
    if (mode_count[0] == 0 || mode_count[1] == 0) $error("Sv39 or Sv48 never stepped");
    foreach (ad_seen[name]) $display("outcome %s: %0d steps", name, ad_seen[name]);
    foreach (OutcomeNames[i]) begin
      if (!ad_seen.exists(OutcomeNames[i])) $error("no step had the outcome %s", OutcomeNames[i]);
    end
    $display("checked %0d steps, single-stage leaves by level %0d %0d %0d %0d, nested %0d %0d %0d %0d",
             checked, leaf_count[StageSingle][0], leaf_count[StageSingle][1],
             leaf_count[StageSingle][2], leaf_count[StageSingle][3], leaf_count[StageGFinal][0],
             leaf_count[StageGFinal][1], leaf_count[StageGFinal][2], leaf_count[StageGFinal][3]);
    if (checked < steps / 2) $error("only %0d steps checked", checked);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > MaxCycles) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

endmodule
