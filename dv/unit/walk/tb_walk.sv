// Walk scheduler, walker and AXI master with core, memory and fence models
module tb_walk;
  import gdt_pkg::*;

  localparam gdt_cfg_t Cfg = ReleaseCfg;
  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned NumCtx = Cfg.WalkContexts;
  localparam int unsigned Entries = MaxMissEntries;
  localparam int unsigned NumIds = 2 ** AxiIdWidth;
  localparam int unsigned NumSpaces = 4;
  localparam int unsigned RateSpace = 3;
  localparam longint PteV = 64'h1;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                             clk;
  logic                                             rst_n;

  ctrl_t                                            ctrl;
  rob_idx_t  [    NumCores-1:0]                     retire_ptr;
  logic      [    NumCores-1:0]                     walk_req_valid;
  logic      [    NumCores-1:0]                     walk_req_ready;
  walk_req_t [    NumCores-1:0]                     walk_req;
  logic      [    NumCores-1:0][MaxMissEntries-1:0] miss_live;
  logic      [    NumCores-1:0][MaxMissEntries-1:0] miss_nonspec;
  logic                                             walk_rsp_valid;
  walk_rsp_t                                        walk_rsp;
  logic                                             inv_valid;
  inv_flit_t                                        inv_flit;
  logic                                             ack_valid;
  logic                                             ack_ready;
  inv_flit_t                                        ack_flit;

  logic                                             rd_req_valid;
  logic                                             rd_req_ready;
  ctx_id_t                                          rd_req_ctx;
  pa_t                                              rd_req_addr;
  logic                                             rd_req_spec;
  logic                                             rd_rsp_valid;
  ctx_id_t                                          rd_rsp_ctx;
  logic      [AxiDataWidth-1:0]                     rd_rsp_data;
  logic                                             rd_rsp_error;

  logic                                             step_valid;
  ctx_id_t                                          step_ctx;
  logic      [        XLEN-1:0]                     step_pte;
  logic                                             step_error;
  logic      [  LevelWidth-1:0]                     step_level;
  vpn_t                                             step_vpn;
  logic                                             step_needs_d;
  logic                                             done_valid;
  ctx_id_t                                          done_ctx;
  logic                                             done_leaf;
  logic                                             done_fault;
  cause_e                                           done_cause;
  logic      [  LevelWidth-1:0]                     done_level;
  pa_t                                              done_next_addr;
  ppn_t                                             done_ppn;
  perm_t                                            done_perm;
  logic                                             done_global;

  logic                                             aw_valid;
  axi_aw_t                                          aw;
  logic                                             w_valid;
  axi_w_t                                           w;
  logic                                             b_valid;
  logic                                             b_ready;
  axi_b_t                                           b;
  logic                                             ar_valid;
  logic                                             ar_ready;
  axi_ar_t                                          ar;
  logic                                             r_valid;
  logic                                             r_ready;
  axi_r_t                                           r;
  logic                                             err_unexpected_id;
  logic                                             err_response;

  gdt_walk_scheduler #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .ctrl_i          (ctrl),
      .retire_ptr_i    (retire_ptr),
      .walk_req_valid_i(walk_req_valid),
      .walk_req_ready_o(walk_req_ready),
      .walk_req_i      (walk_req),
      .miss_live_i     (miss_live),
      .miss_nonspec_i  (miss_nonspec),
      .walk_rsp_valid_o(walk_rsp_valid),
      .walk_rsp_o      (walk_rsp),
      .inv_valid_i     (inv_valid),
      .inv_flit_i      (inv_flit),
      .ack_valid_o     (ack_valid),
      .ack_ready_i     (ack_ready),
      .ack_flit_o      (ack_flit),
      .rd_req_valid_o  (rd_req_valid),
      .rd_req_ready_i  (rd_req_ready),
      .rd_req_ctx_o    (rd_req_ctx),
      .rd_req_addr_o   (rd_req_addr),
      .rd_req_spec_o   (rd_req_spec),
      .rd_rsp_valid_i  (rd_rsp_valid),
      .rd_rsp_ctx_i    (rd_rsp_ctx),
      .rd_rsp_data_i   (rd_rsp_data),
      .rd_rsp_error_i  (rd_rsp_error),
      .step_valid_o    (step_valid),
      .step_ctx_o      (step_ctx),
      .step_pte_o      (step_pte),
      .step_error_o    (step_error),
      .step_level_o    (step_level),
      .step_vpn_o      (step_vpn),
      .step_needs_d_o  (step_needs_d),
      .done_valid_i    (done_valid),
      .done_ctx_i      (done_ctx),
      .done_leaf_i     (done_leaf),
      .done_fault_i    (done_fault),
      .done_cause_i    (done_cause),
      .done_level_i    (done_level),
      .done_next_addr_i(done_next_addr),
      .done_ppn_i      (done_ppn),
      .done_perm_i     (done_perm),
      .done_global_i   (done_global)
  );

  gdt_walker u_walker (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .step_valid_i    (step_valid),
      .step_ctx_i      (step_ctx),
      .step_pte_i      (step_pte),
      .step_error_i    (step_error),
      .step_level_i    (step_level),
      .step_vpn_i      (step_vpn),
      .step_needs_d_i  (step_needs_d),
      .done_valid_o    (done_valid),
      .done_ctx_o      (done_ctx),
      .done_leaf_o     (done_leaf),
      .done_fault_o    (done_fault),
      .done_cause_o    (done_cause),
      .done_level_o    (done_level),
      .done_next_addr_o(done_next_addr),
      .done_ppn_o      (done_ppn),
      .done_perm_o     (done_perm),
      .done_global_o   (done_global)
  );

  gdt_axi_master #(
      .Cfg(Cfg)
  ) u_axi (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .rd_req_valid_i     (rd_req_valid),
      .rd_req_ready_o     (rd_req_ready),
      .rd_req_ctx_i       (rd_req_ctx),
      .rd_req_addr_i      (rd_req_addr),
      .rd_req_spec_i      (rd_req_spec),
      .rd_rsp_valid_o     (rd_rsp_valid),
      .rd_rsp_ctx_o       (rd_rsp_ctx),
      .rd_rsp_data_o      (rd_rsp_data),
      .rd_rsp_error_o     (rd_rsp_error),
      .axi_aw_valid_o     (aw_valid),
      .axi_aw_ready_i     (1'b1),
      .axi_aw_o           (aw),
      .axi_w_valid_o      (w_valid),
      .axi_w_ready_i      (1'b1),
      .axi_w_o            (w),
      .axi_b_valid_i      (b_valid),
      .axi_b_ready_o      (b_ready),
      .axi_b_i            (b),
      .axi_ar_valid_o     (ar_valid),
      .axi_ar_ready_i     (ar_ready),
      .axi_ar_o           (ar),
      .axi_r_valid_i      (r_valid),
      .axi_r_ready_o      (r_ready),
      .axi_r_i            (r),
      .err_unexpected_id_o(err_unexpected_id),
      .err_response_o     (err_response)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  string test_name;
  int    cycles_limit;
  int    lat_min;
  int    lat_max;
  bit    in_order;
  int    ar_stall;  // percent of cycles with AR ready low
  int    ack_stall;  // percent of cycles with ack ready low
  int    kill_rate;  // per 10,000 cycles per waiting entry
  int    fence_rate;  // per 10,000 cycles when no group is in flight
  int    hot_rate;  // percent of requests drawn from the shared hot set
  int    bad_beat_rate;  // per 10,000 cycles, R or B beats nobody asked for
  bit    auto_requests;
  bit    auto_fences;

  // ---------------------------------------------------------------------------
  // Page tables
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [3:0] mode;
    int         top;
    ppn_t       root;
    asid_t      asid;
    bit         shared;
  } space_t;

  typedef struct {
    int     space;
    vpn_t   base;
    int     level;
    longint slot;
  } mapping_t;

  logic     [63:0] mem        [longint];
  logic     [63:0] old_mem    [longint];  // values before the change a fence covers
  bit              poison     [longint];
  space_t          spaces     [NumSpaces];
  mapping_t        maps       [        $];
  mapping_t        hot        [        $];
  longint          next_table;
  longint          rate_pages;

  function automatic logic [63:0] read_word(longint addr, bit before_change);
    if (before_change && old_mem.exists(addr)) return old_mem[addr];
    if (mem.exists(addr)) return mem[addr];
    return '0;
  endfunction

  function automatic longint vpn_part(vpn_t vpn, int level);
    return (longint'(vpn) >> (9 * level)) & 511;
  endfunction

  // Slot of the PTE at a level for a VPN, making pointer tables on the way.
  // Returns -1 when a leaf or a broken PTE is in the way.
  function automatic longint pte_slot(int space, vpn_t vpn, int level, bit create);
    longint        table_ppn;
    longint        addr;
    logic   [63:0] pte;
    table_ppn = spaces[space].root;
    for (int l = spaces[space].top; l > level; l--) begin
      addr = table_ppn * 4096 + vpn_part(vpn, l) * 8;
      pte  = read_word(addr, 0);
      if (pte == '0) begin
        if (!create) return -1;
        pte = (next_table << 10) | PteV;
        if ($urandom_range(0, 15) == 0) pte[5] = 1'b1;
        next_table++;
        mem[addr] = pte;
      end else if (!pte[0] || pte[1] || pte[3] || pte[7:6] != 0 || pte[4]) begin
        return -1;
      end
      table_ppn = pte[53:10];
    end
    return table_ppn * 4096 + vpn_part(vpn, level) * 8;
  endfunction

  // A good leaf at a level, then maybe one fault of the kinds a walker checks
  function automatic logic [63:0] make_leaf(int level, bit allow_faults);
    logic [63:0] pte;
    logic [ 2:0] rwx;
    logic [43:0] ppn;
    do rwx = $urandom_range(1, 7); while (rwx[1] && !rwx[0]);
    ppn = {12'h00a, $urandom()};
    ppn = ppn >> (9 * level) << (9 * level);
    pte = {
      10'b0,
      ppn,
      2'b0,
      1'($urandom_range(0, 2) != 0),
      1'b1,
      1'($urandom_range(0, 3) == 0),
      1'($urandom_range(0, 1)),
      rwx[2],
      rwx[1],
      rwx[0],
      1'b1
    };
    if (allow_faults && $urandom_range(0, 7) == 0) begin
      case ($urandom_range(
          0, 6
      ))
        0: pte[0] = 1'b0;
        1: pte[3:1] = 3'b010;
        2: pte[$urandom_range(54, 63)] = 1'b1;
        3: pte[6] = 1'b0;
        4: pte[7] = 1'b0;
        5: if (level > 0) pte[10+$urandom_range(0, 9*level-1)] = 1'b1;
        default: if (level == 0) pte[3:1] = 3'b000;
      endcase
    end
    return pte;
  endfunction

  function automatic vpn_t random_vpn(int space);
    vpn_t vpn;
    vpn = vpn_t'({$urandom(), $urandom()});
    if (spaces[space].mode == SatpSv39) vpn[35:26] = '0;
    return vpn;
  endfunction

  task automatic add_group(int space, int level, int pages);
    vpn_t     group;
    vpn_t     vpn;
    longint   slot;
    mapping_t m;
    group = random_vpn(space);
    for (int i = 0; i < pages; i++) begin
      vpn = group;
      vpn = vpn >> (9 * (level + 1)) << (9 * (level + 1));
      vpn |= vpn_t'($urandom_range(0, 511)) << (9 * level);
      if (spaces[space].mode == SatpSv39) vpn[35:26] = '0;
      slot = pte_slot(space, vpn, level, 1);
      if (slot < 0 || mem.exists(slot)) continue;
      mem[slot] = make_leaf(level, 1);
      m = '{space: space, base: vpn, level: level, slot: slot};
      maps.push_back(m);
    end
  endtask

  task automatic build_tables();
    next_table = 64'h100;
    for (int s = 0; s < NumSpaces; s++) begin
      spaces[s].mode   = (s == 2) ? SatpSv39 : SatpSv48;
      spaces[s].top    = (s == 2) ? 2 : 3;
      spaces[s].root   = ppn_t'(next_table);
      spaces[s].asid   = asid_t'(s + 5);
      spaces[s].shared = (s != 2);
      next_table++;
    end
    for (int s = 0; s < RateSpace; s++) begin
      for (int g = 0; g < 6; g++) add_group(s, 0, 24);
      for (int g = 0; g < 3; g++) add_group(s, 1, 8);
      for (int g = 0; g < 2; g++) add_group(s, 2, 4);
      if (spaces[s].top == 3) add_group(s, 3, 2);
    end

    // broken pointers and bus errors on a few paths
    for (int i = 0; i < 3; i++) begin
      mapping_t m;
      longint   slot;
      int       level;
      m     = maps[$urandom_range(0, maps.size()-1)];
      level = $urandom_range(m.level, spaces[m.space].top);
      slot  = pte_slot(m.space, m.base, level, 0);
      if (slot < 0) continue;
      case (i % 3)
        0: poison[slot] = 1'b1;
        1: if (level > m.level) mem[slot] = mem[slot] | 64'h40;
        default: if (level > m.level) mem[slot] = mem[slot] | (64'h1 << 58);
      endcase
    end

    for (int i = 0; i < 8; i++) hot.push_back(maps[$urandom_range(0, maps.size()-1)]);

    // Independent 4 KiB pages for the walk rate: 8 leaf tables of 512
    rate_pages = 4096;
    for (longint p = 0; p < rate_pages; p++) begin
      vpn_t   vpn;
      longint slot;
      vpn = vpn_t'(((p / 512) << 18) | ((p % 512) << 0)) | (vpn_t'(1) << 30);
      slot = pte_slot(RateSpace, vpn, 0, 1);
      mem[slot] = ({30'h0, p[13:0]} << 10) | 64'hcf;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference walk
  // ---------------------------------------------------------------------------
  typedef struct {
    bit         fault;
    cause_e     cause;
    tlb_entry_t entry;
    int         reads;
  } ref_t;

  function automatic ref_t reference(int space, vpn_t vpn, bit needs_d, int core,
                                     bit before_change);
    ref_t          res;
    longint        table_ppn;
    longint        addr;
    logic   [63:0] pte;
    longint        ppn;
    bit            path_global;
    int            level;
    res         = '{default: '0};
    res.cause   = CauseLoadPage;
    path_global = 0;
    table_ppn   = spaces[space].root;
    if (spaces[space].mode == SatpSv39 && vpn[35:26] != '0 && vpn[35:26] != '1) begin
      res.fault = 1;
      return res;
    end
    for (level = spaces[space].top; level >= 0; level--) begin
      addr = table_ppn * 4096 + vpn_part(vpn, level) * 8;
      res.reads++;
      if (poison.exists(addr)) begin
        res.fault = 1;
        res.cause = CauseLoadAccess;
        return res;
      end
      pte = read_word(addr, before_change);
      ppn = pte[53:10];
      if (!pte[0] || (pte[2] && !pte[1]) || pte[63:54] != 0) break;
      path_global |= pte[5];
      if (pte[1] || pte[3]) begin
        if (ppn % (64'd1 << (9 * level)) != 0) break;
        if (!pte[6] || (needs_d && !pte[7])) break;
        res.entry.level = level_e'((level > 2) ? 2 : level);
        res.entry.vpn   = vpn & level_mask(res.entry.level);
        if (level == 3) ppn = ppn | (longint'(vpn) & 64'h7fc0000);
        res.entry.ppn  = ppn;
        res.entry.perm = '{r: pte[1], w: pte[2], x: pte[3], u: pte[4], a: pte[6], d: pte[7]};
        res.entry.g    = path_global;
        res.entry.asid = spaces[space].asid;
        res.entry.core = core_id_t'(core);
        return res;
      end
      if (level == 0 || pte[7] || pte[6] || pte[4]) break;
      table_ppn = ppn;
    end
    res.fault = 1;
    return res;
  endfunction

  function automatic bit same_result(walk_rsp_t rsp, ref_t exp, bit check_core);
    if (rsp.fault != exp.fault) return 0;
    if (exp.fault) return rsp.cause == exp.cause;
    if (rsp.cause != CauseNone) return 0;
    if (check_core && rsp.entry.core != exp.entry.core) return 0;
    return rsp.entry.vpn == exp.entry.vpn && rsp.entry.level == exp.entry.level &&
           rsp.entry.ppn == exp.entry.ppn && rsp.entry.perm == exp.entry.perm &&
           rsp.entry.g == exp.entry.g && rsp.entry.asid == exp.entry.asid &&
           !rsp.entry.virt && rsp.entry.vmid == '0 && rsp.entry.gperm == '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Core models: miss entries that ask for walks
  // ---------------------------------------------------------------------------
  typedef struct {
    bit       busy;
    bit       accepted;
    bit       live;
    bit       nonspec;
    int       space;
    vpn_t     vpn;
    bit       needs_d;
    rob_idx_t age;
    longint   start;
  } entry_t;

  entry_t ent                       [NumCores] [Entries];
  int     presenting                [NumCores];
  int     requeue                   [NumCores] [      $];
  longint accept_cycle              [NumCores] [Entries];
  longint cycle;
  int     walks_done;
  int     walks_checked_after_fence;
  int     merged_results;
  int     cross_core_results;
  int     dropped_results;
  int     stale_results;
  int     fault_results;
  int     kills;
  int     core_sel;
  longint rate_next;

  function automatic void present(int k, int m, int space, vpn_t vpn, bit needs_d, rob_idx_t age,
                                  bit nonspec);
    ent[k][m] = '{
        busy: 1,
        accepted: 0,
        live: 1,
        nonspec: nonspec,
        space: space,
        vpn: vpn,
        needs_d: needs_d,
        age: age,
        start: cycle
    };
    presenting[k] = m;
  endfunction

  function automatic void new_request(int k);
    int       m;
    mapping_t map;
    vpn_t     vpn;
    int       space;
    m = -1;
    for (int i = 0; i < Entries; i++) begin
      if (!ent[k][i].busy) m = i;
    end
    if (m < 0) return;
    if (test_name == "rate") begin
      vpn = vpn_t'(((rate_next / 512) << 18) | (rate_next % 512)) | (vpn_t'(1) << 30);
      rate_next = (rate_next + 1) % rate_pages;
      present(k, m, RateSpace, vpn, 0, rob_idx_t'($urandom()), 1);
      return;
    end
    if ($urandom_range(0, 99) < hot_rate) begin
      map = hot[$urandom_range(0, hot.size()-1)];
      vpn = map.base;
    end else begin
      map = maps[$urandom_range(0, maps.size()-1)];
      vpn = map.base |
          vpn_t'($urandom_range(0, (1 << (9 * ((map.level > 1) ? 1 : map.level))) - 1));
      if (map.level >= 2) vpn |= vpn_t'($urandom_range(0, 511)) << 9;
    end
    space = map.space;
    if ($urandom_range(0, 19) == 0) begin
      space = $urandom_range(0, RateSpace - 1);
      vpn   = random_vpn(space);
      if ($urandom_range(0, 3) == 0) vpn[35] = ~vpn[35];
    end
    present(k, m, space, vpn, 1'($urandom_range(0, 3) == 0), rob_idx_t'($urandom()),
            1'($urandom_range(0, 3) == 0));
  endfunction

  function automatic walk_req_t request_of(int k, int m);
    walk_req_t req;
    entry_t    e;
    e              = ent[k][m];
    req            = '0;
    req.core       = core_id_t'(k);
    req.miss       = miss_id_t'(m);
    req.vpn        = e.vpn;
    req.ctx.asid   = spaces[e.space].asid;
    req.ctx.core   = core_id_t'(k);
    req.shared_ids = spaces[e.space].shared;
    req.needs_d    = e.needs_d;
    req.mode       = spaces[e.space].mode;
    req.root_ppn   = spaces[e.space].root;
    req.age        = e.age;
    req.nonspec    = e.nonspec;
    return req;
  endfunction

  // ---------------------------------------------------------------------------
  // Fence model: groups of scope flits, one group in flight
  // ---------------------------------------------------------------------------
  inv_flit_t flits                                                 [$];
  bit        group_waiting;
  longint    group_sent;
  epoch_t    tb_epoch;
  epoch_t    next_epoch;
  int        groups;
  int        acks;
  bit        change_open;
  epoch_t    cover_epoch;  // the scope that covers the open change

  function automatic scope_t random_scope();
    scope_t sc;
    sc      = '0;
    sc.kind = scope_kind_e'($urandom_range(0, 6));
    sc.vpn  = vpn_t'({$urandom(), $urandom()});
    sc.asid = asid_t'($urandom_range(5, 8));
    sc.vmid = vmid_t'($urandom());
    sc.virt = (sc.kind inside {ScopeVmid, ScopeVmidAddr, ScopeGpa});
    return sc;
  endfunction

  // Change one leaf or pointer and queue a group whose scope covers it
  function automatic void queue_group(bit with_change);
    int       extra;
    scope_t   sc;
    mapping_t m;
    longint   slot;
    int       level;
    ref_t     old_walk;
    extra = $urandom_range(0, 2);
    for (int i = 0; i < extra; i++) begin
      flits.push_back('{kind: FlitScope, leaf: '0, last: 0, epoch: '0, scope: random_scope()});
    end
    sc      = random_scope();
    sc.virt = 0;
    if (with_change) begin
      m = maps[$urandom_range(0, maps.size()-1)];
      level = ($urandom_range(0, 3) == 0) ? $urandom_range(m.level, spaces[m.space].top) : m.level;
      slot = pte_slot(m.space, m.base, level, 0);
      old_walk = reference(m.space, m.base, 0, 0, 0);
      if (slot >= 0) begin
        old_mem[slot] = read_word(slot, 0);
        if (level == m.level) mem[slot] = make_leaf(level, 1);
        else mem[slot] = mem[slot] ^ PteV;
        change_open = 1;
        sc.vpn = m.base | vpn_t'($urandom_range(0, (1 << (9 * ((m.level > 1) ? 1 : m.level))) - 1));
        sc.asid = spaces[m.space].asid;
        // a pointer may lead to global leaves, so only ScopeAll covers it
        if (level != m.level) sc.kind = ScopeAll;
        else if (old_walk.entry.g || old_walk.fault)
          sc.kind = $urandom_range(0, 1) ? ScopeAll : ScopeAddr;
        else sc.kind = scope_kind_e'($urandom_range(0, 3));
      end
    end
    flits.push_back('{kind: FlitScope, leaf: '0, last: 1, epoch: '0, scope: sc});
    // every scope gets its own epoch, as the shootdown engine numbers them
    foreach (flits[i]) begin
      next_epoch++;
      flits[i].epoch = next_epoch;
    end
    if (change_open) cover_epoch = next_epoch;
    groups++;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory model
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [AxiIdWidth-1:0] id;
    longint                addr;
    longint                due;
    bit                    error;
    logic [63:0]           data;
  } read_t;

  read_t  reads               [     $];
  bit     id_out              [NumIds];
  int     ar_count;
  int     ar_spec;
  int     ar_nonspec;
  int     error_beats;
  int     bad_beats;
  int     stray_cycles;
  int     err_response_seen;
  int     err_unexpected_seen;
  bit     r_is_bad;
  longint ar_log_cycle        [     $];
  bit     ar_log_user         [     $];

  task automatic reset_models();
    foreach (ent[k, m]) ent[k][m] = '{default: 0};
    foreach (presenting[k]) begin
      presenting[k] = -1;
      requeue[k].delete();
    end
    reads.delete();
    foreach (id_out[i]) id_out[i] = 0;
    flits.delete();
    group_waiting = 0;
    tb_epoch      = '0;
    next_epoch    = '0;
    old_mem.delete();
    change_open = 0;
    groups      = acks;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle model. Everything is sampled at the clock edge and the DUT inputs
  // are driven with nonblocking assignments.
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (walk_req_ready != '0 || ar_valid || r_ready || b_ready || walk_rsp_valid ||
          ack_valid) begin
        $error("a valid or ready output is high in reset");
      end
    end else begin
      // requests taken
      for (int k = 0; k < NumCores; k++) begin
        if (walk_req_valid[k] && walk_req_ready[k]) begin
          ent[k][presenting[k]].accepted = 1;
          accept_cycle[k][presenting[k]] = cycle;
          presenting[k] = -1;
        end
      end

      // results
      if (walk_rsp_valid) begin
        int   targets;
        int   cores;
        bit   stale;
        ref_t now_ref;
        ref_t old_ref;
        targets = 0;
        cores   = 0;
        stale   = epoch_stale(walk_rsp.epoch, tb_epoch);
        for (int k = 0; k < MaxCores; k++) begin
          if (walk_rsp.targets[k] != '0) cores++;
          for (int m = 0; m < Entries; m++) begin
            if (!walk_rsp.targets[k][m]) continue;
            targets++;
            if (k >= NumCores || !ent[k][m].accepted) begin
              $error("result for core %0d entry %0d, which waits for none", k, m);
              continue;
            end
            if (walk_rsp.dropped) begin
              if (ent[k][m].live) $error("dropped result for live core %0d entry %0d", k, m);
              dropped_results++;
              ent[k][m].busy = 0;
              ent[k][m].accepted = 0;
            end else if (stale) begin
              stale_results++;
              ent[k][m].accepted = 0;
              if (ent[k][m].live) requeue[k].push_back(m);
              else ent[k][m].busy = 0;
            end else begin
              now_ref = reference(ent[k][m].space, ent[k][m].vpn, ent[k][m].needs_d, k, 0);
              old_ref = reference(ent[k][m].space, ent[k][m].vpn, ent[k][m].needs_d, k, 1);
              if (!same_result(
                      walk_rsp, now_ref, !spaces[ent[k][m].space].shared
                  ) && !(change_open && same_result(
                      walk_rsp, old_ref, !spaces[ent[k][m].space].shared
                  ))) begin
                $error(
                    "core %0d entry %0d vpn %h: fault %0d cause %0d ppn %h level %0d perm %b g %0d, expected fault %0d cause %0d ppn %h level %0d perm %b g %0d",
                    k, m, ent[k][m].vpn, walk_rsp.fault, walk_rsp.cause, walk_rsp.entry.ppn,
                    walk_rsp.entry.level, walk_rsp.entry.perm, walk_rsp.entry.g, now_ref.fault,
                    now_ref.cause, now_ref.entry.ppn, now_ref.entry.level, now_ref.entry.perm,
                    now_ref.entry.g);
              end
              if (groups > 0 && !change_open) walks_checked_after_fence++;
              if (walk_rsp.fault) fault_results++;
              walks_done++;
              ent[k][m].busy = 0;
              ent[k][m].accepted = 0;
            end
          end
        end
        if (targets > 1) merged_results++;
        if (cores > 1) cross_core_results++;
      end

      // AXI reads
      if (ar_valid && ar_ready) begin
        read_t rd;
        if (id_out[ar.id]) $error("read ID %0d reused while outstanding", ar.id);
        if (ar.len != 0 || ar.size != 3 || ar.burst != 2'b01) $error("not a single 8-byte read");
        if (ar.addr[2:0] != 0) $error("unaligned PTE address %h", ar.addr);
        if (ar.cache != (ar.user[0] ? 4'b1011 : 4'b1111))
          $error("ARCACHE %b with ARUSER %b", ar.cache, ar.user);
        id_out[ar.id] = 1;
        rd.id    = ar.id;
        rd.addr  = longint'(ar.addr);
        rd.due   = cycle + $urandom_range(lat_min, lat_max);
        rd.error = poison.exists(rd.addr);
        rd.data  = read_word(rd.addr, 0);
        reads.push_back(rd);
        ar_count++;
        if (ar.user[0]) ar_spec++;
        else ar_nonspec++;
        ar_log_cycle.push_back(cycle);
        ar_log_user.push_back(ar.user[0]);
      end
      if ((r_valid && r_ready && r_is_bad) || (b_valid && b_ready)) stray_cycles++;
      if (r_valid && r_ready) begin
        if (r_is_bad) begin
          bad_beats++;
        end else begin
          for (int i = 0; i < reads.size(); i++) begin
            if (reads[i].id == r.id) begin
              if (reads[i].error) error_beats++;
              reads.delete(i);
              break;
            end
          end
          id_out[r.id] = 0;
        end
      end
      if (b_valid && b_ready) bad_beats++;
      if (err_response) err_response_seen++;
      if (err_unexpected_id) err_unexpected_seen++;

      // acknowledgments
      if (ack_valid && ack_ready) begin
        if (!group_waiting) $error("acknowledgment with no group in flight");
        if (ack_flit.kind != FlitAck || ack_flit.leaf != leaf_id_t'(leaf_walker(Cfg))) begin
          $error("acknowledgment kind %0d leaf %0d", ack_flit.kind, ack_flit.leaf);
        end
        group_waiting = 0;
        acks++;
      end
      if (group_waiting && cycle - group_sent > 20) begin
        $error("no acknowledgment %0d cycles after the last flit", cycle - group_sent);
        group_waiting = 0;
      end

      // flit applied by the walker leaf at this edge
      if (inv_valid) begin
        tb_epoch = inv_flit.epoch;
        if (change_open && inv_flit.epoch == cover_epoch) begin
          old_mem.delete();
          change_open = 0;
        end
        if (inv_flit.last) begin
          group_waiting = 1;
          group_sent    = cycle;
        end
      end

      // squashes
      for (int k = 0; k < NumCores; k++) begin
        for (int m = 0; m < Entries; m++) begin
          if (ent[k][m].accepted && ent[k][m].live && $urandom_range(0, 9999) < kill_rate) begin
            ent[k][m].live = 0;
            kills++;
          end
        end
      end

      // next requests
      for (int k = 0; k < NumCores; k++) begin
        if (presenting[k] >= 0) continue;
        if (requeue[k].size() != 0) begin
          int m;
          m = requeue[k].pop_front();
          presenting[k] = m;
        end else if (auto_requests && $urandom_range(0, 3) != 0) begin
          new_request(k);
        end
      end

      // next fence group
      if (auto_fences && flits.size() == 0 && !group_waiting && $urandom_range(
              0, 9999
          ) < fence_rate) begin
        queue_group($urandom_range(0, 1));
      end
    end

    drive_inputs();
  end

  task automatic drive_inputs();
    logic      [NumCores-1:0]                     req_valid;
    walk_req_t [NumCores-1:0]                     req;
    logic      [NumCores-1:0][MaxMissEntries-1:0] live;
    logic      [NumCores-1:0][MaxMissEntries-1:0] nonspec;
    int                                           pick;

    req_valid = '0;
    req       = '0;
    live      = '0;
    nonspec   = '0;
    for (int k = 0; k < NumCores; k++) begin
      if (presenting[k] >= 0) begin
        req_valid[k] = 1'b1;
        req[k]       = request_of(k, presenting[k]);
      end
      for (int m = 0; m < Entries; m++) begin
        live[k][m]    = ent[k][m].busy && ent[k][m].live;
        nonspec[k][m] = ent[k][m].busy && ent[k][m].live && ent[k][m].nonspec;
      end
    end
    // A held request must not change while it waits
    for (int k = 0; k < NumCores; k++) begin
      if (rst_n && walk_req_valid[k] && !walk_req_ready[k] && req[k] != walk_req[k]) begin
        $error("testbench changed a held request");
      end
    end
    walk_req_valid <= req_valid;
    walk_req       <= req;
    miss_live      <= live;
    miss_nonspec   <= nonspec;

    // AR backpressure
    ar_ready       <= $urandom_range(0, 99) >= ar_stall;

    // R beats, out of order across IDs unless asked otherwise
    if (!rst_n) begin
      r_valid  <= 1'b0;
      r_is_bad <= 1'b0;
    end else if (!r_valid || r_ready) begin
      r_valid  <= 1'b0;
      r_is_bad <= 1'b0;
      pick = -1;
      for (int i = 0; i < reads.size(); i++) begin
        if (reads[i].due <= cycle && (pick < 0 || (!in_order && $urandom_range(0, 1)))) pick = i;
        if (in_order && pick >= 0) break;
      end
      if (pick >= 0 && rst_n) begin
        r_valid <= 1'b1;
        r <= '{
            id: reads[pick].id,
            data: reads[pick].data,
            resp: reads[pick].error ? 2'b10 : 2'b00,
            last: 1'b1,
            user: '0
        };
      end else if (rst_n && $urandom_range(0, 9999) < bad_beat_rate) begin
        // An R beat for an ID that is free both here and in the master. The
        // master takes the lowest free ID and the state seen here may be a
        // cycle old, so the highest of at least three free IDs is safe.
        int id;
        int free_ids;
        id       = -1;
        free_ids = 0;
        for (int i = 0; i < NumIds; i++) begin
          if (!id_out[i] && !u_axi.id_busy_q[i]) begin
            id = i;
            free_ids++;
          end
        end
        if (free_ids >= 3) begin
          r_valid <= 1'b1;
          r_is_bad <= 1'b1;
          r <= '{
              id: AxiIdWidth'(id),
              data: {$urandom(), $urandom()},
              resp: 2'b00,
              last: 1'b1,
              user: '0
          };
        end
      end
    end
    b_valid   <= rst_n && ($urandom_range(0, 9999) < bad_beat_rate / 2);
    b         <= '{id: AxiIdWidth'($urandom()), resp: 2'b00, user: '0};

    // flits, one per cycle with gaps
    inv_valid <= 1'b0;
    if (rst_n && flits.size() != 0 && $urandom_range(0, 2) != 0) begin
      inv_valid <= 1'b1;
      inv_flit  <= flits.pop_front();
    end
    ack_ready <= $urandom_range(0, 99) >= ack_stall;
  endtask

  // ---------------------------------------------------------------------------
  // Directed helpers
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic bit all_idle();
    for (int k = 0; k < NumCores; k++) begin
      if (presenting[k] >= 0 || requeue[k].size() != 0) return 0;
      for (int m = 0; m < Entries; m++) if (ent[k][m].busy) return 0;
    end
    return reads.size() == 0 && flits.size() == 0 && !group_waiting && !r_valid;
  endfunction

  // Contexts and read IDs are all free again
  function automatic bit dut_idle();
    for (int c = 0; c < NumCtx; c++) if (u_sched.ctrl_q[c].state != 0) return 0;
    return u_axi.id_busy_q == '0 && !ar_valid;
  endfunction

  task automatic drain(int limit);
    auto_requests = 0;
    auto_fences   = 0;
    for (int i = 0; i < limit && !(all_idle() && dut_idle()); i++) @(negedge clk);
    wait_cycles(8);
    if (!all_idle()) begin
      $error("not idle %0d cycles after requests stopped (cycle %0d)", limit, cycle);
      foreach (ent[k, m]) begin
        if (ent[k][m].busy) begin
          $display("  core %0d entry %0d accepted %0d live %0d vpn %h since %0d", k, m,
                   ent[k][m].accepted, ent[k][m].live, ent[k][m].vpn, ent[k][m].start);
        end
      end
    end
    if (!dut_idle()) begin
      $error("contexts or read IDs still held after drain (cycle %0d), IDs %b", cycle,
             u_axi.id_busy_q);
    end
  endtask

  // Wait until core k's presented request is taken
  task automatic wait_taken(int k, int limit);
    for (int i = 0; i < limit && presenting[k] >= 0; i++) @(negedge clk);
    if (presenting[k] >= 0) $error("core %0d request not taken in %0d cycles", k, limit);
  endtask

  task automatic wait_result(int k, int m, int limit);
    for (int i = 0; i < limit && ent[k][m].busy; i++) @(negedge clk);
    if (ent[k][m].busy) $error("core %0d entry %0d has no result after %0d cycles", k, m, limit);
  endtask

  function automatic mapping_t pick_map(int space, int level);
    mapping_t m;
    ref_t     res;
    for (int tries = 0; tries < 10000; tries++) begin
      m   = maps[$urandom_range(0, maps.size()-1)];
      res = reference(m.space, m.base, 0, 0, 0);
      if (m.space == space && m.level == level && !res.fault) return m;
    end
    $fatal(1, "no good mapping at level %0d in space %0d", level, space);
    return m;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------
  // Free contexts go to the presenting request with the smallest age
  task automatic test_age();
    for (int round = 0; round < 3; round++) begin
      int       ages [NumCores];
      longint   order[NumCores];
      mapping_t m;
      lat_min = 150;
      lat_max = 150;
      for (int i = 0; i < NumCtx; i++) begin
        m = maps[$urandom_range(0, maps.size()-1)];
        @(negedge clk);
        present(i % NumCores, i / NumCores, m.space, m.base | vpn_t'(i), 0, 8'd0, 0);
        wait_taken(i % NumCores, 50);
      end
      @(negedge clk);
      for (int k = 0; k < NumCores; k++) begin
        bit unique_age;
        do begin
          ages[k]    = $urandom_range(1, 200);
          unique_age = 1;
          for (int j = 0; j < k; j++) if (ages[j] == ages[k]) unique_age = 0;
        end while (!unique_age);
        m = maps[$urandom_range(0, maps.size()-1)];
        present(k, 4, m.space, m.base | vpn_t'(100 + k), 0, rob_idx_t'(ages[k]), 0);
      end
      for (int k = 0; k < NumCores; k++) wait_taken(k, 3000);
      for (int k = 0; k < NumCores; k++) order[k] = accept_cycle[k][4];
      for (int k = 0; k < NumCores; k++) begin
        for (int j = 0; j < NumCores; j++) begin
          if (ages[j] < ages[k] && order[j] >= order[k]) begin
            $error("age %0d (core %0d) taken at %0d, not before age %0d (core %0d) at %0d",
                   ages[j], j, order[j], ages[k], k, order[k]);
          end
        end
      end
      $display("round %0d: ages %0d %0d %0d %0d taken at %0d %0d %0d %0d", round, ages[0], ages[1],
               ages[2], ages[3], order[0], order[1], order[2], order[3]);
      drain(5000);
    end
  endtask

  // Abandon with a late merge (DR-09), merge before a squash, abandon while
  // a context waits to issue
  task automatic test_abandon();
    mapping_t m;
    longint   taken_at;
    int       reads_seen;
    lat_min = 60;
    lat_max = 60;

    // squash and a merge from another core in the same cycle
    m = pick_map(0, 0);
    @(negedge clk);
    present(0, 0, 0, m.base, 0, 8'd3, 0);
    reads_seen = ar_count;
    while (ar_count == reads_seen) @(negedge clk);
    wait_cycles(3);
    ent[0][0].live = 0;
    present(1, 0, 0, m.base, 0, 8'd1, 0);
    wait_cycles(2);
    if (presenting[1] >= 0) $error("request in the abandon cycle was not taken at once");
    wait_result(0, 0, 1000);
    wait_result(1, 0, 1000);
    if (dropped_results != 1) $error("%0d dropped results, expected 1", dropped_results);
    drain(2000);

    // merge, then the first requester is squashed: not abandoned
    m = pick_map(1, 0);
    @(negedge clk);
    present(0, 1, 1, m.base, 0, 8'd3, 0);
    wait_taken(0, 50);
    wait_cycles(5);
    present(2, 1, 1, m.base, 0, 8'd2, 1);
    @(negedge clk);
    taken_at = cycle;
    ent[0][1].live = 0;
    wait_result(2, 1, 1000);
    if (merged_results == 0) $error("merged walk did not answer both entries at once");
    if (dropped_results != 1) $error("a walk with a live target was abandoned");
    drain(2000);

    // abandon while waiting for the AR slot, behind a held AR
    ar_stall = 100;
    m = pick_map(0, 1);
    @(negedge clk);
    present(0, 2, 0, m.base, 0, 8'd3, 0);
    wait_taken(0, 50);
    m = pick_map(1, 1);
    present(3, 2, 1, m.base, 0, 8'd4, 0);
    wait_taken(3, 50);
    wait_cycles(10);
    ent[0][2].live = 0;
    ent[3][2].live = 0;
    wait_cycles(10);
    ar_stall = 0;
    wait_result(0, 2, 1000);
    wait_result(3, 2, 1000);
    if (dropped_results != 3) $error("%0d dropped results, expected 3", dropped_results);
    drain(2000);
  endtask

  // ARUSER marks a read speculative until a non-speculative waiter joins
  task automatic test_spec();
    mapping_t m;
    ref_t     exp;
    int       first;
    longint   merge_cycle;
    lat_min = 60;
    lat_max = 60;
    for (int phase = 0; phase < 3; phase++) begin
      m     = pick_map(phase % 2, 0);
      exp   = reference(m.space, m.base, 0, 0, 0);
      first = ar_log_user.size();
      @(negedge clk);
      present(0, phase, m.space, m.base, 0, 8'd5, phase == 1);
      merge_cycle = 0;
      if (phase == 2) begin
        while (ar_log_user.size() == first) @(negedge clk);
        wait_cycles(2);
        present(1, phase, m.space, m.base, 0, 8'd1, 1);
        wait_cycles(2);
        if (presenting[1] >= 0) $error("request did not merge into the walk in flight");
        merge_cycle = cycle;
      end
      wait_result(0, phase, 2000);
      if (ar_log_user.size() - first != exp.reads) begin
        $error("phase %0d: %0d reads, expected %0d", phase, ar_log_user.size() - first, exp.reads);
      end
      for (int i = first; i < ar_log_user.size(); i++) begin
        bit want;
        want = (phase == 0) || (phase == 2 && ar_log_cycle[i] <= merge_cycle);
        if (ar_log_user[i] != want) begin
          $error("phase %0d read %0d at %0d: ARUSER %0d, expected %0d", phase, i - first,
                 ar_log_cycle[i], ar_log_user[i], want);
        end
      end
      drain(2000);
    end
  endtask

  // Fences while a walk has its leaf read in flight, waits to issue, or is
  // outside the scope
  task automatic test_fence_directed();
    mapping_t m;
    longint   slot;
    int       reads_seen;
    int       reads_before;
    ref_t     exp;
    lat_min = 80;
    lat_max = 80;

    for (int kind = 0; kind < 3; kind++) begin
      m    = pick_map(kind % 2, 0);
      slot = m.slot;
      exp  = reference(m.space, m.base, 0, 0, 0);
      reads_before = ar_count;
      @(negedge clk);
      if (kind == 1) ar_stall = 100;
      present(0, kind, m.space, m.base, 0, 8'd1, 0);
      if (kind == 1) begin
        wait_cycles(6);
      end else begin
        reads_seen = ar_count;
        while (ar_count < reads_seen + exp.reads) @(negedge clk);
        wait_cycles(2);
      end
      if (kind != 2) mem[slot] = make_leaf(0, 0);
      flits.push_back('{kind: FlitScope, leaf: '0, last: 1, epoch: next_epoch + 1,
                      scope: '{
                          kind: (kind == 2) ? ScopeAddr : ScopeAddrAsid,
                          virt: 0,
                          vpn: (kind == 2) ? ~m.base : m.base,
                          asid: spaces[m.space].asid,
                          vmid: '0
                      }
                      });
      next_epoch++;
      groups++;
      wait_cycles(4);
      ar_stall = 0;
      wait_result(0, kind, 2000);
      if (stale_results != 0) $error("kind %0d: a result carried the old epoch", kind);
      if (kind == 2 && ar_count - reads_before != exp.reads) begin
        $error("walk outside the fence read %0d PTEs, expected %0d", ar_count - reads_before,
               exp.reads);
      end
      if (kind == 0 && ar_count - reads_before <= exp.reads) begin
        $error("walk hit by the fence did not restart");
      end
      drain(2000);
    end
    if (walks_checked_after_fence < 3) $error("walks after the fences were not checked");

    // A fence in the middle of a burst of results finds some walks done with
    // their result not yet sent, because the dropped results of four longer
    // walks, squashed as the short ones read their leaves, compete for the
    // result port. Those results must keep the old epoch.
    for (int round = 0; round < 6; round++) begin
      mapping_t burst[NumCtx];
      for (int i = 0; i < NumCtx; i++) begin
        burst[i] = pick_map(0, (i < NumCores) ? 2 : 0);
        for (int j = 0; j < i; j++) if (burst[j].base == burst[i].base) i--;
      end
      @(negedge clk);
      for (int i = 0; i < NumCtx; i++) begin
        present(i % NumCores, 4 + i / NumCores, 0, burst[i].base, 0, 8'd1, 0);
        if (i % NumCores == NumCores - 1) begin
          for (int k = 0; k < NumCores; k++) wait_taken(k, 50);
        end
      end
      while (!(rd_rsp_valid && rd_rsp_ctx < NumCores && step_level == 2)) @(negedge clk);
      for (int k = 0; k < NumCores; k++) ent[k][5].live = 0;
      for (int i = 0; i < NumCores; i++) begin
        if (!old_mem.exists(burst[i].slot)) old_mem[burst[i].slot] = mem[burst[i].slot];
        mem[burst[i].slot] = make_leaf(2, 0);
      end
      change_open = 1;
      wait_cycles(1 + round % 3);
      // The covering scope, then one that covers nothing here, either at
      // once or after the results hit by the first have left
      cover_epoch = next_epoch + 1;
      flits.push_back('{kind: FlitScope, leaf: '0, last: 0, epoch: next_epoch + 1,
                      scope: '{kind: ScopeAll, virt: 0, vpn: '0, asid: '0, vmid: '0}});
      if (round % 2) begin
        while (flits.size() != 0) @(negedge clk);
        wait_cycles(8);
      end
      flits.push_back('{kind: FlitScope, leaf: '0, last: 1, epoch: next_epoch + 2,
                      scope: '{kind: ScopeVmid, virt: 1, vpn: '0, asid: '0, vmid: '1}});
      next_epoch += 2;
      groups++;
      drain(3000);
    end
    if (stale_results == 0) $error("no fence landed on a finished walk");
  endtask

  // Walk rate for independent 4 KiB misses
  task automatic test_rate();
    int     start_done;
    longint start_cycle;
    real    rate;
    real    floor;
    lat_min = 40;
    lat_max = 40;
    auto_requests = 1;
    wait_cycles(500);
    start_done  = walks_done;
    start_cycle = cycle;
    wait_cycles(4000);
    rate  = real'(walks_done - start_done) / real'(cycle - start_cycle);
    // eight contexts, four reads of the latency plus a few cycles of step each
    floor = 0.8 * NumCtx / (4.0 * (lat_max + 8));
    $display(
        "walk rate: %0.4f walks per cycle (%0d walks in %0d cycles, 40-cycle memory, no walk caches)",
        rate, walks_done - start_done, cycle - start_cycle);
    if (rate < floor) $error("walk rate %0.4f below %0.4f", rate, floor);
    drain(3000);
  endtask

  // Reset in mid-traffic, then a request in the first cycle after reset
  task automatic test_reset();
    for (int i = 0; i < 3; i++) begin
      auto_requests = 1;
      auto_fences   = 1;
      wait_cycles($urandom_range(300, 1500));
      rst_n <= 1'b0;
      @(negedge clk);
      reset_models();
      present(0, 0, 0, hot[0].base, 0, 8'd0, 1);
      wait_cycles($urandom_range(1, 4));
      rst_n <= 1'b1;
      @(posedge clk);
      reset_models();
      present(0, 0, 0, hot[0].base, 0, 8'd0, 1);
      auto_requests = 0;
      auto_fences   = 0;
      wait_taken(0, 4);
      wait_result(0, 0, 2000);
    end
    auto_requests = 1;
    auto_fences   = 1;
    wait_cycles(2000);
    drain(5000);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("CYCLES=%d", cycles_limit)) cycles_limit = 20000;
    if (!$value$plusargs("LAT_MIN=%d", lat_min)) lat_min = 40;
    if (!$value$plusargs("LAT_MAX=%d", lat_max)) lat_max = 40;
    if (!$value$plusargs("AR_STALL=%d", ar_stall)) ar_stall = 0;
    if (!$value$plusargs("ACK_STALL=%d", ack_stall)) ack_stall = 0;
    if (!$value$plusargs("KILL=%d", kill_rate)) kill_rate = 0;
    if (!$value$plusargs("FENCE=%d", fence_rate)) fence_rate = 0;
    if (!$value$plusargs("HOT=%d", hot_rate)) hot_rate = 0;
    if (!$value$plusargs("BAD_BEATS=%d", bad_beat_rate)) bad_beat_rate = 0;
    in_order      = $test$plusargs("IN_ORDER");
    auto_requests = 0;
    auto_fences   = 0;
    ctrl          = '0;
    retire_ptr    = '0;
    cycle         = 0;
    rate_next     = 0;

    build_tables();
    reset_models();
    // an edge on the reset, so flops that start random are cleared too
    rst_n = 1'b1;
    #0;
    rst_n          = 1'b0;
    walk_req_valid = '0;
    walk_req       = '0;
    miss_live      = '0;
    miss_nonspec   = '0;
    inv_valid      = 1'b0;
    inv_flit       = '0;
    ack_ready      = 1'b0;
    ar_ready       = 1'b0;
    r_valid        = 1'b0;
    r              = '0;
    r_is_bad       = 1'b0;
    b_valid        = 1'b0;
    b              = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    case (test_name)
      "random": begin
        auto_requests = 1;
        auto_fences   = fence_rate != 0;
        wait_cycles(cycles_limit);
        drain(5000);
        if (walks_done < cycles_limit / 100) $error("only %0d walks checked", walks_done);
        if (hot_rate != 0 && cross_core_results == 0) $error("no walk was shared across cores");
        if (kill_rate != 0 && dropped_results == 0) $error("no walk was abandoned");
        if (fence_rate != 0 && walks_checked_after_fence == 0)
          $error("no walk checked after a fence");
        if (bad_beat_rate != 0 && bad_beats == 0) $error("no stray beat was sent");
      end
      "age":     test_age();
      "abandon": test_abandon();
      "spec":    test_spec();
      "fence":   test_fence_directed();
      "rate":    test_rate();
      "reset":   test_reset();
      default:   $fatal(1, "unknown test %s", test_name);
    endcase

    if (acks != groups) $error("%0d acknowledgments for %0d groups", acks, groups);
    // stray R and B beats in one cycle give one pulse
    if (err_unexpected_seen != stray_cycles) begin
      $error("%0d unexpected-ID pulses for %0d cycles with stray beats", err_unexpected_seen,
             stray_cycles);
    end
    if (err_response_seen != error_beats) begin
      $error("%0d error pulses for %0d error responses", err_response_seen, error_beats);
    end
    $display(
        "%s: %0d walks checked (%0d faults), %0d merged, %0d across cores, %0d dropped, %0d stale, %0d squashes, %0d groups, %0d reads (%0d speculative), %0d error beats, %0d stray beats",
        test_name, walks_done, fault_results, merged_results, cross_core_results, dropped_results,
        stale_results, kills, groups, ar_count, ar_spec, error_beats, bad_beats);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    int limit;
    if (!$value$plusargs("WATCHDOG=%d", limit)) limit = 200000;
    forever begin
      @(posedge clk);
      if (cycle > limit) $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

endmodule
