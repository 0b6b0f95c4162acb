// Gooding-TLB shared types, constants and configuration
package gdt_pkg;

  // ---------------------------------------------------------------------------
  // Fixed field widths
  // ---------------------------------------------------------------------------
  localparam int unsigned XLEN = 64;
  localparam int unsigned PaWidth = 56;
  localparam int unsigned PpnWidth = 44;
  // VA[49:12]. Sv48 copies bit 47 into 49:48, and a guest physical page of
  // Sv48x4 (or a guest VA under vsatp Bare) uses every bit.
  localparam int unsigned VpnWidth = 38;
  localparam int unsigned GpaWidth = 50;  // Sv48x4 guest physical address
  localparam int unsigned AsidWidth = 16;
  localparam int unsigned VmidWidth = 14;
  localparam int unsigned RobIdxWidth = 8;  // 128-entry ROB plus lap bit
  localparam int unsigned EpochWidth = 8;
  localparam int unsigned CoreIdWidth = 2;
  localparam int unsigned ClusterIdWidth = 4;
  localparam int unsigned PageOffWidth = 12;
  localparam int unsigned LevelWidth = 2;
  localparam int unsigned SetHashWidth = 8;

  // Structure limits, used to size fields that travel between units
  localparam int unsigned MaxCores = 4;
  localparam int unsigned MaxSlices = 4;
  localparam int unsigned MaxMissEntries = 8;
  localparam int unsigned MaxContexts = 8;
  localparam int unsigned MaxWays = 4;
  localparam int unsigned MaxLeaves = 10;
  localparam int unsigned MaxSwitches = MaxLeaves - 1;

  localparam int unsigned MissIdWidth = $clog2(MaxMissEntries);
  localparam int unsigned SliceIdWidth = $clog2(MaxSlices);
  localparam int unsigned CtxIdWidth = $clog2(MaxContexts);
  localparam int unsigned WayWidth = $clog2(MaxWays);
  localparam int unsigned LeafIdWidth = $clog2(MaxLeaves);
  localparam int unsigned NodeIdWidth = $clog2(MaxLeaves + MaxSwitches);

  // AXI5 master
  localparam int unsigned AxiIdWidth = 3;
  localparam int unsigned AxiAddrWidth = PaWidth;
  localparam int unsigned AxiDataWidth = 64;
  localparam int unsigned AxiUserWidth = 1;

  // APB4
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  // Fabric port
  localparam int unsigned FabricWidth = 64;

  // Tree ratio registers
  localparam int unsigned RatioWidth = 8;
  localparam int unsigned CountWidth = 4;

  typedef logic [RobIdxWidth-1:0] rob_idx_t;
  typedef logic [EpochWidth-1:0] epoch_t;
  typedef logic [VpnWidth-1:0] vpn_t;
  typedef logic [PpnWidth-1:0] ppn_t;
  typedef logic [PaWidth-1:0] pa_t;
  typedef logic [AsidWidth-1:0] asid_t;
  typedef logic [VmidWidth-1:0] vmid_t;
  typedef logic [CoreIdWidth-1:0] core_id_t;
  typedef logic [MissIdWidth-1:0] miss_id_t;
  typedef logic [SliceIdWidth-1:0] slice_id_t;
  typedef logic [CtxIdWidth-1:0] ctx_id_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [SetHashWidth-1:0] set_idx_t;
  typedef logic [LeafIdWidth-1:0] leaf_id_t;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // Tree table. Node numbers below MaxLeaves are leaves, the rest are
  // switches (node MaxLeaves + s is switch s). Switch 0 is the root, and its
  // parent port faces the shootdown engine. Ratios are the expected flits
  // per fence on each switch input, and loads are ceil(larger / smaller) for
  // the two inputs that meet at each output.
  typedef struct packed {
    logic [MaxSwitches-1:0][NodeIdWidth-1:0] left_node;
    logic [MaxSwitches-1:0][NodeIdWidth-1:0] right_node;
    logic [MaxSwitches-1:0][MaxLeaves-1:0]   left_leaves;
    logic [MaxSwitches-1:0][MaxLeaves-1:0]   right_leaves;
    logic [MaxSwitches-1:0][RatioWidth-1:0]  ratio_parent;
    logic [MaxSwitches-1:0][RatioWidth-1:0]  ratio_left;
    logic [MaxSwitches-1:0][RatioWidth-1:0]  ratio_right;
    logic [MaxSwitches-1:0][CountWidth-1:0]  load_parent_out;
    logic [MaxSwitches-1:0][CountWidth-1:0]  load_left_out;
    logic [MaxSwitches-1:0][CountWidth-1:0]  load_right_out;
    logic [MaxLeaves-1:0][3:0]               leaf_depth;
  } tree_table_t;

  typedef struct packed {
    int unsigned NumCores;
    int unsigned ItlbEntries;
    int unsigned DtlbEntries;
    int unsigned ShadowEntries;
    int unsigned MissEntries;
    int unsigned WaiterSlots;
    int unsigned NumSlices;
    int unsigned SliceSets;
    int unsigned SliceWays;
    int unsigned SliceBanks;
    int unsigned WalkContexts;
    int unsigned VsWalkCacheEntries;
    int unsigned GWalkCacheEntries;
    int unsigned GpaCacheEntries;
    int unsigned RobIdxBits;
    int unsigned EpochBits;
    int unsigned NumLeaves;
    int unsigned NumSwitches;
    tree_table_t Tree;
  } gdt_cfg_t;

  // Leaf numbering: cores first, then slices, the walker and the fabric port
  function automatic int unsigned leaf_slice(gdt_cfg_t cfg, int unsigned slice);
    return cfg.NumCores + slice;
  endfunction

  function automatic int unsigned leaf_walker(gdt_cfg_t cfg);
    return cfg.NumCores + cfg.NumSlices;
  endfunction

  function automatic int unsigned leaf_fabric(gdt_cfg_t cfg);
    return cfg.NumCores + cfg.NumSlices + 1;
  endfunction

  `include "gdt_tree_table.svh"

  localparam gdt_cfg_t ReleaseCfg = '{
    NumCores: 4,
    ItlbEntries: 48,
    DtlbEntries: 64,
    ShadowEntries: 16,
    MissEntries: 8,
    WaiterSlots: 16,
    NumSlices: 4,
    SliceSets: 256,
    SliceWays: 4,
    SliceBanks: 4,
    WalkContexts: 8,
    VsWalkCacheEntries: 32,
    GWalkCacheEntries: 32,
    GpaCacheEntries: 64,
    RobIdxBits: RobIdxWidth,
    EpochBits: EpochWidth,
    NumLeaves: 10,
    NumSwitches: 9,
    Tree: ReleaseTree
  };

  // Layout build: the release cluster with 16-entry ITLBs and DTLBs, so that
  // each core TLB fits a unit layout. Slices, walk caches and the tree are
  // full size.
  localparam gdt_cfg_t LayoutCfg = '{
    NumCores: 4,
    ItlbEntries: 16,
    DtlbEntries: 16,
    ShadowEntries: 16,
    MissEntries: 8,
    WaiterSlots: 16,
    NumSlices: 4,
    SliceSets: 256,
    SliceWays: 4,
    SliceBanks: 4,
    WalkContexts: 8,
    VsWalkCacheEntries: 32,
    GWalkCacheEntries: 32,
    GpaCacheEntries: 64,
    RobIdxBits: RobIdxWidth,
    EpochBits: EpochWidth,
    NumLeaves: 10,
    NumSwitches: 9,
    Tree: ReleaseTree
  };

  // Two cores, one eight-entry slice (two sets of four ways) and two walk
  // contexts, with five leaves and a tree table of its own
  localparam gdt_cfg_t FormalCfg = '{
    NumCores: 2,
    ItlbEntries: 4,
    DtlbEntries: 4,
    ShadowEntries: 4,
    MissEntries: 2,
    WaiterSlots: 4,
    NumSlices: 1,
    SliceSets: 2,
    SliceWays: 4,
    SliceBanks: 2,
    WalkContexts: 2,
    VsWalkCacheEntries: 4,
    GWalkCacheEntries: 4,
    GpaCacheEntries: 4,
    RobIdxBits: RobIdxWidth,
    EpochBits: EpochWidth,
    NumLeaves: 5,
    NumSwitches: 4,
    Tree: FormalTree
  };

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    AccFetch         = 4'd0,
    AccLoad          = 4'd1,
    AccStore         = 4'd2,
    AccAmo           = 4'd3,
    AccHlv           = 4'd4,
    AccHlvx          = 4'd5,
    AccHsv           = 4'd6,
    AccSfenceVma     = 4'd8,
    AccHfenceVvma    = 4'd9,
    AccHfenceGvma    = 4'd10,
    AccSinvalVma     = 4'd11,
    AccHinvalVvma    = 4'd12,
    AccHinvalGvma    = 4'd13,
    AccSfenceWInval  = 4'd14,
    AccSfenceInvalIr = 4'd15
  } access_e;

  typedef enum logic [1:0] {
    PrivU = 2'd0,
    PrivS = 2'd1,
    PrivM = 2'd3
  } priv_e;

  // RISC-V exception codes, so the core can raise the answer as it is
  typedef enum logic [4:0] {
    CauseNone           = 5'd0,
    CauseFetchAccess    = 5'd1,
    CauseLoadAccess     = 5'd5,
    CauseStoreAccess    = 5'd7,
    CauseFetchPage      = 5'd12,
    CauseLoadPage       = 5'd13,
    CauseStorePage      = 5'd15,
    CauseFetchGuestPage = 5'd20,
    CauseLoadGuestPage  = 5'd21,
    CauseStoreGuestPage = 5'd23
  } cause_e;

  typedef enum logic [1:0] {
    Level4K = 2'd0,
    Level2M = 2'd1,
    Level1G = 2'd2
  } level_e;

  // satp / vsatp / hgatp MODE values
  localparam logic [3:0] SatpBare = 4'd0;
  localparam logic [3:0] SatpSv39 = 4'd8;
  localparam logic [3:0] SatpSv48 = 4'd9;
  localparam logic [3:0] HgatpSv48x4 = 4'd9;

  // ---------------------------------------------------------------------------
  // Core port structs
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [XLEN-1:0] va;         // rs1 for fences
    access_e         access;
    priv_e           priv;       // effective privilege (MPRV already applied)
    logic            virt;       // effective V
    rob_idx_t        rob;
    logic            spec;
    asid_t           operand;    // rs2 for fences (ASID or VMID)
    logic            rs1_zero;
    logic            rs2_zero;
  } core_req_t;

  typedef struct packed {
    rob_idx_t         rob;
    logic             fence_ack;
    cause_e           cause;     // CauseNone when the translation succeeded
    pa_t              pa;
    logic [XLEN-1:0]  gpa;       // guest-page faults only
    logic             implicit;  // the guest-page fault hit a VS-stage page-table access
  } core_rsp_t;

  typedef struct packed {
    logic [3:0]    satp_mode;
    asid_t         satp_asid;
    ppn_t          satp_ppn;
    logic [3:0]    vsatp_mode;
    asid_t         vsatp_asid;
    ppn_t          vsatp_ppn;
    logic [3:0]    hgatp_mode;
    vmid_t         hgatp_vmid;
    ppn_t          hgatp_ppn;
    logic          mstatus_sum;
    logic          mstatus_mxr;
    logic          vsstatus_sum;
    logic          vsstatus_mxr;
  } csr_t;

  // ---------------------------------------------------------------------------
  // Translation entry, shared by L1, shadow, slice and walk results.
  // A guest entry combines both stages: its page is the smaller of the two,
  // perm holds the VS-stage leaf with D the AND of both stages' D, and
  // gperm the G-stage leaf. vs_level is the size of the VS-stage leaf, which
  // guest address fences compare by. It equals level for host entries and
  // for guest entries under vsatp Bare.
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic u;
    logic a;
    logic d;
  } perm_t;

  typedef struct packed {
    logic r;
    logic w;
    logic x;
  } gperm_t;

  typedef struct packed {
    vpn_t     vpn;        // bits below the page size are zero
    level_e   level;
    level_e   vs_level;
    logic     virt;       // guest translation (VS+G combined)
    asid_t    asid;
    vmid_t    vmid;
    logic     g;
    core_id_t core;       // owning core unless ASIDs are cluster-wide
    ppn_t     ppn;
    perm_t    perm;
    gperm_t   gperm;      // all set for hgatp Bare
    logic     vs_bare;    // vsatp Bare: no VS-stage permission check
  } tlb_entry_t;

  localparam int unsigned TlbEntryWidth = $bits(tlb_entry_t);

  // A slice way holds an entry in 128 bits. A is left out, because a cached
  // translation always has it set, and vsatp Bare takes the fourth code of
  // the VS-stage leaf size (slice_pack and slice_unpack).
  localparam logic [LevelWidth-1:0] SliceVsBare = 2'd3;

  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic u;
    logic d;
  } slice_perm_t;

  typedef struct packed {
    vpn_t                  vpn;
    level_e                level;
    logic [LevelWidth-1:0] vs_code;   // VS-stage leaf size, or SliceVsBare
    logic                  virt;
    asid_t                 asid;
    vmid_t                 vmid;
    logic                  g;
    core_id_t              core;
    ppn_t                  ppn;
    slice_perm_t           perm;
    gperm_t                gperm;
  } slice_entry_t;

  localparam int unsigned SliceEntryWidth = 128;

  // Context of a lookup. Entries match when vpn, context and level agree.
  typedef struct packed {
    logic     virt;
    asid_t    asid;
    vmid_t    vmid;
    core_id_t core;
  } tlb_ctx_t;

  // ---------------------------------------------------------------------------
  // Walk caches
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    WcVs  = 2'd0,   // VS-stage and single-stage non-leaf entries, tagged by VA
    WcG   = 2'd1,   // G-stage non-leaf entries, tagged by GPA
    WcGpa = 2'd2    // a guest page-table page, GPA to host page
  } wc_kind_e;

  // One walk-cache entry. A non-leaf entry holds the PTE read at level
  // (page keeps the VPN or GPA page bits that index that level and above,
  // the rest clear) and ppn is the table it points to, a GPA page for the
  // VS-stage of a nested walk. A GPA entry holds one 4 KiB guest page-table
  // page and its host PPN, with the G-stage leaf's R and X so that the
  // mstatus.MXR check can be made again at a hit.
  typedef struct packed {
    wc_kind_e              kind;
    logic [LevelWidth-1:0] level;
    vpn_t                  page;
    logic                  virt;
    asid_t                 asid;
    vmid_t                 vmid;
    logic                  g;
    core_id_t              core;
    ppn_t                  ppn;
    gperm_t                gperm;
  } wc_entry_t;

  localparam int unsigned WalkFills = 3;

  typedef struct packed {
    logic      [WalkFills-1:0] valid;
    wc_entry_t [WalkFills-1:0] entry;
  } wc_fills_t;

  // Walk-cache fill promoted by a core, with the epoch of its shadow entry
  typedef struct packed {
    wc_entry_t entry;
    epoch_t    epoch;
  } wc_fill_t;

  // Walk-cache tags. A table level indexes nine page bits, so a
  // non-leaf entry at a level keeps the page bits from nine times the level
  // up. A GPA entry is looked up by its whole 4 KiB page, and its level is
  // that of the G-stage leaf that mapped it, which fences by guest physical
  // address go by.
  localparam int unsigned WcIndexWidth = 9;

  // ---------------------------------------------------------------------------
  // Slice lookup, answer and promotion
  // ---------------------------------------------------------------------------
  typedef struct packed {
    slice_id_t slice;
    core_id_t  core;
    miss_id_t  miss;
    vpn_t      vpn;
    tlb_ctx_t  ctx;
  } slice_req_t;

  typedef struct packed {
    core_id_t   core;
    miss_id_t   miss;
    logic       hit;
    tlb_entry_t entry;
    set_idx_t   set;
    way_t       way;
    epoch_t     epoch;
  } slice_rsp_t;

  // Translation handed to the shadow buffer, with its owners per L1
  typedef struct packed {
    tlb_entry_t entry;
    logic       itlb_owner_valid;
    rob_idx_t   itlb_owner;
    logic       dtlb_owner_valid;
    rob_idx_t   dtlb_owner;
    logic       from_walk;   // else an L2 hit at (slice, set, way)
    slice_id_t  slice;       // source slice, where the miss's 4 KiB VPN looked up
    set_idx_t   set;
    way_t       way;
    epoch_t     epoch;
    wc_fills_t  fills;       // walk-cache entries of a walk, none for an L2 hit
  } shadow_ins_t;

  typedef enum logic [0:0] {
    PromoFill  = 1'b0,
    PromoTouch = 1'b1
  } promo_kind_e;

  typedef struct packed {
    slice_id_t   slice;
    core_id_t    core;
    promo_kind_e kind;
    tlb_entry_t  entry;    // fills
    set_idx_t    set;      // touches
    way_t        way;      // touches
    epoch_t      epoch;
  } promo_t;

  // ---------------------------------------------------------------------------
  // Walks
  // ---------------------------------------------------------------------------
  typedef struct packed {
    core_id_t  core;
    miss_id_t  miss;
    vpn_t      vpn;
    tlb_ctx_t  ctx;
    logic      shared_ids;
    logic      needs_d;     // part of the merge key
    logic [3:0] mode;       // satp or vsatp MODE
    ppn_t      root_ppn;    // satp or vsatp PPN
    logic [3:0] g_mode;     // hgatp MODE
    ppn_t      g_root_ppn;  // hgatp PPN
    logic      g_mxr;       // mstatus.MXR, for G-stage reads of VS-stage tables
    rob_idx_t  age;         // oldest live waiter minus retire pointer
    logic      nonspec;     // oldest waiter is at the ROB head or not speculative
    // A commit walk is requested for a waiter at the retire pointer, and it
    // may update A and D for that waiter's access, given here.
    logic      commit;
    access_e   access;
    priv_e     priv;
    logic      sum;
    logic      mxr;         // VS-stage MXR of the waiter
  } walk_req_t;

  // Where a walk stands between two PTE reads. The scheduler holds one per
  // context and the walker advances it by one PTE per step. A nested walk
  // translates each VS-stage table address through the G-stage before it
  // reads the VS-stage PTE, and the final GPA last.
  typedef struct packed {
    logic                  g_stage;     // the next read is a G-stage PTE
    logic                  g_final;     // the G-stage translates the final GPA
    logic [LevelWidth-1:0] vs_level;    // next VS-stage level, or the VS leaf's
    logic [LevelWidth-1:0] g_level;     // next G-stage level
    pa_t                   gpa;         // guest physical address under G-stage translation
    pa_t                   addr;        // host physical address of the next read
    logic                  any_global;
    perm_t                 vs_perm;     // VS-stage leaf, kept for the final G-stage walk
    // A commit walk that must update a VS-stage leaf first translates the
    // leaf's table page for a write (g_write), then reads the leaf again
    // (write_ok: that page allows the write and has A and D set).
    logic                  g_write;
    logic                  write_ok;
  } walk_state_t;

  // What a walk needs besides its state, fixed for its lifetime
  typedef struct packed {
    vpn_t       vpn;
    logic       virt;
    logic       needs_d;
    logic [3:0] mode;        // satp or vsatp MODE
    ppn_t       root_ppn;    // satp or vsatp PPN
    logic [3:0] g_mode;      // hgatp MODE, used when virt
    ppn_t       g_root_ppn;
    logic       g_mxr;
    logic       ad;          // CTRL.AD_HARDWARE when the walk was allocated
    logic       commit;      // may update A and D for the access below
    access_e    access;
    priv_e      priv;
    logic       sum;
    logic       mxr;
  } walk_info_t;

  // Where a walk found a PTE that needs A (and D). A table PTE is the
  // G-stage leaf of a VS-stage table page, which every waiter needs. A VS
  // leaf (or the G-stage leaf of its table page, read for the write) is
  // needed by waiters the VS-stage leaf allows, and a final G-stage leaf by
  // waiters both stages allow.
  typedef enum logic [1:0] {
    AdTable  = 2'd0,
    AdVsLeaf = 2'd1,
    AdGLeaf  = 2'd2
  } ad_kind_e;

  typedef enum logic [1:0] {
    AdNeeded     = 2'd0,   // the waiter waits for the update
    AdPageFault  = 2'd1,
    AdGuestFault = 2'd2    // guest-page fault with the GPA of the access
  } ad_verdict_e;

  // How a walk ended. ppn is the host page with the bits below the page
  // size clear. An update outcome (update set, fault clear) carries the
  // leaves found so far as for a translation, perm with A set, so the
  // waiters can be judged by ad_verdict. A fault in the G-stage translation
  // of the final page, or of a VS leaf's table page for its update, keeps
  // the VS-stage leaf in perm (A set) and vs_bare, and any other fault
  // leaves perm clear.
  typedef struct packed {
    logic   fault;
    cause_e cause;
    logic   implicit;
    pa_t    gpa;
    level_e level;
    level_e vs_level;         // VS-stage leaf of a guest walk, else level
    ppn_t   ppn;
    perm_t  perm;
    gperm_t gperm;
    logic   vs_bare;
    logic   g;
    logic     update;
    ad_kind_e ad_kind;
    logic     huge_leaf;      // 512 GiB leaf, never cached
  } walk_end_t;

  // A walk's cause is a kind only (CauseLoadPage, CauseLoadGuestPage or
  // CauseLoadAccess); the miss handler turns it into each waiter's own code.
  // gpa is the faulting guest physical address of a guest-page fault, and
  // for a guest translation the GPA of the walk's 4 KiB page, which a waiter
  // that fails the G-stage permission check reports.
  typedef struct packed {
    logic [MaxCores-1:0][MaxMissEntries-1:0] targets;
    logic       dropped;     // abandoned or restarted, repeat the lookup
    cause_e     cause;       // page or access fault of the walk itself
    logic       fault;
    logic       implicit;    // guest-page fault on a VS-stage page-table access
    pa_t        gpa;
    tlb_entry_t entry;
    wc_fills_t  fills;       // walk-cache entries to promote, none on a fault
    epoch_t     epoch;
    logic       update;      // stopped at a PTE that needs A or D, no translation
    ad_kind_e   ad_kind;
    logic       huge_leaf;        // from a 512 GiB leaf, answered but never cached
  } walk_rsp_t;

  // Walk constants
  localparam int unsigned WalkIndexWidth = 9;
  localparam int unsigned PteAddrLsbs = 3;
  localparam int unsigned NestedReadLimit = 24;

  // ---------------------------------------------------------------------------
  // Fences and the invalidation tree
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ScopeAll       = 3'd0,   // everything
    ScopeAsid      = 3'd1,   // one ASID, global entries kept
    ScopeAddr      = 3'd2,   // one page, every ASID
    ScopeAddrAsid  = 3'd3,   // one page of one ASID, global entries kept
    ScopeVmid      = 3'd4,   // everything of one VMID (HFENCE forms)
    ScopeVmidAddr  = 3'd5,   // guest page in one VMID
    ScopeGpa       = 3'd6    // G-stage by guest physical address
  } scope_kind_e;

  typedef struct packed {
    scope_kind_e kind;
    logic        virt;      // applies to guest entries only
    vpn_t        vpn;
    asid_t       asid;
    vmid_t       vmid;
  } scope_t;

  typedef struct packed {
    core_id_t  core;
    rob_idx_t  rob;
    access_e   access;
    scope_t    scope;
  } fence_req_t;

  typedef enum logic [1:0] {
    FlitScope = 2'd0,   // broadcast down the tree
    FlitAck   = 2'd1,   // unicast from a leaf up to the engine
    FlitFrame = 2'd2    // unicast to one leaf (fabric traffic, release 3)
  } flit_kind_e;

  // A frame runs between the engine and the fabric leaf: a remote request
  // goes up with its scope, and the engine's answer comes back down.
  typedef struct packed {
    flit_kind_e kind;
    leaf_id_t   leaf;      // origin of a scope, source of an ack, fabric leaf of a frame
    logic       last;      // last scope of its group
    epoch_t     epoch;     // epoch a leaf adopts as it applies this scope
    scope_t     scope;
  } inv_flit_t;

  // Fabric messages. A request is a header and an address flit, and an
  // acknowledgment, a reset notice and its answer are one flit each. Every
  // flit names its destination and source cluster, and the bits a kind does
  // not use are zero.
  localparam int unsigned NumClusters = 1 << ClusterIdWidth;
  localparam int unsigned TagWidth = 4;
  localparam int unsigned FabricBodyWidth = FabricWidth - 4 - 2 * ClusterIdWidth - TagWidth;

  typedef enum logic [3:0] {
    FabHeader  = 4'd1,
    FabAddress = 4'd2,
    FabAck     = 4'd3,
    FabNotice  = 4'd4,
    FabAnswer  = 4'd5
  } fabric_kind_e;

  typedef struct packed {
    fabric_kind_e              kind;
    logic [ClusterIdWidth-1:0] destination;
    logic [ClusterIdWidth-1:0] source;
    logic [TagWidth-1:0]       tag;
    logic [FabricBodyWidth-1:0] body;
  } fabric_flit_t;

  typedef struct packed {
    logic [2:0]                                    scope_kind;
    logic                                          virt;
    vmid_t                                         vmid;
    asid_t                                         asid;
    logic [FabricBodyWidth-4-VmidWidth-AsidWidth-1:0] pad;
  } fabric_header_t;

  typedef struct packed {
    logic [FabricBodyWidth-VpnWidth-1:0] pad;
    vpn_t                                vpn;
  } fabric_address_t;

  // ---------------------------------------------------------------------------
  // AXI5 channels
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic                    lock;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [3:0]              qos;
    logic [5:0]              atop;
    logic [AxiUserWidth-1:0] user;
  } axi_aw_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0]   data;
    logic [AxiDataWidth/8-1:0] strb;
    logic                      last;
    logic [AxiUserWidth-1:0]   user;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [1:0]              resp;
    logic [AxiUserWidth-1:0] user;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic                    lock;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [3:0]              qos;
    logic [AxiUserWidth-1:0] user;
  } axi_ar_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    logic                    last;
    logic [AxiUserWidth-1:0] user;
  } axi_r_t;

  localparam logic [5:0] AxiAtopCompare = 6'b110001;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiBurstWrap = 2'b10;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExOkay = 2'b01;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  // ---------------------------------------------------------------------------
  // Control from the register block
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic shared_ids;    // ASIDs and VMIDs are cluster-wide
    logic ad_hardware;   // hardware A/D update (release 2)
    logic broadcast;     // send local fences to other clusters (release 3)
    logic [(1 << ClusterIdWidth)-1:0] cluster_mask;  // present clusters (release 3)
    logic [MaxSwitches-1:0][2:0][CountWidth-1:0] count_load;  // clamped loads
  } ctrl_t;

  // Up to one lost presentation per miss entry and a new miss, plus three
  // for a slice answer that a fence overtook
  localparam int unsigned ConflictCountWidth = 4;

  typedef struct packed {
    logic l1_hit;
    logic shadow_hit;
    logic l2_hit;
    logic [ConflictCountWidth-1:0] bank_conflicts;  // lost presentation cycles
    logic walk;
    logic fence;
  } core_events_t;

endpackage
