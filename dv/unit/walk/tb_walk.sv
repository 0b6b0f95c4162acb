// Walk scheduler, walker and AXI master with core, memory and fence models
module tb_walk;
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;

  localparam gdt_cfg_t Cfg = ReleaseCfg;
  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned NumCtx = Cfg.WalkContexts;
  localparam int unsigned Entries = MaxMissEntries;
  localparam int unsigned NumIds = 2 ** AxiIdWidth;
  // Spaces 0 to 3 are single-stage and the rest are guests: Sv48 and Sv39
  // over Sv48x4, Sv48 over hgatp Bare and vsatp Bare over Sv48x4.
  localparam int unsigned NumSpaces = 8;
  localparam int unsigned RateSpace = 3;
  localparam int unsigned FirstGuest = 4;
  localparam int unsigned NestedSpace = 4;
  localparam longint PteV = 64'h1;
  localparam int unsigned MaxTrace = 8;

  typedef enum int {
    OutLeaf,
    OutPage,
    OutGuestImplicit,
    OutGuestFinal,
    OutAccess,
    NumOutcomes
  } outcome_e;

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
  logic                                             at_req_valid;
  logic                                             at_req_ready;
  logic                                             at_req_spec;
  ctx_id_t                                          at_req_ctx;
  pa_t                                              at_req_addr;
  logic      [        XLEN-1:0]                     at_req_compare;
  logic      [        XLEN-1:0]                     at_req_swap;
  logic                                             at_rsp_valid;
  ctx_id_t                                          at_rsp_ctx;
  logic                                             at_rsp_error;
  logic      [        XLEN-1:0]                     at_rsp_data;
  logic                                             done_atomic;
  logic      [        XLEN-1:0]                     done_pte;
  logic      [                1:0]                  done_pte_new;

  logic                                             step_valid;
  ctx_id_t                                          step_ctx;
  logic      [        XLEN-1:0]                     step_pte;
  logic                                             step_error;
  walk_state_t                                      step_state;
  walk_info_t                                       step_info;
  logic                                             done_valid;
  ctx_id_t                                          done_ctx;
  logic                                             done_end;
  walk_state_t                                      done_state;
  walk_end_t                                        done_result;
  logic                                             done_gleaf_valid;
  vpn_t                                             done_gleaf_page;
  logic      [  LevelWidth-1:0]                     done_gleaf_level;
  logic                                             done_fill_valid;
  wc_entry_t                                        done_fill;
  logic      [    NumCores-1:0]                     wc_fill_valid;
  logic      [    NumCores-1:0]                     wc_fill_ready;
  wc_fill_t  [    NumCores-1:0]                     wc_fill;

  logic                                             aw_valid;
  logic                                             aw_ready;
  logic                                             w_ready;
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
      .wc_fill_valid_i (wc_fill_valid),
      .wc_fill_ready_o (wc_fill_ready),
      .wc_fill_i       (wc_fill),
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
      .at_req_valid_o  (at_req_valid),
      .at_req_ready_i  (at_req_ready),
      .at_req_spec_o   (at_req_spec),
      .at_req_ctx_o    (at_req_ctx),
      .at_req_addr_o   (at_req_addr),
      .at_req_compare_o(at_req_compare),
      .at_req_swap_o   (at_req_swap),
      .at_rsp_valid_i  (at_rsp_valid),
      .at_rsp_ctx_i    (at_rsp_ctx),
      .at_rsp_error_i  (at_rsp_error),
      .at_rsp_data_i   (at_rsp_data),
      .step_valid_o    (step_valid),
      .step_ctx_o      (step_ctx),
      .step_pte_o      (step_pte),
      .step_error_o    (step_error),
      .step_state_o    (step_state),
      .step_info_o     (step_info),
      .done_valid_i    (done_valid),
      .done_ctx_i      (done_ctx),
      .done_end_i      (done_end),
      .done_state_i    (done_state),
      .done_result_i   (done_result),
      .done_gleaf_valid_i(done_gleaf_valid),
      .done_gleaf_page_i (done_gleaf_page),
      .done_gleaf_level_i(done_gleaf_level),
      .done_fill_valid_i (done_fill_valid),
      .done_fill_i       (done_fill),
      .done_atomic_i     (done_atomic),
      .done_pte_i        (done_pte),
      .done_pte_new_i    (done_pte_new)
  );

  gdt_walker u_walker (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .step_valid_i    (step_valid),
      .step_ctx_i      (step_ctx),
      .step_pte_i      (step_pte),
      .step_error_i    (step_error),
      .step_state_i    (step_state),
      .step_info_i     (step_info),
      .done_valid_o    (done_valid),
      .done_ctx_o      (done_ctx),
      .done_end_o      (done_end),
      .done_state_o    (done_state),
      .done_result_o   (done_result),
      .done_gleaf_valid_o(done_gleaf_valid),
      .done_gleaf_page_o (done_gleaf_page),
      .done_gleaf_level_o(done_gleaf_level),
      .done_fill_valid_o (done_fill_valid),
      .done_fill_o       (done_fill),
      .done_atomic_o     (done_atomic),
      .done_pte_o        (done_pte),
      .done_pte_new_o    (done_pte_new)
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
      .at_req_valid_i     (at_req_valid),
      .at_req_ready_o     (at_req_ready),
      .at_req_spec_i      (at_req_spec),
      .at_req_ctx_i       (at_req_ctx),
      .at_req_addr_i      (at_req_addr),
      .at_req_compare_i   (at_req_compare),
      .at_req_swap_i      (at_req_swap),
      .at_rsp_valid_o     (at_rsp_valid),
      .at_rsp_ctx_o       (at_rsp_ctx),
      .at_rsp_error_o     (at_rsp_error),
      .at_rsp_data_o      (at_rsp_data),
      .axi_aw_valid_o     (aw_valid),
      .axi_aw_ready_i     (aw_ready),
      .axi_aw_o           (aw),
      .axi_w_valid_o      (w_valid),
      .axi_w_ready_i      (w_ready),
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
  bit    fills_on;  // promote the walk-cache entries of every result
  int    fill_drop;  // percent of results whose owner is squashed before promotion
  int    fill_delay;  // cycles from a result to its promotion, at most
  bit    ad_on;  // CTRL.AD_HARDWARE
  int    clean_rate;  // percent of leaves made with A (and D) clear
  int    commit_rate;  // percent of update outcomes whose requester reaches the head
  int    atomic_error_rate;  // percent of AtomicCompares answered with an error
  int    atomic_clash_rate;  // percent of AtomicCompares that another agent's write beats
  int    atomic_r_delay;  // cycles to the R beat of an AtomicCompare, 0 for the read latency
  int    atomic_b_delay;  // cycles to its B, 0 for the read latency
  bit    flit_gaps;  // idle cycles between queued flits at random
  // checked results by space, outcome and the level of the fault
  int    seen[NumSpaces][NumOutcomes][4];

  // ---------------------------------------------------------------------------
  // Page tables
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [3:0] mode;
    int         top;
    ppn_t       root;       // a guest physical page under Sv48x4
    asid_t      asid;
    bit         shared;
    bit         virt;
    vmid_t      vmid;
    logic [3:0] g_mode;
    ppn_t       g_root;
    bit         g_mxr;
  } space_t;

  typedef struct {
    int     space;
    vpn_t   base;
    int     level;
    longint slot;
  } mapping_t;

  typedef struct {
    bit         fault;
    cause_e     cause;
    bit         implicit;
    longint     gpa;
    tlb_entry_t entry;
    int         reads;
    int         fault_level;  // VS level, or G level for a guest-page fault
    bit         huge;         // a 512 GiB leaf, answered but never cached
    bit         update;
    ad_kind_e   ad_kind;
    // G-stage PTEs read, for fences by guest physical address
    int         traced;
    longint     trace_slot [MaxTrace*4];
    int         trace_level[MaxTrace*4];
    bit         trace_leaf [MaxTrace*4];
    longint     trace_gpa  [MaxTrace*4];
    int         gleaves;
    longint     gleaf_page [MaxTrace];
    int         gleaf_level[MaxTrace];
  } ref_t;

  typedef struct {
    bit     fault;
    cause_e cause;
    longint hpa;
    int     level;
    logic [63:0] pte;
    bit     update;
  } g_ref_t;

  logic     [63:0] mem           [longint];
  logic     [63:0] old_mem       [longint];  // values before the change a fence covers
  bit              poison        [longint];
  space_t          spaces        [NumSpaces];
  mapping_t        maps          [        $];
  mapping_t        hot           [        $];
  longint          next_table;
  longint          next_gpa_table[NumSpaces];
  longint          rate_pages;

  function automatic logic [63:0] read_word(longint addr, bit before_change);
    if (before_change && old_mem.exists(addr)) return old_mem[addr];
    if (mem.exists(addr)) return mem[addr];
    return '0;
  endfunction

  function automatic longint vpn_part(vpn_t vpn, int level);
    return (longint'(vpn) >> (9 * level)) & 511;
  endfunction

  function automatic bit two_stage(int space);
    return spaces[space].virt && spaces[space].g_mode == HgatpSv48x4;
  endfunction

  function automatic longint unsigned level_pages(int level);
    return 64'd1 << (9 * level);
  endfunction

  // Guest memory sits at a fixed distance from its host memory, so every
  // G-stage leaf of a space is aligned at every level.
  function automatic longint guest_offset(int space);
    return longint'(space) << 38;
  endfunction

  function automatic longint g_slot_addr(longint table_ppn, longint gpa_page, int level);
    if (level == 3) return table_ppn * 4096 + ((gpa_page >> 27) & 2047) * 8;
    return table_ppn * 4096 + ((gpa_page >> (9 * level)) & 511) * 8;
  endfunction

  function automatic logic [63:0] make_gleaf(int space, longint gpa_page, int level,
                                             bit table_page);
    logic [63:0] pte;
    longint      hpa_page;
    hpa_page   = (gpa_page + guest_offset(space)) >> (9 * level) << (9 * level);
    pte        = '0;
    pte[53:10] = hpa_page;
    pte[0]     = 1'b1;
    pte[1]     = 1'b1;
    pte[2]     = $urandom_range(0, 1);
    pte[3]     = $urandom_range(0, 1);
    pte[4]     = 1'b1;
    pte[6]     = 1'b1;
    pte[7]     = $urandom_range(0, 3) != 0;
    if (clean_rate != 0 && $urandom_range(0, 99) < clean_rate) pte[7:6] = $urandom_range(0, 2);
    // An execute-only page is readable by the walk under mstatus.MXR only,
    // so pages of VS-stage tables are execute-only only in that space.
    if ($urandom_range(0, 11) == 0 && (spaces[space].g_mxr || !table_page)) pte[3:1] = 3'b100;
    return pte;
  endfunction

  // Host page of a guest physical page, making G-stage tables and a leaf at
  // the wanted level on the way. Returns -1 when nothing maps it.
  function automatic longint g_map(int space, longint gpa_page, bit create, int want_level,
                                   bit table_page = 0);
    longint        table_ppn;
    longint        addr;
    logic   [63:0] pte;
    table_ppn = spaces[space].g_root;
    for (int l = 3; l >= 0; l--) begin
      addr = g_slot_addr(table_ppn, gpa_page, l);
      pte  = read_word(addr, 0);
      if (pte == '0) begin
        if (!create) return -1;
        if (l <= want_level) begin
          pte = make_gleaf(space, gpa_page, l, table_page);
          mem[addr] = pte;
          return pte[53:10] + gpa_page % level_pages(l);
        end
        pte = (next_table << 10) | PteV;
        next_table++;
        mem[addr] = pte;
      end else if (pte[1] || pte[3]) begin
        return pte[53:10] + gpa_page % level_pages(l);
      end else if (!pte[0] || pte[7:4] != 0) begin
        return -1;
      end
      table_ppn = pte[53:10];
    end
    return -1;
  endfunction

  function automatic int random_g_level(bit data);
    int draw;
    draw = $urandom_range(0, 99);
    if (data && draw < 4) return 3;
    if (draw < 15) return 2;
    if (draw < 40) return 1;
    return 0;
  endfunction

  // Host address of a table address of a space
  function automatic longint table_hpa(int space, longint gpa, bit create);
    longint page;
    if (!two_stage(space)) return gpa;
    page = g_map(space, gpa >> 12, create, random_g_level(0), 1);
    return (page < 0) ? -1 : page * 4096 + gpa % 4096;
  endfunction

  function automatic longint new_table(int space);
    if (two_stage(space)) return next_gpa_table[space]++;
    return next_table++;
  endfunction

  // Host address of the PTE at a level for a VPN, making pointer tables on
  // the way. Returns -1 when a leaf or a broken PTE is in the way.
  function automatic longint pte_slot(int space, vpn_t vpn, int level, bit create);
    longint        table_ppn;
    longint        addr;
    logic   [63:0] pte;
    table_ppn = spaces[space].root;
    for (int l = spaces[space].top; l > level; l--) begin
      addr = table_hpa(space, table_ppn * 4096 + vpn_part(vpn, l) * 8, create);
      if (addr < 0) return -1;
      pte = read_word(addr, 0);
      if (pte == '0) begin
        if (!create) return -1;
        pte = (new_table(space) << 10) | PteV;
        if ($urandom_range(0, 15) == 0) pte[5] = 1'b1;
        mem[addr] = pte;
      end else if (!pte[0] || pte[1] || pte[3] || pte[7:6] != 0 || pte[4]) begin
        return -1;
      end
      table_ppn = pte[53:10];
    end
    return table_hpa(space, table_ppn * 4096 + vpn_part(vpn, level) * 8, create);
  endfunction

  // A good leaf at a level, then maybe one fault of the kinds a walker checks.
  // A guest leaf under Sv48x4 points into the 50-bit guest physical space,
  // unless it breaks the width on purpose.
  function automatic logic [63:0] make_leaf(int level, bit allow_faults, bit guest = 0);
    logic [63:0] pte;
    logic [ 2:0] rwx;
    logic [43:0] ppn;
    do rwx = $urandom_range(1, 7); while (rwx[1] && !rwx[0]);
    ppn = guest ? {6'h0, 6'($urandom()), $urandom()} : {12'h00a, $urandom()};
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
    if (clean_rate != 0 && $urandom_range(0, 99) < clean_rate) pte[7:6] = $urandom_range(0, 2);
    if (allow_faults && $urandom_range(0, 7) == 0) begin
      case ($urandom_range(
          0, guest ? 7 : 6
      ))
        0: pte[0] = 1'b0;
        1: pte[3:1] = 3'b010;
        2: pte[$urandom_range(54, 63)] = 1'b1;
        3: pte[6] = 1'b0;
        4: pte[7] = 1'b0;
        5: if (level > 0) pte[10+$urandom_range(0, 9*level-1)] = 1'b1;
        6: if (level == 0) pte[3:1] = 3'b000;
        default: pte[53:48] = $urandom_range(1, 63);
      endcase
    end
    return pte;
  endfunction

  // A VPN in the space's range: Sv39 and Sv48 copy their top bit upward
  function automatic vpn_t canonical_vpn(int space, vpn_t vpn);
    if (spaces[space].mode == SatpSv39) vpn[37:26] = '0;
    else if (spaces[space].mode == SatpSv48) vpn[37:36] = {2{vpn[35]}};
    return vpn;
  endfunction

  function automatic vpn_t random_vpn(int space);
    return canonical_vpn(space, vpn_t'({$urandom(), $urandom()}));
  endfunction

  task automatic add_group(int space, int level, int pages);
    vpn_t     group;
    vpn_t     vpn;
    longint   slot;
    longint   gpa_page;
    mapping_t m;
    group = random_vpn(space);
    for (int i = 0; i < pages; i++) begin
      vpn = group;
      vpn = vpn >> (9 * (level + 1)) << (9 * (level + 1));
      vpn |= vpn_t'($urandom_range(0, 511)) << (9 * level);
      vpn = canonical_vpn(space, vpn);
      if (spaces[space].mode == SatpBare) begin
        // vsatp Bare: the guest VA is the guest physical address
        if (g_map(space, longint'(vpn), 1, level) < 0) continue;
        m = '{space: space, base: vpn >> (9 * level) << (9 * level), level: level, slot: -1};
        maps.push_back(m);
        continue;
      end
      slot = pte_slot(space, vpn, level, 1);
      if (slot < 0 || mem.exists(slot)) continue;
      mem[slot] = make_leaf(level, 1, two_stage(space));
      if (two_stage(space)) begin
        gpa_page = mem[slot][53:10];
        void'(g_map(space, gpa_page, 1, random_g_level(1)));
      end
      m = '{space: space, base: vpn, level: level, slot: slot};
      maps.push_back(m);
    end
  endtask

  task automatic build_tables();
    next_table = 64'h100;
    for (int s = 0; s < NumSpaces; s++) begin
      spaces[s].virt   = s >= FirstGuest;
      spaces[s].mode   = (s == 2 || s == 5) ? SatpSv39 : (s == 7) ? SatpBare : SatpSv48;
      spaces[s].top    = (spaces[s].mode == SatpSv39) ? 2 : 3;
      spaces[s].asid   = asid_t'(s + 5);
      spaces[s].shared = (s != 2 && s != 5);
      spaces[s].vmid   = spaces[s].virt ? vmid_t'(s - 1) : '0;
      spaces[s].g_mode = (s == 4 || s == 5 || s == 7) ? HgatpSv48x4 : SatpBare;
      spaces[s].g_mxr  = s == 5;
      spaces[s].g_root = '0;
      if (two_stage(s)) begin
        next_table       = (next_table + 3) / 4 * 4;
        spaces[s].g_root = ppn_t'(next_table);
        next_table += 4;
      end
      next_gpa_table[s] = 64'h40000 + 64'h1000 * s;
      spaces[s].root    = ppn_t'(new_table(s));
      if (two_stage(s) && spaces[s].mode != SatpBare) begin
        void'(g_map(s, spaces[s].root, 1, random_g_level(0), 1));
      end
    end
    for (int s = 0; s < NumSpaces; s++) begin
      if (s == RateSpace) continue;
      for (int g = 0; g < 6; g++) add_group(s, 0, 24);
      for (int g = 0; g < 3; g++) add_group(s, 1, 8);
      for (int g = 0; g < 2; g++) add_group(s, 2, 4);
      if (spaces[s].top == 3) add_group(s, 3, 2);
    end

    // broken pointers and bus errors on a few single-stage paths
    for (int i = 0; i < 3; i++) begin
      mapping_t m;
      longint   slot;
      int       level;
      do m = maps[$urandom_range(0, maps.size()-1)]; while (m.space >= FirstGuest);
      level = $urandom_range(m.level, spaces[m.space].top);
      slot  = pte_slot(m.space, m.base, level, 0);
      if (slot < 0) continue;
      case (i % 3)
        0: poison[slot] = 1'b1;
        1: if (level > m.level) mem[slot] = mem[slot] | 64'h40;
        default: if (level > m.level) mem[slot] = mem[slot] | (64'h1 << 58);
      endcase
    end

    // Broken G-stage PTEs and poisoned reads in the guests. The G-stage
    // tables of a guest's VS-stage tables are shared by most of its walks,
    // so only the 4 KiB G-stage leaf of a last-level VS-stage table is
    // broken, and any PTE on the way to a final page.
    for (int i = 0; i < 48; i++) begin
      mapping_t m;
      ref_t     walk;
      int       pick;
      int       picks[$];
      do m = maps[$urandom_range(0, maps.size()-1)];
      while (!two_stage(m.space) || (m.space != FirstGuest + i % 4 && i % 4 != 2));
      walk = reference(m.space, m.base, 0, 0, 0);
      if (walk.fault) continue;
      for (int t = 0; t < walk.traced; t++) begin
        if (walk.trace_gpa[t] == walk.gpa >> 12) begin
          picks.push_back(t);
          if (t > 0 && (i % 8 < 2) && walk.trace_gpa[t-1] != walk.gpa >> 12 &&
              walk.trace_level[t-1] == 0 && walk.trace_gpa[t-1] != longint'(spaces[m.space].root)) begin
            picks.delete();
            picks.push_back(t - 1);
            break;
          end
        end
      end
      if (picks.size() == 0) continue;
      pick = picks[$urandom_range(0, picks.size() - 1)];
      break_pte(walk.trace_slot[pick], walk.trace_level[pick], walk.trace_leaf[pick]);
      if (i % 5 == 0 && m.level < spaces[m.space].top) begin
        longint slot;
        slot = pte_slot(m.space, m.base, $urandom_range(m.level + 1, spaces[m.space].top), 0);
        // a VS-stage table beyond the guest physical width
        if (slot >= 0 && $urandom_range(0, 1)) mem[slot] |= longint'($urandom_range(1, 63)) << 48;
        else if (slot >= 0) break_pte(slot, 1, 0);
      end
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

  // One flaw of the kinds the G-stage checks, or a bus error
  function automatic void break_pte(longint slot, int level, bit leaf);
    mem[slot] = read_word(slot, 0);
    case ($urandom_range(0, 7))
      0: mem[slot][0] = 1'b0;
      1: mem[slot][63] = 1'b1;
      2: poison[slot] = 1'b1;
      3: if (leaf) mem[slot][4] = 1'b0; else mem[slot][6] = 1'b1;
      4: if (leaf) mem[slot][6] = 1'b0; else mem[slot][4] = 1'b1;
      5: if (leaf && level > 0) mem[slot][10] = 1'b1; else mem[slot][7] = 1'b1;
      6: if (leaf) mem[slot][7] = 1'b0; else mem[slot][3:1] = 3'b010;
      default: if (leaf) mem[slot][3:1] = 3'b100; else mem[slot][2:1] = 2'b10;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Reference walk, from the privileged specification
  // ---------------------------------------------------------------------------
  // G-stage translation of one guest physical address. A read of a VS-stage
  // table is a load, so it needs R, or X under mstatus.MXR; the final
  // address needs D when the walk needs it.
  function automatic g_ref_t g_translate(int space, longint gpa, bit implicit, bit needs_d,
                                         bit before_change, inout ref_t res);
    g_ref_t        g;
    longint        table_ppn;
    longint        addr;
    logic   [63:0] pte;
    longint        ppn;
    bit            bad;
    g         = '{default: 0};
    g.cause   = CauseLoadGuestPage;
    table_ppn = spaces[space].g_root >> 2 << 2;
    for (int l = 3; l >= 0; l--) begin
      addr = g_slot_addr(table_ppn, gpa >> 12, l);
      res.reads++;
      g.level = l;
      if (poison.exists(addr)) begin
        g.fault = 1;
        g.cause = CauseLoadAccess;
        return g;
      end
      pte = read_word(addr, before_change);
      ppn = pte[53:10];
      if (res.traced < MaxTrace * 4) begin
        res.trace_slot[res.traced]  = addr;
        res.trace_level[res.traced] = l;
        res.trace_leaf[res.traced]  = pte[1] || pte[3];
        res.trace_gpa[res.traced]   = gpa >> 12;
        res.traced++;
      end
      bad = !pte[0] || (pte[2] && !pte[1]) || pte[63:54] != 0;
      if (!bad && (pte[1] || pte[3])) begin
        if (ppn % level_pages(l) != 0 || !pte[4]) bad = 1;
        if (implicit && !(pte[1] || (spaces[space].g_mxr && pte[3]))) bad = 1;
        // a clear A or D is an update point under hardware A/D update
        g.update = !pte[6] || (!implicit && needs_d && !pte[7]);
        if (g.update && !ad_on) bad = 1;
        if (!bad) begin
          res.gleaf_page[res.gleaves]  = gpa >> 12;
          res.gleaf_level[res.gleaves] = l;
          res.gleaves++;
          g.hpa = (ppn + (gpa >> 12) % level_pages(l)) * 4096 + gpa % 4096;
          g.pte = pte;
          return g;
        end
      end else if (!bad) begin
        if (l == 0 || pte[7] || pte[6] || pte[4]) bad = 1;
      end
      if (bad) begin
        g.fault = 1;
        return g;
      end
      table_ppn = ppn;
    end
    g.fault = 1;
    return g;
  endfunction

  function automatic ref_t guest_fault(ref_t res, longint gpa, bit implicit, int level);
    res.fault       = 1;
    res.cause       = CauseLoadGuestPage;
    res.implicit    = implicit;
    res.gpa         = gpa;
    res.fault_level = level;
    return res;
  endfunction

  // A commit walk's requester is a load or, when the walk needs D, a store,
  // in S-mode with SUM set, so the leaf must allow R or W. Every update it is
  // allowed has been made by the time its result is checked.
  function automatic ref_t reference(int space, vpn_t vpn, bit needs_d, int core,
                                     bit before_change, bit commit = 0);
    ref_t          res;
    g_ref_t        g;
    longint        table_ppn;
    longint        pte_gpa;
    longint        addr;
    logic   [63:0] pte;
    longint        ppn;
    longint        gpa_page;
    bit            path_global;
    bit            nested;
    int            level;
    int            entry_lvl;
    res          = '{default: '0};
    res.cause    = CauseLoadPage;
    path_global  = 0;
    nested       = two_stage(space);
    table_ppn    = spaces[space].root;
    res.entry.asid = spaces[space].asid;
    res.entry.core = core_id_t'(core);
    res.entry.virt = spaces[space].virt;
    res.entry.vmid = spaces[space].vmid;
    if ((spaces[space].mode == SatpSv39 && vpn[37:26] != '0 && vpn[37:26] != '1) ||
        (spaces[space].mode == SatpSv48 && vpn[37:35] != '0 && vpn[37:35] != '1)) begin
      res.fault = 1;
      return res;
    end

    // vsatp and hgatp Bare: the guest VA is the host address
    if (spaces[space].mode == SatpBare && !nested) begin
      res.entry.level   = Level1G;
      res.entry.vs_level = Level1G;
      res.entry.vpn     = vpn & level_mask(Level1G);
      res.entry.ppn     = longint'(vpn) >> 18 << 18;
      res.entry.perm    = '1;
      res.entry.gperm   = '1;
      res.entry.vs_bare = 1;
      res.gpa           = longint'(vpn) * 4096;
      return res;
    end

    // vsatp Bare: a G-stage walk of the guest VA
    if (spaces[space].mode == SatpBare) begin
      res.entry.perm    = '1;
      res.entry.vs_bare = 1;
      g = g_translate(space, longint'(vpn) * 4096, 0, needs_d, before_change, res);
      if (!g.fault && g.update) begin
        res.update         = 1;
        res.ad_kind        = AdGLeaf;
        res.entry.perm.d   = g.pte[7];
        res.entry.gperm    = '{r: g.pte[1], w: g.pte[2], x: g.pte[3]};
        res.gpa            = longint'(vpn) * 4096;
        return res;
      end
      if (g.fault) begin
        res.fault       = 1;
        res.cause       = g.cause;
        res.fault_level = g.level;
        if (g.cause == CauseLoadGuestPage) res = guest_fault(res, longint'(vpn) * 4096, 0, g.level);
        return res;
      end
      entry_lvl          = (g.level > 2) ? 2 : g.level;
      res.entry.level    = level_e'(entry_lvl);
      res.entry.vs_level = level_e'(entry_lvl);
      res.huge           = g.level == 3;
      res.entry.vpn      = vpn & level_mask(res.entry.level);
      res.entry.ppn      = (g.hpa >> 12) >> (9 * entry_lvl) << (9 * entry_lvl);
      res.entry.perm     = '{r: 1, w: 1, x: 1, u: 1, a: 1, d: g.pte[7]};
      res.entry.gperm    = '{r: g.pte[1], w: g.pte[2], x: g.pte[3]};
      res.entry.vs_bare  = 1;
      res.gpa            = longint'(vpn) * 4096;
      return res;
    end

    for (level = spaces[space].top; level >= 0; level--) begin
      pte_gpa = table_ppn * 4096 + vpn_part(vpn, level) * 8;
      addr    = pte_gpa;
      if (nested) begin
        if (pte_gpa >> 50 != 0) begin
          res = guest_fault(res, pte_gpa, 1, level);
          return res;
        end
        g = g_translate(space, pte_gpa, 1, 0, before_change, res);
        if (!g.fault && g.update) begin
          res.update  = 1;
          res.ad_kind = AdTable;
          return res;
        end
        if (g.fault) begin
          res.fault       = 1;
          res.cause       = g.cause;
          res.fault_level = g.level;
          if (g.cause == CauseLoadGuestPage) res = guest_fault(res, pte_gpa, 1, g.level);
          return res;
        end
        addr = g.hpa;
      end
      res.reads++;
      res.fault_level = level;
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
        if (ppn % level_pages(level) != 0) break;
        if (!ad_on && (!pte[6] || (needs_d && !pte[7]))) break;
        gpa_page        = ppn + longint'(vpn) % level_pages(level);
        if (!pte[6] || (needs_d && !pte[7])) begin
          res.entry.perm   = '{r: pte[1], w: pte[2], x: pte[3], u: pte[4], a: 1, d: pte[7]};
          res.gpa          = spaces[space].virt ? gpa_page * 4096 : 0;
          // the table page of an allowed leaf must be writable at the G-stage
          if (commit && nested && (needs_d ? pte[2] : pte[1]) && !g.pte[2]) begin
            res = guest_fault(res, pte_gpa, 1, g.level);
            return res;
          end
          res.update  = 1;
          res.ad_kind = AdVsLeaf;
          return res;
        end
        // A guest entry keeps the size of its VS-stage leaf, which has none
        // to keep at 512 GiB, so such a leaf is never cached.
        entry_lvl          = (level > 2) ? 2 : level;
        res.entry.vs_level = level_e'(entry_lvl);
        res.huge           = level == 3;
        res.entry.perm  = '{r: pte[1], w: pte[2], x: pte[3], u: pte[4], a: pte[6], d: pte[7]};
        res.entry.g     = path_global;
        res.entry.gperm = spaces[space].virt ? 3'b111 : 3'b000;
        res.gpa         = spaces[space].virt ? gpa_page * 4096 : 0;
        if (nested) begin
          if (gpa_page >> 38 != 0) begin
            res = guest_fault(res, gpa_page * 4096, 0, level);
            return res;
          end
          g = g_translate(space, gpa_page * 4096, 0, needs_d, before_change, res);
          if (!g.fault && g.update) begin
            res.update       = 1;
            res.ad_kind      = AdGLeaf;
            res.entry.perm.d = pte[7] && g.pte[7];
            res.entry.gperm  = '{r: g.pte[1], w: g.pte[2], x: g.pte[3]};
            return res;
          end
          if (g.fault) begin
            res.fault       = 1;
            res.cause       = g.cause;
            res.gpa         = 0;
            res.fault_level = g.level;
            if (g.cause == CauseLoadGuestPage) res = guest_fault(res, gpa_page * 4096, 0, g.level);
            return res;
          end
          if (g.level < entry_lvl) entry_lvl = g.level;
          gpa_page          = g.hpa >> 12;
          res.entry.perm.d  = pte[7] && g.pte[7];
          res.entry.gperm   = '{r: g.pte[1], w: g.pte[2], x: g.pte[3]};
        end
        res.entry.level = level_e'(entry_lvl);
        res.entry.vpn   = vpn & level_mask(res.entry.level);
        res.entry.ppn   = gpa_page >> (9 * entry_lvl) << (9 * entry_lvl);
        return res;
      end
      if (level == 0 || pte[7] || pte[6] || pte[4]) break;
      table_ppn = ppn;
    end
    res.fault = 1;
    res.gpa   = 0;
    return res;
  endfunction

  function automatic outcome_e outcome_of(walk_rsp_t rsp);
    if (!rsp.fault) return OutLeaf;
    if (rsp.cause == CauseLoadAccess) return OutAccess;
    if (rsp.cause == CauseLoadPage) return OutPage;
    return rsp.implicit ? OutGuestImplicit : OutGuestFinal;
  endfunction

  // Every outcome of the nested walks, and the faults of both stages at
  // every level
  task automatic check_cover();
    int g_levels[4];
    int vs_levels[4];
    for (int sp = FirstGuest; sp < NumSpaces; sp++) begin
      int total[NumOutcomes];
      for (int o = 0; o < NumOutcomes; o++) begin
        total[o] = 0;
        for (int l = 0; l < 4; l++) total[o] += seen[sp][o][l];
      end
      $display("space %0d: %0d leaves, %0d page, %0d implicit and %0d final guest-page, %0d access faults",
               sp, total[OutLeaf], total[OutPage], total[OutGuestImplicit], total[OutGuestFinal],
               total[OutAccess]);
      if (total[OutLeaf] == 0) $error("space %0d: no translation", sp);
      if (spaces[sp].mode != SatpBare && total[OutPage] == 0) $error("space %0d: no page fault", sp);
      if (two_stage(sp) && total[OutGuestFinal] == 0) $error("space %0d: no guest-page fault", sp);
      if (two_stage(sp) && spaces[sp].mode != SatpBare && total[OutGuestImplicit] == 0)
        $error("space %0d: no implicit guest-page fault", sp);
    end
    for (int l = 0; l < 4; l++) begin
      g_levels[l]  = 0;
      vs_levels[l] = 0;
      for (int sp = FirstGuest; sp < NumSpaces; sp++) begin
        g_levels[l]  += seen[sp][OutGuestImplicit][l] + seen[sp][OutGuestFinal][l];
        vs_levels[l] += seen[sp][OutPage][l];
      end
      if (g_levels[l] == 0) $error("no guest-page fault at G-stage level %0d", l);
      if (vs_levels[l] == 0) $error("no guest page fault at VS-stage level %0d", l);
    end
  endtask

  function automatic bit same_result(walk_rsp_t rsp, ref_t exp, bit check_core);
    if (rsp.fault != exp.fault || rsp.update != exp.update) return 0;
    // an update outcome carries the leaves found so far
    if (exp.update) begin
      if (rsp.ad_kind != exp.ad_kind || rsp.cause != CauseNone) return 0;
      if (exp.ad_kind == AdTable) return 1;
      if (rsp.entry.perm != exp.entry.perm || rsp.entry.vs_bare != exp.entry.vs_bare) return 0;
      if (exp.ad_kind == AdVsLeaf) return 1;
      return rsp.entry.gperm == exp.entry.gperm && rsp.gpa == pa_t'(exp.gpa);
    end
    if (rsp.gpa != pa_t'(exp.gpa) || rsp.implicit != exp.implicit) return 0;
    // a fault of the final translation reports the VS-stage leaf
    if (exp.fault) begin
      return rsp.cause == exp.cause && rsp.entry.perm == exp.entry.perm &&
             rsp.entry.vs_bare == exp.entry.vs_bare;
    end
    if (rsp.cause != CauseNone) return 0;
    if (check_core && rsp.entry.core != exp.entry.core) return 0;
    return rsp.entry.vpn == exp.entry.vpn && rsp.entry.level == exp.entry.level &&
           rsp.entry.vs_level == exp.entry.vs_level && rsp.huge_leaf == exp.huge &&
           rsp.entry.ppn == exp.entry.ppn && rsp.entry.perm == exp.entry.perm &&
           rsp.entry.g == exp.entry.g && rsp.entry.asid == exp.entry.asid &&
           rsp.entry.virt == exp.entry.virt && rsp.entry.vmid == exp.entry.vmid &&
           rsp.entry.gperm == exp.entry.gperm && rsp.entry.vs_bare == exp.entry.vs_bare;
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
    bit       commit;  // at the head: its walk may update A and D
  } entry_t;

  entry_t ent                       [NumCores] [Entries];
  walk_rsp_t last_rsp               [NumCores] [Entries];
  int     presenting                [NumCores];
  int     requeue                   [NumCores] [      $];
  longint accept_cycle              [NumCores] [Entries];
  longint cycle;
  int     walks_done;
  int     update_results;
  int     commit_walks;
  int     commit_results;
  int     atomics;
  int     atomic_errors;
  int     atomic_clashes;
  int     ad_kinds[3];
  int     walks_checked_after_fence;
  int     merged_results;
  int     cross_core_results;
  int     dropped_results;
  int     stale_results;
  int     fault_results;
  int     kills;
  int     core_sel;
  int     fills_sent;
  int     fills_queued;
  int     vs_hits;
  int     g_hits;
  int     gpa_hits;
  // walk-cache fills waiting in each core's shadow buffer, in retire order
  typedef struct {
    wc_fill_t fill;
    longint   due;
  } queued_fill_t;
  queued_fill_t fill_queue[NumCores][$];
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
        start: cycle,
        commit: 0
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
      // Only the G-stage leaf at the base of a guest leaf is mapped, so half
      // the walks of a guest superpage go to a page of that G-stage leaf,
      // which may be smaller than the VS-stage leaf.
      if (two_stage(map.space) && map.level > 0 && $urandom_range(0, 1)) begin
        ref_t walk;
        int   g_level;
        walk = reference(map.space, map.base, 0, 0, 0);
        if (!walk.fault && walk.gleaves != 0) begin
          g_level = walk.gleaf_level[walk.gleaves-1];
          if (g_level > map.level) g_level = map.level;
          vpn = map.base | vpn_t'({$urandom(), $urandom()} % level_pages(g_level));
        end
      end
    end
    space = map.space;
    if ($urandom_range(0, 19) == 0) begin
      do space = $urandom_range(0, NumSpaces - 1); while (space == RateSpace);
      vpn = random_vpn(space);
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
    req.ctx.virt   = spaces[e.space].virt;
    req.ctx.vmid   = spaces[e.space].vmid;
    req.mode       = spaces[e.space].mode;
    req.root_ppn   = spaces[e.space].root;
    req.g_mode     = spaces[e.space].g_mode;
    req.g_root_ppn = spaces[e.space].g_root;
    req.g_mxr      = spaces[e.space].g_mxr;
    req.age        = e.age;
    req.nonspec    = e.nonspec || e.commit;
    req.commit     = e.commit;
    req.access     = e.needs_d ? AccStore : AccLoad;
    req.priv       = PrivS;
    req.sum        = 1'b1;
    req.mxr        = 1'b0;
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
  int        gpa_changes;
  epoch_t    cover_epoch;  // the scope that covers the open change

  function automatic scope_t random_scope();
    scope_t sc;
    sc      = '0;
    sc.kind = scope_kind_e'($urandom_range(0, 6));
    sc.vpn  = vpn_t'({$urandom(), $urandom()});
    sc.asid = asid_t'($urandom_range(5, 8));
    sc.vmid = $urandom_range(0, 1) ? vmid_t'($urandom()) : vmid_t'($urandom_range(FirstGuest - 1, 6));
    sc.virt = (sc.kind inside {ScopeVmid, ScopeVmidAddr, ScopeGpa}) || $urandom_range(0, 3) == 0;
    return sc;
  endfunction

  // A change in a guest space: a VS-stage PTE, or a G-stage PTE that its
  // walk read, with a scope that covers it
  function automatic scope_t change_guest(mapping_t m);
    scope_t sc;
    ref_t   walk;
    longint slot;
    int     level;
    int     pick;
    sc      = '0;
    sc.virt = 1;
    sc.vmid = spaces[m.space].vmid;
    sc.asid = spaces[m.space].asid;
    sc.kind = ScopeVmid;
    walk    = reference(m.space, m.base, 0, 0, 0);
    // Only the G-stage translation of the final page is changed, because the
    // G-stage tables of VS-stage tables are shared by most walks of the space.
    // Every change is a toggle, which a later change can take back. Until
    // one G-stage leaf has been changed, the final page's leaf is taken.
    if (two_stage(m.space) && walk.traced != 0 && walk.gpa != 0 && !walk.implicit &&
        walk.trace_gpa[walk.traced-1] == walk.gpa >> 12 &&
        (gpa_changes == 0 || $urandom_range(0, 1))) begin
      do pick = $urandom_range(0, walk.traced - 1);
      while (walk.trace_gpa[pick] != walk.trace_gpa[walk.traced-1]);
      if (gpa_changes == 0) pick = walk.traced - 1;
      slot  = walk.trace_slot[pick];
      level = walk.trace_level[pick];
      old_mem[slot] = read_word(slot, 0);
      mem[slot]     = old_mem[slot];
      case ($urandom_range(0, 3))
        0: mem[slot] ^= 64'h1;
        1: mem[slot] ^= 64'h10;
        2: mem[slot] ^= 64'h40;
        default: mem[slot] ^= 64'h1 << (10 + 9 * level);
      endcase
      change_open = 1;
      // a scope by guest physical address covers a G-stage leaf only
      if (walk.trace_leaf[pick] && (gpa_changes == 0 || $urandom_range(0, 3) != 0)) begin
        gpa_changes++;
        sc.kind = ScopeGpa;
        sc.vpn  = vpn_t'(walk.trace_gpa[pick] >> (9 * level) << (9 * level)) |
                  vpn_t'(longint'({$urandom(), $urandom()}) % level_pages(level));
      end else if ($urandom_range(0, 1)) begin
        sc.kind = ScopeAll;
      end
      return sc;
    end
    if (spaces[m.space].mode == SatpBare) return sc;
    level = ($urandom_range(0, 3) == 0) ? $urandom_range(m.level, spaces[m.space].top) : m.level;
    slot  = pte_slot(m.space, m.base, level, 0);
    if (slot < 0) return sc;
    old_mem[slot] = read_word(slot, 0);
    if (level == m.level) mem[slot] = make_leaf(level, 1, two_stage(m.space));
    else mem[slot] = mem[slot] ^ PteV;
    change_open = 1;
    // any page of the VS-stage leaf, which may be larger than the G-stage leaf
    sc.vpn = m.base | vpn_t'(longint'({$urandom(), $urandom()}) % level_pages(m.level));
    if (level != m.level) sc.kind = $urandom_range(0, 1) ? ScopeAll : ScopeVmid;
    else if (walk.entry.g || walk.fault) sc.kind = $urandom_range(0, 1) ? ScopeVmid : ScopeAddr;
    else sc.kind = scope_kind_e'($urandom_range(0, 5));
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
    if (with_change) m = maps[$urandom_range(0, maps.size()-1)];
    if (with_change && spaces[m.space].virt) begin
      sc = change_guest(m);
    end else if (with_change) begin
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

  // AtomicCompare: AW and W beats are matched in order, and the answer is
  // one R beat (in reads) and one B, in either order
  typedef struct {
    logic [AxiIdWidth-1:0] id;
    longint                due;
    bit                    error;
  } b_rsp_t;

  axi_aw_t      aw_log [$];
  logic [63:0]  w_log  [$];
  b_rsp_t       b_rsps [$];
  bit           atomic_r_left[NumIds];
  bit           atomic_b_left[NumIds];
  bit           atomic_error_at[longint];  // an error answer for the PTE address
  logic [63:0]  atomic_clash_at[longint];  // another agent writes the PTE first
  int           atomic_errors_open;
  int           w_beat;
  bit           b_is_bad;
  longint       atomic_log_addr[$];
  logic [63:0]  atomic_log_compare[$];
  logic [63:0]  atomic_log_swap[$];
  logic [AxiIdWidth-1:0] atomic_log_id[$];
  int           atomic_log_reads[$];  // PTE reads sent before it
  // A and D bits set by AtomicCompares, with the PTE before each
  longint       ad_write_addr[$];
  logic [63:0]  ad_write_before[$];
  longint       ad_write_cycle[$];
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
  longint ar_log_addr         [     $];
  bit     ar_log_user         [     $];

  task automatic reset_models();
    foreach (ent[k, m]) ent[k][m] = '{default: 0};
    foreach (presenting[k]) begin
      presenting[k] = -1;
      requeue[k].delete();
      fill_queue[k].delete();
    end
    reads.delete();
    foreach (id_out[i]) id_out[i] = 0;
    foreach (atomic_r_left[i]) atomic_r_left[i] = 0;
    foreach (atomic_b_left[i]) atomic_b_left[i] = 0;
    aw_log.delete();
    w_log.delete();
    b_rsps.delete();
    w_beat = 0;
    atomic_errors_open = 0;
    flits.delete();
    group_waiting = 0;
    tb_epoch      = '0;
    next_epoch    = '0;
    old_mem.delete();
    change_open = 0;
    groups      = acks;
  endtask

  // The result of a walk that read a PTE before another walk's AtomicCompare
  // set its A or D bit. Every such update since the walk began is taken back.
  function automatic ref_t reference_before_ad(int space, vpn_t vpn, bit needs_d, int core,
                                               bit commit, longint since);
    logic [63:0] kept[longint];
    ref_t        res;
    for (int i = ad_write_addr.size() - 1; i >= 0; i--) begin
      if (ad_write_cycle[i] < since) break;
      if (!kept.exists(ad_write_addr[i])) kept[ad_write_addr[i]] = mem[ad_write_addr[i]];
      mem[ad_write_addr[i]] = ad_write_before[i];
    end
    res = reference(space, vpn, needs_d, core, 0, commit);
    foreach (kept[addr]) mem[addr] = kept[addr];
    return res;
  endfunction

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
        longint walk_begin;
        targets = 0;
        cores   = 0;
        stale   = epoch_stale(walk_rsp.epoch, tb_epoch);
        walk_begin = cycle;
        for (int k = 0; k < NumCores; k++) begin
          for (int m = 0; m < Entries; m++) begin
            if (walk_rsp.targets[k][m] && ent[k][m].start < walk_begin) walk_begin = ent[k][m].start;
          end
        end
        for (int k = 0; k < MaxCores; k++) begin
          if (walk_rsp.targets[k] != '0) cores++;
          for (int m = 0; m < Entries; m++) begin
            if (!walk_rsp.targets[k][m]) continue;
            targets++;
            if (k >= NumCores || !ent[k][m].accepted) begin
              $error("result for core %0d entry %0d, which waits for none", k, m);
              continue;
            end
            last_rsp[k][m] = walk_rsp;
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
            end else if (walk_rsp.fault && walk_rsp.cause == CauseLoadAccess && ent[k][m].commit &&
                         atomic_errors_open > 0) begin
              // an AtomicCompare of a commit walk was answered with an error
              atomic_errors_open--;
              fault_results++;
              walks_done++;
              commit_results++;
              ent[k][m].busy = 0;
              ent[k][m].accepted = 0;
            end else begin
              now_ref = reference(ent[k][m].space, ent[k][m].vpn, ent[k][m].needs_d, k, 0,
                                  ent[k][m].commit);
              old_ref = reference(ent[k][m].space, ent[k][m].vpn, ent[k][m].needs_d, k, 1,
                                  ent[k][m].commit);
              if (!same_result(
                      walk_rsp, now_ref, !spaces[ent[k][m].space].shared
                  ) && !(change_open && same_result(
                      walk_rsp, old_ref, !spaces[ent[k][m].space].shared
                  )) && !same_result(
                      walk_rsp,
                      reference_before_ad(
                          ent[k][m].space, ent[k][m].vpn, ent[k][m].needs_d, k, ent[k][m].commit,
                          walk_begin
                      ),
                      !spaces[ent[k][m].space].shared
                  )) begin
                $error(
                    "core %0d entry %0d vpn %h: fault %0d cause %0d ppn %h level %0d perm %b g %0d, expected fault %0d cause %0d ppn %h level %0d perm %b g %0d",
                    k, m, ent[k][m].vpn, walk_rsp.fault, walk_rsp.cause, walk_rsp.entry.ppn,
                    walk_rsp.entry.level, walk_rsp.entry.perm, walk_rsp.entry.g, now_ref.fault,
                    now_ref.cause, now_ref.entry.ppn, now_ref.entry.level, now_ref.entry.perm,
                    now_ref.entry.g);
                $display("  update %0d kind %0d, expected update %0d kind %0d, commit %0d needs_d %0d space %0d",
                         walk_rsp.update, walk_rsp.ad_kind, now_ref.update, now_ref.ad_kind,
                         ent[k][m].commit, ent[k][m].needs_d, ent[k][m].space);
              end
              if (groups > 0 && !change_open) walks_checked_after_fence++;
              if (!walk_rsp.update) seen[ent[k][m].space][outcome_of(walk_rsp)][now_ref.fault_level]++;
              if (walk_rsp.fault) fault_results++;
              if (walk_rsp.update) begin
                update_results++;
                ad_kinds[walk_rsp.ad_kind]++;
              end
              if (ent[k][m].commit) commit_results++;
              walks_done++;
              ent[k][m].accepted = 0;
              // a parked waiter that reaches its head asks for a commit walk
              if (walk_rsp.update && !ent[k][m].commit && ent[k][m].live &&
                  $urandom_range(0, 99) < commit_rate) begin
                ent[k][m].commit = 1;
                commit_walks++;
                requeue[k].push_back(m);
              end else begin
                ent[k][m].busy = 0;
              end
            end
          end
        end
        if (targets > 1) merged_results++;
        if (cores > 1) cross_core_results++;
        if ((walk_rsp.fault || walk_rsp.dropped) && walk_rsp.fills.valid != '0) begin
          $error("a result without a translation carries walk-cache fills");
        end
        queue_fills(stale);
      end

      // walk-cache answers
      if (u_sched.vs_rsp_q && u_sched.vs_found) vs_hits++;
      if (u_sched.g_rsp_q && u_sched.gpa_found) gpa_hits++;
      else if (u_sched.g_rsp_q && u_sched.g_found) g_hits++;

      // promoted fills
      for (int k = 0; k < NumCores; k++) begin
        if (wc_fill_valid[k] && wc_fill_ready[k]) begin
          void'(fill_queue[k].pop_front());
          fills_sent++;
        end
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
        ar_log_addr.push_back(longint'(ar.addr));
      end
      // AtomicCompare requests
      if (aw_valid && aw_ready) begin
        if (id_out[aw.id]) $error("AtomicCompare ID %0d reused while outstanding", aw.id);
        if (aw.atop != AxiAtopCompare || aw.len != 1 || aw.size != 3 || aw.lock || aw.qos != 0 ||
            aw.user != 0 || aw.cache != 4'b1111 || aw.prot != 3'b001 || aw.addr[2:0] != 0 ||
            aw.burst != (aw.addr[3] ? AxiBurstWrap : AxiBurstIncr)) begin
          $error("AtomicCompare AW %p is not in the specified form", aw);
        end
        for (int i = 0; i < NumIds; i++) begin
          if (atomic_r_left[i] || atomic_b_left[i]) $error("a second AtomicCompare outstanding");
        end
        id_out[aw.id] = 1;
        aw_log.push_back(aw);
      end
      if (w_valid && w_ready) begin
        if (w.strb != '1 || w.last != (w_beat == 1) || w.user != 0) begin
          $error("AtomicCompare W beat %0d: strobes %b last %0d", w_beat, w.strb, w.last);
        end
        w_log.push_back(w.data);
        w_beat = (w_beat + 1) % 2;
      end
      if (aw_log.size() != 0 && w_log.size() >= 2) begin
        axi_aw_t     req;
        longint      addr;
        logic [63:0] compare;
        logic [63:0] swap;
        logic [63:0] old;
        read_t       rd;
        b_rsp_t      rsp;
        bit          error;
        req     = aw_log.pop_front();
        compare = w_log.pop_front();
        swap    = w_log.pop_front();
        addr    = longint'(req.addr);
        if ((swap & ~64'hc0) != (compare & ~64'hc0) || !swap[6] || swap == compare) begin
          $error("AtomicCompare at %h swaps %h for %h, not A or D set", addr, compare, swap);
        end
        // Another agent writes a software bit of the PTE first, so the compare
        // fails and the walk must read the PTE again.
        if ($urandom_range(0, 99) < atomic_clash_rate) atomic_clash_at[addr] = read_word(addr, 0) ^ 64'h100;
        if ($urandom_range(0, 99) < atomic_error_rate) atomic_error_at[addr] = 1;
        if (atomic_clash_at.exists(addr)) begin
          mem[addr] = atomic_clash_at[addr];
          atomic_clash_at.delete(addr);
          atomic_clashes++;
        end
        old   = read_word(addr, 0);
        error = atomic_error_at.exists(addr);
        if (!error && old == compare) begin
          mem[addr] = swap;
          ad_write_addr.push_back(addr);
          ad_write_before.push_back(old);
          ad_write_cycle.push_back(cycle);
        end
        atomic_log_addr.push_back(addr);
        atomic_log_compare.push_back(compare);
        atomic_log_swap.push_back(swap);
        atomic_log_id.push_back(req.id);
        atomic_log_reads.push_back(ar_log_addr.size());
        atomics++;
        if (error) begin
          atomic_error_at.delete(addr);
          atomic_errors++;
          atomic_errors_open++;
          error_beats++;
        end
        rd.id    = req.id;
        rd.addr  = addr;
        rd.due   = cycle + $urandom_range(lat_min, lat_max);
        if (atomic_r_delay != 0) rd.due = cycle + atomic_r_delay;
        rd.error = error && $urandom_range(0, 1);
        rd.data  = old;
        reads.push_back(rd);
        rsp.id    = req.id;
        rsp.due   = cycle + $urandom_range(lat_min, lat_max);
        if (atomic_b_delay != 0) rsp.due = cycle + atomic_b_delay;
        rsp.error = error && !rd.error;
        b_rsps.push_back(rsp);
        atomic_r_left[req.id] = 1;
        atomic_b_left[req.id] = 1;
      end

      if ((r_valid && r_ready && r_is_bad) || (b_valid && b_ready && b_is_bad)) stray_cycles++;
      if (r_valid && r_ready) begin
        if (r_is_bad) begin
          bad_beats++;
        end else begin
          for (int i = 0; i < reads.size(); i++) begin
            if (reads[i].id == r.id) begin
              if (reads[i].error && !atomic_r_left[r.id]) error_beats++;
              reads.delete(i);
              break;
            end
          end
          if (atomic_r_left[r.id]) begin
            atomic_r_left[r.id] = 0;
            if (!atomic_b_left[r.id]) id_out[r.id] = 0;
          end else begin
            id_out[r.id] = 0;
          end
        end
      end
      if (b_valid && b_ready && b_is_bad) bad_beats++;
      if (b_valid && b_ready && !b_is_bad) begin
        atomic_b_left[b.id] = 0;
        if (!atomic_r_left[b.id]) id_out[b.id] = 0;
      end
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

  // The first target core keeps the result's walk-cache entries and
  // promotes them later, unless its owner is squashed first.
  function automatic void queue_fills(bit stale);
    int k;
    k = -1;
    for (int c = NumCores - 1; c >= 0; c--) if (walk_rsp.targets[c] != '0) k = c;
    if (!fills_on || stale || walk_rsp.dropped || k < 0) return;
    if ($urandom_range(0, 99) < fill_drop) return;
    for (int f = 0; f < WalkFills; f++) begin
      queued_fill_t q;
      if (!walk_rsp.fills.valid[f]) continue;
      q.fill.entry = walk_rsp.fills.entry[f];
      q.fill.epoch = walk_rsp.epoch;
      q.due        = cycle + $urandom_range(1, fill_delay);
      fill_queue[k].push_back(q);
      fills_queued++;
    end
  endfunction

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
      // a commit walk's requester is at the head of its ROB
      for (int m = 0; m < Entries; m++) begin
        live[k][m]    = ent[k][m].busy && ent[k][m].live;
        nonspec[k][m] = ent[k][m].busy && ent[k][m].live && (ent[k][m].nonspec || ent[k][m].commit);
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
    for (int k = 0; k < NumCores; k++) begin
      if (rst_n && fill_queue[k].size() != 0 && fill_queue[k][0].due <= cycle) begin
        wc_fill_valid[k] <= 1'b1;
        wc_fill[k]       <= fill_queue[k][0].fill;
      end else begin
        wc_fill_valid[k] <= 1'b0;
      end
    end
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
    // B answers of AtomicCompares, else now and then a B nobody asked for.
    // Without A/D update the draws stay those of the rows written before it.
    if (!ad_on) begin
      b_valid  <= rst_n && ($urandom_range(0, 9999) < bad_beat_rate / 2);
      b_is_bad <= 1'b1;
      b        <= '{id: AxiIdWidth'($urandom()), resp: 2'b00, user: '0};
    end else if (!rst_n) begin
      b_valid  <= 1'b0;
      b_is_bad <= 1'b0;
    end else if (!b_valid || b_ready) begin
      b_valid  <= 1'b0;
      b_is_bad <= 1'b0;
      if (b_rsps.size() != 0 && b_rsps[0].due <= cycle) begin
        b_rsp_t rsp;
        rsp = b_rsps.pop_front();
        b_valid <= 1'b1;
        b <= '{id: rsp.id, resp: rsp.error ? 2'b10 : 2'b00, user: '0};
      end else if ($urandom_range(0, 9999) < bad_beat_rate / 2) begin
        int id;
        id = -1;
        for (int i = 0; i < NumIds; i++) if (!id_out[i] && !u_axi.id_busy_q[i]) id = i;
        if (id >= 0) begin
          b_valid  <= 1'b1;
          b_is_bad <= 1'b1;
          b <= '{id: AxiIdWidth'(id), resp: 2'b00, user: '0};
        end
      end
    end
    aw_ready <= !ad_on || $urandom_range(0, 99) >= ar_stall;
    w_ready  <= !ad_on || $urandom_range(0, 99) >= ar_stall;

    // flits, one per cycle with gaps
    inv_valid <= 1'b0;
    if (rst_n && flits.size() != 0 && ($urandom_range(0, 2) != 0 || !flit_gaps)) begin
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
    return reads.size() == 0 && flits.size() == 0 && !group_waiting && !r_valid &&
           b_rsps.size() == 0 && aw_log.size() == 0;
  endfunction

  // Contexts and read IDs are all free again
  function automatic bit dut_idle();
    return u_sched.ctx_valid_q == '0 && u_axi.id_busy_q == '0 && !ar_valid;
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
      while (!(rd_rsp_valid && rd_rsp_ctx < NumCores && step_state.vs_level == 2)) @(negedge clk);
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

  // A fresh VS-stage leaf in a nested space at vs_level, whose page at
  // offset is mapped by a G-stage leaf at g_level. Returns the leaf's slot.
  function automatic longint fresh_vs_leaf(int space, int vs_level, int g_level, longint offset,
                                           output vpn_t base);
    for (int tries = 0; tries < 1000; tries++) begin
      longint      slot;
      logic [63:0] leaf;
      ref_t        exp;
      base = random_vpn(space) >> (9 * vs_level) << (9 * vs_level);
      slot = pte_slot(space, base, vs_level, 1);
      if (slot < 0 || mem.exists(slot)) continue;
      leaf = make_leaf(vs_level, 0, 1);
      if (g_map(space, leaf[53:10] + offset, 0, 0) >= 0) continue;
      mem[slot] = leaf;
      if (g_map(space, leaf[53:10] + offset, 1, g_level) < 0) continue;
      exp = reference(space, base | vpn_t'(offset), 0, 0, 0);
      if (!exp.fault && exp.entry.level == level_e'(g_level) &&
          exp.entry.vs_level == level_e'(vs_level)) begin
        return slot;
      end
    end
    $fatal(1, "no fresh VS-stage leaf at level %0d over a G-stage leaf at level %0d", vs_level,
           g_level);
    return -1;
  endfunction

  // A guest scope by VA at another page of a VS-stage leaf than the one a
  // walk translates, sent while the walk is in its final G-stage part. The
  // G-stage leaf, and so the walk's own entry, is smaller than the VS-stage
  // leaf and does not hold the scope's page, yet the scope must restart the
  // walk. The leaf is changed under the scope, so a walk that went on would
  // answer the old translation, which the result check refuses. Scopes
  // outside the VS-stage leaf leave the walk alone.
  task automatic test_vs_leaf_fence();
    localparam int Kinds = 10;
    int restarts;
    lat_min = 80;
    lat_max = 80;
    restarts = 0;
    for (int kind = 0; kind < Kinds; kind++) begin
      int          vs_level;
      int          g_level;
      bit          covers;
      longint      offset;
      longint      other;
      longint      slot;
      longint      trigger;
      vpn_t        base;
      logic [63:0] new_leaf;
      ref_t        exp;
      int          reads_before;
      int          reads;
      int          stale_before;
      scope_t      sc;

      vs_level = (kind % 4 < 2) ? 1 : 2;
      g_level  = vs_level - 1;
      covers   = kind < 8;
      offset   = longint'($urandom()) % level_pages(vs_level);
      do other = longint'($urandom()) % level_pages(vs_level);
      while (other >> (9 * g_level) == offset >> (9 * g_level));
      slot = fresh_vs_leaf(NestedSpace, vs_level, g_level, offset, base);
      exp  = reference(NestedSpace, base | vpn_t'(offset), 0, 0, 0);

      // the new leaf, mapped at the G-stage before the walk starts
      do begin
        new_leaf = make_leaf(vs_level, 0, 1);
      end while (g_map(NestedSpace, new_leaf[53:10] + offset, 0, 0) >= 0 ||
                 g_map(NestedSpace, new_leaf[53:10] + offset, 1, g_level) < 0);

      // first or last G-stage read of the final page
      trigger = -1;
      for (int t = 0; t < exp.traced; t++) begin
        if (exp.trace_gpa[t] == exp.gpa >> 12 && (trigger < 0 || kind % 2)) begin
          trigger = exp.trace_slot[t];
        end
      end
      if (trigger < 0) $fatal(1, "kind %0d: the walk has no final G-stage read", kind);

      sc      = '0;
      sc.virt = 1;
      sc.vmid = spaces[NestedSpace].vmid;
      sc.asid = spaces[NestedSpace].asid;
      sc.kind = (kind < 4 || kind >= 8) ? ScopeVmidAddr : (kind < 6) ? ScopeAddr : ScopeAddrAsid;
      sc.vpn  = covers ? base | vpn_t'(other) : base ^ (vpn_t'(1) << (9 * vs_level));
      if (sc.kind == ScopeAddrAsid) mem[slot][5] = 1'b0;

      reads_before = ar_count;
      stale_before = stale_results;
      @(negedge clk);
      present(0, kind % Entries, NestedSpace, base | vpn_t'(offset), 0, 8'd1, 0);
      while (!(ar_valid && ar_ready && longint'(ar.addr) == trigger)) @(negedge clk);
      @(negedge clk);
      if (covers) begin
        old_mem[slot] = mem[slot];
        mem[slot]     = new_leaf;
        change_open   = 1;
        cover_epoch   = next_epoch + 1;
      end
      flits.push_back('{kind: FlitScope, leaf: '0, last: 1, epoch: next_epoch + 1, scope: sc});
      next_epoch++;
      groups++;
      wait_result(0, kind % Entries, 5000);
      reads = ar_count - reads_before;
      $display("kind %0d: VS leaf %0d over G leaf %0d, walk at %h, scope %0d at %h, %0d reads for %0d",
               kind, vs_level, g_level, base | vpn_t'(offset), sc.kind, sc.vpn, reads, exp.reads);
      if (change_open) $error("kind %0d: the change is still open at the result", kind);
      if (covers && reads <= exp.reads && stale_results == stale_before) begin
        $error("kind %0d: the walk went on past a scope at another page of its VS-stage leaf", kind);
      end
      if (!covers && (reads != exp.reads || stale_results != stale_before)) begin
        $error("kind %0d: a scope outside the VS-stage leaf restarted the walk (%0d reads)", kind,
               reads);
      end
      if (covers) restarts++;
      drain(3000);
    end
    if (restarts != 8 || walks_done < Kinds) $error("%0d walks checked", walks_done);
  endtask

  // A scope by guest physical address restarts exactly the guest walks of
  // its VMID that used a page it covers. Then the walks that end before
  // their first read.
  task automatic test_gpa();
    mapping_t m;
    ref_t     exp;
    int       reads_before;
    int       reads;
    bit       restart;
    scope_t   sc;
    ppn_t     saved_root;
    lat_min = 60;
    lat_max = 60;
    for (int kind = 0; kind < 8; kind++) begin
      m   = pick_map(NestedSpace + kind % 2, 0);
      exp = reference(m.space, m.base, 0, 0, 0);
      reads_before = ar_count;
      @(negedge clk);
      present(0, kind, m.space, m.base, 0, 8'd1, 0);
      // while the root table read is in flight, after its G-stage translation
      while (!(ar_valid && ar_ready && (longint'(ar.addr) >> 12) >= guest_offset(m.space)))
        @(negedge clk);
      sc      = '0;
      sc.kind = ScopeGpa;
      sc.virt = 1;
      sc.vmid = spaces[m.space].vmid;
      sc.vpn  = vpn_t'(exp.gleaf_page[0]);
      restart = 1;
      case (kind / 2)
        0: ;
        1: begin
          sc.vmid = spaces[FirstGuest + 2].vmid;
          restart = 0;
        end
        2: begin
          bit clash;
          do begin
            sc.vpn = vpn_t'({$urandom(), $urandom()});
            clash  = 0;
            for (int i = 0; i < exp.gleaves; i++) begin
              if (sc.vpn[37:27] == vpn_t'(exp.gleaf_page[i]) >> 27) clash = 1;
            end
          end while (clash);
          restart = 0;
        end
        default: begin
          // another page under the same G-stage leaf, or a page the walk
          // has not used yet
          restart = exp.gleaf_level[0] > 0;
          if (restart) sc.vpn ^= vpn_t'($urandom_range(1, 511)) << (9 * exp.gleaf_level[0] - 9);
          else sc.vpn ^= vpn_t'(1);
        end
      endcase
      flits.push_back('{kind: FlitScope, leaf: '0, last: 1, epoch: next_epoch + 1, scope: sc});
      next_epoch++;
      groups++;
      wait_result(0, kind, 5000);
      reads = ar_count - reads_before;
      $display("kind %0d: G leaf %h level %0d, scope %h vmid %0d, %0d reads for %0d", kind,
               exp.gleaf_page[0], exp.gleaf_level[0], sc.vpn, sc.vmid, reads, exp.reads);
      if (restart && reads <= exp.reads) $error("kind %0d: the covered walk did not restart", kind);
      if (!restart && reads != exp.reads) begin
        $error("kind %0d: a walk outside the scope read %0d PTEs, expected %0d", kind, reads,
               exp.reads);
      end
      drain(3000);
    end
    if (walks_done < 8) $error("only %0d walks checked", walks_done);

    // A change to the G-stage leaf of the root table once the walk has used
    // it, then to the final page's G-stage leaf while its read is in flight.
    // The covering scope must restart the walk, so its result is the new
    // one, which the result check compares once the scope is applied.
    for (int kind = 0; kind < 2; kind++) begin
      longint slot;
      int     last;
      m    = pick_map(NestedSpace, 0);
      exp  = reference(m.space, m.base, 0, 0, 0);
      last = exp.traced - 1;
      slot = kind ? exp.trace_slot[last] : exp.trace_slot[0];
      for (int t = 0; t < exp.traced && !kind; t++) begin
        if (exp.trace_leaf[t]) begin
          slot = exp.trace_slot[t];
          break;
        end
      end
      reads_before = ar_count;
      @(negedge clk);
      present(2, kind, m.space, m.base, 0, 8'd1, 0);
      if (kind) begin
        while (!(ar_valid && ar_ready && longint'(ar.addr) == slot)) @(negedge clk);
        @(negedge clk);
      end else begin
        while (!(ar_valid && ar_ready && (longint'(ar.addr) >> 12) >= guest_offset(m.space)))
          @(negedge clk);
      end
      old_mem[slot] = mem[slot];
      mem[slot] ^= 64'h10;
      change_open = 1;
      cover_epoch = next_epoch + 1;
      sc          = '0;
      sc.kind     = ScopeGpa;
      sc.virt     = 1;
      sc.vmid     = spaces[m.space].vmid;
      sc.vpn      = vpn_t'(kind ? exp.gpa >> 12 : exp.gleaf_page[0]);
      flits.push_back('{kind: FlitScope, leaf: '0, last: 1, epoch: next_epoch + 1, scope: sc});
      next_epoch++;
      groups++;
      wait_result(2, kind, 5000);
      if (change_open) $error("change %0d still open at its result", kind);
      drain(3000);
      mem[slot] ^= 64'h10;
    end

    // a vsatp root beyond the guest physical width, and vsatp and hgatp Bare
    for (int kind = 0; kind < 2; kind++) begin
      int space;
      space        = kind ? FirstGuest + 3 : NestedSpace;
      saved_root   = spaces[space].root;
      reads_before = ar_count;
      if (kind) spaces[space].g_mode = SatpBare;
      else spaces[space].root = saved_root | (ppn_t'(1) << 40);
      exp = reference(space, random_vpn(space), 0, 0, 0);
      if (exp.fault != !kind || exp.implicit != !kind) $error("the reference missed the case");
      @(negedge clk);
      present(1, kind, space, random_vpn(space), 0, 8'd1, 0);
      wait_result(1, kind, 200);
      if (ar_count != reads_before) $error("kind %0d: a walk that ends at once read memory", kind);
      spaces[space].root   = saved_root;
      spaces[space].g_mode = HgatpSv48x4;
      drain(1000);
    end
  endtask

  // A VPN outside the range of its mode ends the walk at once with a page
  // fault, without a read, in single-stage Sv48 and Sv39 and in a nested
  // Sv48 space
  task automatic test_mode_range();
    int picked[3];
    picked = '{0, 2, NestedSpace};
    lat_min = 20;
    lat_max = 20;
    for (int round = 0; round < 12; round++) begin
      int   space;
      int   k;
      int   reads_before;
      vpn_t vpn;
      ref_t exp;
      space = picked[round % 3];
      k     = round % NumCores;
      vpn   = random_vpn(space);
      if (spaces[space].mode == SatpSv39) vpn[37:26] = 12'h001 << $urandom_range(10);
      else vpn[37:35] = 3'b001 << $urandom_range(1);
      exp = reference(space, vpn, 0, 0, 0);
      if (!exp.fault || exp.implicit) $error("the reference missed out-of-range VPN %h", vpn);
      reads_before = ar_count;
      @(negedge clk);
      present(k, 0, space, vpn, 0, 8'd1, 0);
      wait_result(k, 0, 200);
      if (ar_count != reads_before) begin
        $error("space %0d: the walk of out-of-range VPN %h read memory", space, vpn);
      end
      drain(1000);
    end
  endtask

  // A scope that covers none of a walk's tables leaves its fill records
  // alone. With cold walk caches, a single-stage 4 KiB walk carries one fill
  // per non-leaf level, in slots 0 up.
  task automatic test_fill_fence();
    mapping_t                 m;
    ref_t                     exp;
    int                       reads_seen;
    logic     [WalkFills-1:0] fills;
    logic     [WalkFills-1:0] fills_exp;
    lat_min = 80;
    lat_max = 80;
    for (int kind = 0; kind < 4; kind++) begin
      m   = pick_map(kind % 3, 0);
      exp = reference(m.space, m.base, 0, 0, 0);
      fills_exp = WalkFills'((1 << (exp.reads - 1)) - 1);
      @(negedge clk);
      reads_seen = ar_count;
      present(0, kind, m.space, m.base, 0, 8'd1, 0);

      // the scope lands while a later table read is in flight
      while (ar_count < reads_seen + 2 + kind % 2) @(negedge clk);
      flits.push_back('{kind: FlitScope, leaf: '0, last: 1, epoch: next_epoch + 1,
                      scope: '{kind: ScopeVmid, virt: 1, vpn: '0, asid: '0, vmid: '1}});
      next_epoch++;
      groups++;

      while (!(walk_rsp_valid && walk_rsp.targets[0][kind])) @(negedge clk);
      fills = walk_rsp.fills.valid;
      if (fills != fills_exp) begin
        $error("kind %0d: walk of space %0d carries fills %b, expected %b", kind, m.space, fills,
               fills_exp);
      end
      drain(2000);
    end
    if (fills_sent != 0) $error("a fill was promoted, so the walk caches were not cold");
  endtask

  // A finished result that waits for the result port while a scope that
  // does not cover it is applied moves to that scope's epoch, so the core
  // keeps it. Seven walks are squashed just before the eighth gets its leaf,
  // and their dropped results take the port ahead of the finished walk. The
  // scope is applied in the second cycle after the walk finished. A result
  // sent in the cycle of the scope itself carries the old epoch and is
  // walked again, which the specification allows.
  task automatic test_held_result();
    int held_rounds;
    lat_min   = 60;
    lat_max   = 60;
    flit_gaps = 0;
    held_rounds = 0;
    for (int round = 0; round < 8; round++) begin
      mapping_t  good;
      mapping_t  other[NumCtx-1];
      int        ctx;
      int        stale_before;
      longint    scope_cycle;
      longint    sent_cycle;
      epoch_t    scope_epoch;
      scope_t    sc;
      walk_rsp_t rsp;

      good = pick_map(0, 0);
      for (int i = 0; i < NumCtx - 1; i++) begin
        bit again;
        do begin
          other[i] = pick_map(0, 0);
          again    = other[i].base == good.base;
          for (int j = 0; j < i; j++) if (other[j].base == other[i].base) again = 1;
        end while (again);
      end
      stale_before = stale_results;

      // the walk under test first, then the seven others on cores 1 to 3
      @(negedge clk);
      present(0, 0, 0, good.base, 0, 8'd1, 0);
      wait_taken(0, 50);
      for (int i = 0; i < NumCtx - 1; i++) begin
        present(1 + i % 3, i / 3, 0, other[i].base, 0, 8'd2, 0);
        if (i % 3 == 2 || i == NumCtx - 2) begin
          for (int k = 1; k < NumCores; k++) wait_taken(k, 50);
        end
      end

      // its leaf read, then the squash of the others a few cycles before
      // the leaf returns
      ctx = -1;
      for (int i = 0; i < 2000 && ctx < 0; i++) begin
        if (rd_req_valid && rd_req_ready && longint'(rd_req_addr) == good.slot) begin
          ctx = int'(rd_req_ctx);
        end
        @(negedge clk);
      end
      if (ctx < 0) $fatal(1, "round %0d: the leaf of the walk was never read", round);
      wait_cycles(lat_min - round % 4);
      for (int i = 0; i < NumCtx - 1; i++) ent[1 + i % 3][i / 3].live = 0;
      while (!(done_valid && done_end && int'(done_ctx) == ctx)) @(negedge clk);

      // a scope that misses the walk
      sc      = '0;
      sc.asid = spaces[0].asid;
      case (round % 3)
        0: begin
          sc.kind = ScopeAddr;
          sc.vpn  = ~good.base;
        end
        1: begin
          sc.kind = ScopeAsid;
          sc.asid = spaces[1].asid;
        end
        default: begin
          sc.kind = ScopeVmid;
          sc.virt = 1;
          sc.vmid = spaces[FirstGuest].vmid;
        end
      endcase
      // queued one cycle after the walk's last step, so it is applied in
      // the second cycle in which the result can be sent
      @(negedge clk);
      scope_cycle = cycle;
      scope_epoch = next_epoch + 1;
      flits.push_back('{kind: FlitScope, leaf: '0, last: 1, epoch: scope_epoch, scope: sc});
      next_epoch++;
      groups++;

      // first result for the walk
      while (!(walk_rsp_valid && walk_rsp.targets[0][0])) @(negedge clk);
      sent_cycle = cycle;
      rsp        = walk_rsp;
      if (rsp.dropped) $error("round %0d: the result of a live walk was dropped", round);
      if (sent_cycle >= scope_cycle + 3) begin
        held_rounds++;
        if (rsp.epoch != scope_epoch) begin
          $error("round %0d: result held across a scope that misses it carries epoch %0d, expected %0d",
                 round, rsp.epoch, scope_epoch);
        end
      end else if (sent_cycle == scope_cycle + 2 && rsp.epoch != scope_epoch - 1) begin
        $error("round %0d: result sent as the scope was applied carries epoch %0d, expected %0d",
               round, rsp.epoch, scope_epoch - 1);
      end
      $display("round %0d: context %0d, result %0d cycles after the scope was queued, epoch %0d of %0d",
               round, ctx, sent_cycle - scope_cycle, rsp.epoch, scope_epoch);
      wait_result(0, 0, 2000);
      if (sent_cycle >= scope_cycle + 3 && stale_results != stale_before) begin
        $error("round %0d: a result held across the scope was taken as stale", round);
      end
      drain(3000);
    end
    if (held_rounds < 4) $error("only %0d of 8 results waited across the scope", held_rounds);
  endtask

  // A guest data page that is also the guest's own last-level table page.
  // A first walk through that table puts its GPA entry in the GPA cache.
  // The second walk finds the table there, but its final page must still
  // go through the G-stage, so it reads the G leaf and returns its
  // permissions.
  task automatic test_own_table();
    mapping_t      m;
    ref_t          exp;
    longint        pointer_slot;
    longint        table_gpa;
    longint        slot;
    vpn_t          vpn;
    int            gpa_hits_before;
    int            done;
    int            started;
    logic   [63:0] leaf;
    lat_min    = 30;
    lat_max    = 30;
    fills_on   = 1;
    fill_drop  = 0;
    fill_delay = 4;
    done       = 0;
    started    = 0;
    for (int round = 0; round < 12 && done < 4; round++) begin
      int space;
      space = NestedSpace + round % 2;
      m     = pick_map(space, 0);

      // table walk that fills the GPA cache
      @(negedge clk);
      present(0, 0, space, m.base, 0, 8'd1, 0);
      started++;
      wait_result(0, 0, 2000);
      while (fill_queue[0].size() != 0) @(negedge clk);
      wait_cycles(4);

      // a page next to the first, mapped onto the table that holds both
      pointer_slot = pte_slot(space, m.base, 1, 0);
      table_gpa    = read_word(pointer_slot, 0) >> 10 & 64'hfffffffffff;
      vpn          = m.base;
      slot         = -1;
      for (int i = 1; i < 512 && slot < 0; i++) begin
        vpn[8:0] = 9'(m.base[8:0] + i);
        if (vpn[8:0] == 0) continue;
        slot = pte_slot(space, vpn, 0, 0);
        if (slot >= 0 && (mem.exists(slot) || poison.exists(slot))) slot = -1;
      end
      if (slot < 0) continue;
      leaf        = '0;
      leaf[53:10] = table_gpa;
      leaf[7:0]   = 8'hc7;
      mem[slot]   = leaf;
      exp         = reference(space, vpn, round % 4 >= 2, 0, 0);

      gpa_hits_before = gpa_hits;
      @(negedge clk);
      present(0, 1, space, vpn, round % 4 >= 2, 8'd1, 0);
      started++;
      wait_result(0, 1, 2000);
      if (gpa_hits == gpa_hits_before) begin
        $error("space %0d vpn %h: the walk did not find its table in the GPA cache", space, vpn);
      end
      $display("space %0d vpn %h: data page is table page %h, fault %0d gperm %b", space, vpn,
               table_gpa, exp.fault, exp.entry.gperm);
      mem.delete(slot);
      done++;
      drain(2000);
    end
    if (done < 4) $error("only %0d walks onto their own table page", done);
    if (walks_done != started) $error("%0d walks checked, expected %0d", walks_done, started);
  endtask

  // Walk rate for independent 4 KiB misses from all four cores, first with
  // the walk caches cold, then with their upper levels warm. ASIDs are
  // cluster-wide here, so the four cores share one address space.
  task automatic test_rate();
    int     start_done;
    longint start_cycle;
    real    rate;
    real    floor;
    lat_min = 40;
    lat_max = 40;
    ctrl.shared_ids = 1'b1;
    auto_requests = 1;
    wait_cycles(500);
    start_done  = walks_done;
    start_cycle = cycle;
    wait_cycles(2000);
    rate  = real'(walks_done - start_done) / real'(cycle - start_cycle);
    // eight contexts, four reads of the latency plus a few cycles of step each
    floor = 0.8 * NumCtx / (4.0 * (lat_max + 8));
    $display("walk rate, cold walk caches: %0.4f walks per cycle (%0d walks in %0d cycles)", rate,
             walks_done - start_done, cycle - start_cycle);
    if (rate < floor) $error("cold walk rate %0.4f below %0.4f", rate, floor);

    fills_on   = 1;
    fill_drop  = 0;
    fill_delay = 20;
    wait_cycles(1000);
    start_done  = walks_done;
    start_cycle = cycle;
    wait_cycles(4000);
    rate = real'(walks_done - start_done) / real'(cycle - start_cycle);
    $display(
        "walk rate, warm walk caches: %0.4f walks per cycle (%0d walks in %0d cycles, 40-cycle memory, target 0.14)",
        rate, walks_done - start_done, cycle - start_cycle);
    if (rate < 0.14) $error("warm walk rate %0.4f below 0.14", rate);
    if (vs_hits == 0) $error("the warm walks never hit the VS cache");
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
  // A/D update, directed
  // ---------------------------------------------------------------------------
  localparam logic [63:0] PteA = 64'h40;
  localparam logic [63:0] PteD = 64'h80;

  typedef struct {
    longint      addr;
    logic [63:0] compare;
    logic [63:0] swap;
  } atomic_t;

  bit used_slot[longint];

  // A level-0 mapping of a space that no earlier case of the test touched
  function automatic mapping_t pick_fresh(int space);
    mapping_t m;
    do m = pick_map(space, 0); while (used_slot.exists(m.slot));
    used_slot[m.slot] = 1;
    return m;
  endfunction

  // The AtomicCompare that the privileged specification asks for at a PTE:
  // the PTE as it is now, and the same with A set, and D when asked
  function automatic atomic_t expect_update(longint slot, bit set_d);
    atomic_t at;
    at.addr    = slot;
    at.compare = read_word(slot, 0);
    at.swap    = at.compare | PteA | (set_d ? PteD : 64'h0);
    return at;
  endfunction

  // Host address of the G-stage leaf of a guest physical page. A superpage
  // leaf on the way is split into leaves one level down, with the same
  // translation, until the page has a 4 KiB leaf of its own.
  function automatic longint g_leaf_own(int space, longint gpa_page);
    longint        table_ppn;
    longint        addr;
    longint        split;
    logic   [63:0] pte;
    logic   [63:0] child;
    table_ppn = spaces[space].g_root;
    for (int l = 3; l >= 0; l--) begin
      addr = g_slot_addr(table_ppn, gpa_page, l);
      pte  = read_word(addr, 0);
      if (!pte[0]) $fatal(1, "space %0d: guest page %h has no G-stage leaf", space, gpa_page);
      if ((pte[1] || pte[3]) && l == 0) return addr;
      if (pte[1] || pte[3]) begin
        split = next_table++;
        for (int i = 0; i < 512; i++) begin
          child        = pte;
          child[53:10] = pte[53:10] + longint'(i) * level_pages(l - 1);
          mem[split*4096+i*8] = child;
        end
        pte = (split << 10) | PteV;
        mem[addr] = pte;
      end
      table_ppn = pte[53:10];
    end
    return -1;
  endfunction

  // Guest physical address of the VS-stage PTE at a level
  function automatic longint vs_pte_gpa(int space, vpn_t vpn, int level);
    longint table_ppn;
    longint hpa;
    table_ppn = spaces[space].root;
    for (int l = spaces[space].top; l > level; l--) begin
      hpa       = table_hpa(space, table_ppn * 4096 + vpn_part(vpn, l) * 8, 0);
      table_ppn = read_word(hpa, 0) >> 10 & 64'hfff_ffff_ffff;
    end
    return table_ppn * 4096 + vpn_part(vpn, level) * 8;
  endfunction

  // The AtomicCompares logged from index first on are exactly the expected
  // ones, in order, and memory holds their swap values
  function automatic void check_atomics(string what, int first, atomic_t expected[$]);
    int seen_count;
    seen_count = atomic_log_addr.size() - first;
    if (seen_count != expected.size()) begin
      $error("%s: %0d AtomicCompares, expected %0d", what, seen_count, expected.size());
    end
    for (int i = 0; i < expected.size() && i < seen_count; i++) begin
      if (atomic_log_addr[first+i] != expected[i].addr ||
          atomic_log_compare[first+i] != expected[i].compare ||
          atomic_log_swap[first+i] != expected[i].swap) begin
        $error("%s: AtomicCompare %0d at %h compares %h swaps %h, expected at %h %h for %h", what,
               i, atomic_log_addr[first+i], atomic_log_compare[first+i], atomic_log_swap[first+i],
               expected[i].addr, expected[i].compare, expected[i].swap);
      end
      if (read_word(expected[i].addr, 0) != expected[i].swap) begin
        $error("%s: PTE at %h holds %h after the update, expected %h", what, expected[i].addr,
               read_word(expected[i].addr, 0), expected[i].swap);
      end
    end
  endfunction

  // An access walks and takes an update outcome of the given kind, and then
  // walks again as a commit walk once it is at the head of its core, as the
  // miss handler does it. The result check compares both with the reference.
  task automatic walk_commit(int k, int m, int space, vpn_t vpn, bit needs_d, ad_kind_e kind,
                             output walk_rsp_t final_rsp);
    int first;
    first = atomic_log_addr.size();
    @(negedge clk);
    present(k, m, space, vpn, needs_d, 8'd9, 0);
    wait_result(k, m, 5000);
    if (!last_rsp[k][m].update || last_rsp[k][m].ad_kind != kind) begin
      $error("space %0d vpn %h: first walk ended with update %0d kind %0d, expected kind %0d",
             space, vpn, last_rsp[k][m].update, last_rsp[k][m].ad_kind, kind);
    end
    if (atomic_log_addr.size() != first) $error("a walk that is not a commit walk wrote a PTE");
    @(negedge clk);
    present(k, m, space, vpn, needs_d, 8'd0, 1);
    ent[k][m].commit = 1;
    wait_result(k, m, 20000);
    final_rsp = last_rsp[k][m];
  endtask

  // Single-stage Sv48 and Sv39: A for a load, A and D for a store, and D
  // alone for a store to a page with A set
  task automatic test_ad_single();
    lat_min = 20;
    lat_max = 40;
    for (int i = 0; i < 2; i++) begin
      int space;
      space = i ? 2 : 0;
      for (int kind = 0; kind < 3; kind++) begin
        mapping_t      m;
        logic   [63:0] old;
        walk_rsp_t     rsp;
        atomic_t       expected[$];
        bit            store;
        int            first;
        store = kind != 0;
        m     = pick_fresh(space);
        mem[m.slot][2:1] = 2'b11;
        mem[m.slot][6]   = kind == 2;
        mem[m.slot][7]   = (kind == 0) ? 1'($urandom_range(0, 1)) : 1'b0;
        old   = mem[m.slot];
        first = atomic_log_addr.size();
        expected = '{expect_update(m.slot, store)};
        walk_commit(0, kind, space, m.base, store, AdVsLeaf, rsp);
        check_atomics($sformatf("space %0d kind %0d", space, kind), first, expected);
        if (rsp.fault || rsp.update || !rsp.entry.perm.a ||
            rsp.entry.perm.d != (store || old[7])) begin
          $error("space %0d kind %0d: commit walk ended with fault %0d update %0d perm %b", space,
                 kind, rsp.fault, rsp.update, rsp.entry.perm);
        end
        drain(2000);
      end
    end
    if (atomics != 6) $error("%0d AtomicCompares, expected 6", atomics);
  endtask

  // A nested walk with all four kinds of update, in the order of the
  // specification: the G leaf of the VS root table page (A), the G leaf of
  // the VS leaf's table page translated for a store (A and D), the VS leaf,
  // then the G leaf of the final page. A store in an Sv48 guest and a load
  // in an Sv39 guest.
  task automatic test_ad_order();
    lat_min = 20;
    lat_max = 40;
    for (int round = 0; round < 2; round++) begin
      int            space;
      bit            store;
      mapping_t      m;
      longint        table_page;
      longint        final_page;
      longint        g_top;
      longint        g_table;
      longint        g_final;
      walk_rsp_t     rsp;
      atomic_t       expected[$];
      int            first;
      space      = NestedSpace + round;
      store      = round == 0;
      m          = pick_fresh(space);
      table_page = vs_pte_gpa(space, m.base, 0) >> 12;
      final_page = mem[m.slot][53:10];
      if (final_page == table_page || final_page == longint'(spaces[space].root)) begin
        $fatal(1, "space %0d: the data page is a table page", space);
      end
      g_top   = g_leaf_own(space, spaces[space].root);
      g_table = g_leaf_own(space, table_page);
      g_final = g_leaf_own(space, final_page);

      mem[g_top][6]          = 1'b0;
      mem[g_top][4]          = 1'b1;
      mem[g_top][1]          = 1'b1;
      mem[g_table][7:6]      = 2'b01;
      mem[g_table][4]        = 1'b1;
      mem[g_table][2:1]      = 2'b11;
      mem[m.slot][7:6]       = 2'b00;
      mem[m.slot][2:1]       = 2'b11;
      mem[g_final][7:6]      = 2'b00;
      mem[g_final][4]        = 1'b1;
      mem[g_final][2:1]      = 2'b11;

      expected = '{
          expect_update(g_top, 0),
          expect_update(g_table, 1),
          expect_update(m.slot, store),
          expect_update(g_final, store)
      };
      first = atomic_log_addr.size();
      walk_commit(0, round, space, m.base, store, AdTable, rsp);
      check_atomics($sformatf("space %0d", space), first, expected);
      if (rsp.fault || rsp.update || !rsp.entry.perm.a || rsp.entry.perm.d != store ||
          !rsp.entry.gperm.w) begin
        $error("space %0d: commit walk ended with fault %0d update %0d perm %b gperm %b", space,
               rsp.fault, rsp.update, rsp.entry.perm, rsp.entry.gperm);
      end
      drain(3000);
    end
  endtask

  // The G leaf of the VS leaf's table page has W clear. The commit walk
  // takes an implicit guest-page fault with the GPA of the VS-stage PTE and
  // the VS leaf, and writes nothing.
  task automatic test_ad_gwrite();
    lat_min = 20;
    lat_max = 40;
    for (int round = 0; round < 2; round++) begin
      int            space;
      bit            store;
      mapping_t      m;
      longint        leaf_gpa;
      longint        g_table;
      logic   [63:0] old;
      perm_t         leaf_perm;
      walk_rsp_t     rsp;
      atomic_t       none[$];
      int            first;
      space    = NestedSpace + round;
      store    = round == 1;
      m        = pick_fresh(space);
      leaf_gpa = vs_pte_gpa(space, m.base, 0);
      g_table  = g_leaf_own(space, leaf_gpa >> 12);
      mem[g_table][6]   = 1'b1;
      mem[g_table][4]   = 1'b1;
      mem[g_table][2:1] = 2'b01;
      mem[m.slot][7:6]  = 2'b00;
      mem[m.slot][2:1]  = 2'b11;
      old   = mem[m.slot];
      leaf_perm = '{r: old[1], w: old[2], x: old[3], u: old[4], a: 1'b1, d: 1'b0};
      first = atomic_log_addr.size();
      walk_commit(0, round, space, m.base, store, AdVsLeaf, rsp);
      check_atomics($sformatf("space %0d", space), first, none);
      if (!rsp.fault || rsp.cause != CauseLoadGuestPage || !rsp.implicit ||
          rsp.gpa != pa_t'(leaf_gpa) || rsp.entry.perm != leaf_perm) begin
        $error("space %0d: fault %0d cause %0d implicit %0d gpa %h perm %b, expected a guest-page fault at %h",
               space, rsp.fault, rsp.cause, rsp.implicit, rsp.gpa, rsp.entry.perm, leaf_gpa);
      end
      if (mem[m.slot] != old) $error("space %0d: the VS leaf was written", space);
      drain(3000);
    end
  endtask

  // A guest under hgatp Bare reads its VS-stage tables at their guest
  // physical addresses and updates the leaf there, with no G-stage step
  task automatic test_ad_bare();
    int space;
    lat_min = 20;
    lat_max = 40;
    space   = FirstGuest + 2;
    for (int kind = 0; kind < 2; kind++) begin
      mapping_t      m;
      logic   [63:0] old;
      walk_rsp_t     rsp;
      atomic_t       expected[$];
      bit            store;
      int            first;
      store = kind == 1;
      m     = pick_fresh(space);
      mem[m.slot][2:1] = 2'b11;
      mem[m.slot][7:6] = {1'($urandom_range(0, 1)) && !store, 1'b0};
      old   = mem[m.slot];
      first = atomic_log_addr.size();
      expected = '{expect_update(m.slot, store)};
      walk_commit(0, kind, space, m.base, store, AdVsLeaf, rsp);
      check_atomics($sformatf("kind %0d", kind), first, expected);
      if (rsp.fault || rsp.update || !rsp.entry.virt || rsp.entry.gperm != 3'b111 ||
          !rsp.entry.perm.a || rsp.entry.perm.d != (store || old[7])) begin
        $error("kind %0d: commit walk ended with fault %0d update %0d virt %0d perm %b gperm %b",
               kind, rsp.fault, rsp.update, rsp.entry.virt, rsp.entry.perm, rsp.entry.gperm);
      end
      drain(2000);
    end
  endtask

  // Two commit walks of core 0 and core 1 entry m on clean single-stage
  // leaves. The first to reach its leaf hands its AtomicCompare over, which
  // is answered late, and the other then waits to hand over. Returns the
  // waiting core.
  task automatic two_commits(int m, output mapping_t first_map, output mapping_t waiting_map,
                             output int waiting_core, output atomic_t first_update);
    mapping_t maps_used[2];
    atomic_t  updates  [2];
    int       atomics_before;
    int       i;
    atomics_before = atomics;
    for (int k = 0; k < 2; k++) begin
      maps_used[k] = pick_fresh(0);
      mem[maps_used[k].slot][1] = 1'b1;
      mem[maps_used[k].slot][6] = 1'b0;
      updates[k] = expect_update(maps_used[k].slot, 0);
    end
    @(negedge clk);
    for (int k = 0; k < 2; k++) begin
      present(k, m, 0, maps_used[k].base, 0, 8'd0, 1);
      ent[k][m].commit = 1;
    end
    for (i = 0; i < 3000 && !(atomics == atomics_before + 1 && at_req_valid && !at_req_ready); i++)
      @(negedge clk);
    if (i == 3000) $fatal(1, "no commit walk waits to hand over its AtomicCompare");
    waiting_core = (atomic_log_addr[$] == maps_used[0].slot) ? 1 : 0;
    first_map    = maps_used[1-waiting_core];
    waiting_map  = maps_used[waiting_core];
    first_update = updates[1-waiting_core];
  endtask

  // Squash of a commit walk before its AtomicCompare is handed over (none
  // is sent), and after (it completes, the result is dropped, and the
  // context and ID stay reserved until both R and B arrived)
  task automatic test_ad_abandon();
    mapping_t      first_map;
    mapping_t      waiting_map;
    int            waiting;
    int            first;
    logic   [63:0] old;
    atomic_t       first_update;
    atomic_t       expected[$];
    lat_min        = 20;
    lat_max        = 20;
    atomic_r_delay = 300;
    atomic_b_delay = 300;
    first          = atomic_log_addr.size();
    two_commits(0, first_map, waiting_map, waiting, first_update);
    expected = '{first_update};
    old = mem[waiting_map.slot];
    ent[waiting][0].live = 0;
    wait_result(waiting, 0, 100);
    if (!last_rsp[waiting][0].dropped) $error("the squashed commit walk was not dropped");
    wait_result(1 - waiting, 0, 2000);
    drain(3000);
    check_atomics("squash before the hand-over", first, expected);
    if (mem[waiting_map.slot] != old) $error("the squashed commit walk wrote its PTE");

    for (int round = 0; round < 2; round++) begin
      mapping_t              m;
      logic [AxiIdWidth-1:0] id;
      int                    reads_before;
      int                    i;
      atomic_t               expected[$];
      atomic_r_delay = round ? 200 : 40;
      atomic_b_delay = round ? 40 : 200;
      m = pick_fresh(0);
      mem[m.slot][1] = 1'b1;
      mem[m.slot][6] = 1'b0;
      expected = '{expect_update(m.slot, 0)};
      first = atomic_log_addr.size();
      @(negedge clk);
      present(2, round, 0, m.base, 0, 8'd0, 1);
      ent[2][round].commit = 1;
      for (i = 0; i < 2000 && atomic_log_addr.size() == first; i++) @(negedge clk);
      if (i == 2000) $fatal(1, "round %0d: no AtomicCompare was sent", round);
      id           = atomic_log_id[$];
      reads_before = ar_count;
      ent[2][round].live = 0;
      wait_result(2, round, 100);
      if (!last_rsp[2][round].dropped) begin
        $error("round %0d: the squashed commit walk was not dropped", round);
      end

      // one of R and B has arrived
      for (i = 0; i < 400 && atomic_r_left[id] && atomic_b_left[id]; i++) @(negedge clk);
      wait_cycles(4);
      if (u_sched.ctx_valid_q == '0 || !u_axi.id_busy_q[id]) begin
        $error("round %0d: context or ID %0d given back before both answers", round, id);
      end
      for (i = 0; i < 400 && (atomic_r_left[id] || atomic_b_left[id]); i++) @(negedge clk);
      wait_cycles(4);
      if (u_sched.ctx_valid_q != '0 || u_axi.id_busy_q[id]) begin
        $error("round %0d: context or ID %0d still held after both answers", round, id);
      end
      if (ar_count != reads_before) $error("round %0d: the abandoned walk read again", round);
      check_atomics($sformatf("round %0d", round), first, expected);
      drain(2000);
    end
  endtask

  // The core squashes the ROB head in the cycle in which a commit walk hands
  // its AtomicCompare over. Its entry shows speculative in that cycle and no
  // longer live from the next, as the core TLB drives them. Neither AW nor W
  // of that AtomicCompare may become valid, and the PTE keeps its value. In
  // the second round the hand-over follows a wait behind another core's
  // AtomicCompare.
  task automatic test_ad_squash_handover();
    lat_min        = 20;
    lat_max        = 20;
    atomic_r_delay = 40;
    atomic_b_delay = 40;
    for (int round = 0; round < 2; round++) begin
      mapping_t      m;
      mapping_t      other_map;
      atomic_t       other_update;
      atomic_t       expected[$];
      logic   [63:0] old;
      int            k;
      int            first;
      int            i;
      int            seen_aw;
      int            seen_w;
      first = atomic_log_addr.size();
      if (round == 0) begin
        m = pick_fresh(0);
        mem[m.slot][1] = 1'b1;
        mem[m.slot][6] = 1'b0;
        k = 0;
        expected.delete();
        @(negedge clk);
        present(k, 0, 0, m.base, 0, 8'd0, 1);
        ent[k][0].commit = 1;
      end else begin
        two_commits(0, other_map, m, k, other_update);
        expected = '{other_update};
      end
      old = mem[m.slot];
      for (i = 0; i < 3000 && !(at_req_valid && at_req_ready && at_req_addr == pa_t'(m.slot)); i++)
        @(negedge clk);
      if (i == 3000) $fatal(1, "round %0d: the commit walk never hands over", round);

      // head squash in the hand-over cycle
      miss_nonspec[k] <= '0;
      ent[k][0].live = 0;
      seen_aw = 0;
      seen_w  = 0;
      repeat (60) begin
        @(negedge clk);
        if (aw_valid) seen_aw++;
        if (w_valid) seen_w++;
      end
      if (seen_aw != 0 || seen_w != 0) begin
        $error("round %0d: %0d cycles of AW and %0d of W after the squash of the hand-over cycle",
               round, seen_aw, seen_w);
      end
      wait_result(k, 0, 100);
      if (!last_rsp[k][0].dropped) $error("round %0d: the squashed commit walk was not dropped", round);
      wait_result(1 - k, 0, 2000);
      drain(2000);
      check_atomics($sformatf("round %0d", round), first, expected);
      if (mem[m.slot] != old) $error("round %0d: the squashed commit walk wrote its PTE", round);
    end
  endtask

  // A fence covers a commit walk that waits to hand over its AtomicCompare.
  // The walk restarts from the root instead. Unchanged, it reaches the
  // leaf again and then updates it. With A set meanwhile by another agent,
  // it ends with the translation and writes nothing.
  task automatic test_ad_fence();
    lat_min        = 20;
    lat_max        = 20;
    atomic_r_delay = 300;
    atomic_b_delay = 300;
    for (int kind = 0; kind < 2; kind++) begin
      mapping_t      first_map;
      mapping_t      waiting_map;
      int            waiting;
      int            first;
      int            fence_reads;
      int            leaf_at;
      logic   [63:0] old;
      atomic_t       first_update;
      atomic_t       expected[$];
      first = atomic_log_addr.size();
      two_commits(kind, first_map, waiting_map, waiting, first_update);
      old = mem[waiting_map.slot];
      if (kind == 1) begin
        old_mem[waiting_map.slot] = old;
        mem[waiting_map.slot][6]  = 1'b1;
        change_open               = 1;
        cover_epoch               = next_epoch + 1;
      end
      flits.push_back('{kind: FlitScope, leaf: '0, last: 1, epoch: next_epoch + 1,
                      scope: '{kind: ScopeAddr, virt: 0, vpn: waiting_map.base, asid: '0,
                               vmid: '0}});
      next_epoch++;
      groups++;
      while (!inv_valid) @(negedge clk);
      if (!(at_req_valid && !at_req_ready)) begin
        $error("kind %0d: the fence found no walk waiting", kind);
      end
      fence_reads = ar_log_addr.size();
      wait_result(waiting, kind, 3000);
      wait_result(1 - waiting, kind, 3000);
      drain(3000);

      // every PTE of the walk read again after the fence, before any update
      leaf_at = ar_log_addr.size();
      if (kind == 0) begin
        for (int i = first; i < atomic_log_addr.size(); i++) begin
          if (atomic_log_addr[i] == waiting_map.slot) leaf_at = atomic_log_reads[i];
        end
      end
      for (int l = spaces[0].top; l >= 0; l--) begin
        longint slot;
        bit     read_again;
        slot       = pte_slot(0, waiting_map.base, l, 0);
        read_again = 0;
        for (int i = fence_reads; i < leaf_at; i++) if (ar_log_addr[i] == slot) read_again = 1;
        if (!read_again) $error("kind %0d: level %0d PTE not read again after the fence", kind, l);
      end

      expected.push_back(first_update);
      if (kind == 0) expected.push_back('{addr: waiting_map.slot, compare: old, swap: old | PteA});
      check_atomics($sformatf("kind %0d", kind), first, expected);
    end
  endtask

  // A fresh level-0 mapping with an execute-only 4 KiB G-stage leaf of its
  // own for the mapping's last-level table page
  function automatic mapping_t mxr_mapping(int space, output longint table_gpa,
                                           output longint g_table, output logic [63:0] saved);
    mapping_t m;
    m         = pick_fresh(space);
    table_gpa = vs_pte_gpa(space, m.base, 0);
    if (mem[m.slot][53:10] == table_gpa >> 12) begin
      $fatal(1, "space %0d: the data page is its own table", space);
    end
    g_table   = g_leaf_own(space, table_gpa >> 12);
    saved     = mem[g_table];
    mem[g_table][3:1] = 3'b100;
    mem[g_table][4]   = 1'b1;
    mem[g_table][6]   = 1'b1;
    return m;
  endfunction

  // One walk of core 0 entry m under the given mstatus.MXR. Returns its
  // result and whether the G-stage leaf of the table page was read.
  task automatic mxr_walk(int m, int space, vpn_t vpn, bit mxr, longint g_table,
                          output walk_rsp_t rsp, output bit leaf_read, output int gpa_hit_count);
    int first;
    int hits;
    spaces[space].g_mxr = mxr;
    first = ar_log_addr.size();
    hits  = gpa_hits;
    @(negedge clk);
    present(0, m, space, vpn, 0, 8'd1, 0);
    wait_result(0, m, 3000);
    rsp       = last_rsp[0][m];
    leaf_read = 0;
    for (int i = first; i < ar_log_addr.size(); i++) if (ar_log_addr[i] == g_table) leaf_read = 1;
    gpa_hit_count = gpa_hits - hits;
    // promotion of the walk-cache entries, through the register stage
    while (fill_queue[0].size() != 0) @(negedge clk);
    wait_cycles(4);
  endtask

  function automatic void expect_guest_fault(string what, walk_rsp_t rsp, longint table_gpa);
    if (!rsp.fault || rsp.update || rsp.cause != CauseLoadGuestPage || !rsp.implicit ||
        rsp.gpa != pa_t'(table_gpa) || rsp.fills.valid != '0) begin
      $error("%s: fault %0d cause %0d implicit %0d gpa %h fills %b, expected an implicit guest-page fault at %h",
             what, rsp.fault, rsp.cause, rsp.implicit, rsp.gpa, rsp.fills.valid, table_gpa);
    end
  endfunction

  // The translation, carrying the GPA entry of the table page with the
  // leaf's permissions (R clear, X set)
  function automatic void expect_gpa_fill(string what, walk_rsp_t rsp, int space,
                                          longint table_gpa);
    bit found;
    if (rsp.fault || rsp.update) begin
      $error("%s: fault %0d cause %0d update %0d, expected a translation", what, rsp.fault,
             rsp.cause, rsp.update);
    end
    found = 0;
    for (int f = 0; f < WalkFills; f++) begin
      if (rsp.fills.valid[f] && rsp.fills.entry[f].kind == WcGpa) begin
        found = 1;
        if (rsp.fills.entry[f].page != vpn_t'(table_gpa >> 12) ||
            rsp.fills.entry[f].vmid != spaces[space].vmid || rsp.fills.entry[f].gperm.r ||
            !rsp.fills.entry[f].gperm.x) begin
          $error("%s: GPA entry for page %h vmid %0d gperm %b, expected page %h vmid %0d with X only",
                 what, rsp.fills.entry[f].page, rsp.fills.entry[f].vmid,
                 rsp.fills.entry[f].gperm, table_gpa >> 12, spaces[space].vmid);
        end
      end
    end
    if (!found) $error("%s: the translation carries no GPA entry", what);
  endfunction

  // The G-stage leaf of a last-level VS-stage table page is made execute
  // only, so a walk may read that table under mstatus.MXR alone. The GPA
  // entry keeps the leaf's R and X and is used only by a walk whose own
  // MXR allows the read. Otherwise the G-stage is walked again from memory
  // and the walk takes an implicit guest-page fault at the GPA of the PTE.
  // Each guest runs two rounds from cold walk caches. First MXR is set, so
  // the entry is promoted before the walk with MXR clear. Then it is the
  // other way round, and the fault caches nothing.
  task automatic test_gpa_mxr();
    lat_min    = 20;
    lat_max    = 20;
    fills_on   = 1;
    fill_drop  = 0;
    fill_delay = 4;
    for (int round = 0; round < 4; round++) begin
      int            space;
      bit            saved_mxr;
      mapping_t      m;
      longint        table_gpa;
      longint        g_table;
      logic   [63:0] saved;
      walk_rsp_t     rsp;
      bit            leaf_read;
      int            hits;
      string         what;
      space     = NestedSpace + round / 2;
      saved_mxr = spaces[space].g_mxr;

      // every guest walk-cache entry of the VMID removed, so each round starts cold
      flits.push_back('{kind: FlitScope, leaf: '0, last: 1, epoch: next_epoch + 1,
                      scope: '{kind: ScopeVmid, virt: 1, vpn: '0, asid: '0,
                               vmid: spaces[space].vmid}});
      next_epoch++;
      groups++;
      drain(2000);

      spaces[space].g_mxr = 1;
      m = mxr_mapping(space, table_gpa, g_table, saved);
      what = $sformatf("space %0d vpn %h", space, m.base);

      if (round % 2 == 0) begin
        // MXR set: the walk reads the leaf and its GPA entry is promoted
        mxr_walk(0, space, m.base, 1, g_table, rsp, leaf_read, hits);
        expect_gpa_fill({what, ", MXR set"}, rsp, space, table_gpa);
        if (!leaf_read) $error("%s, MXR set: the G-stage leaf of the table was not read", what);

        // MXR clear: the entry does not match, so the leaf is read again
        mxr_walk(1, space, m.base, 0, g_table, rsp, leaf_read, hits);
        expect_guest_fault({what, ", MXR clear"}, rsp, table_gpa);
        if (!leaf_read || hits != 0) begin
          $error("%s, MXR clear: G-stage leaf read %0d, %0d GPA hits; expected a read and no hit",
                 what, leaf_read, hits);
        end

        // MXR set again: the entry is still there and serves the walk
        mxr_walk(2, space, m.base, 1, g_table, rsp, leaf_read, hits);
        if (rsp.fault || rsp.update) $error("%s, MXR set again: no translation", what);
        if (leaf_read || hits == 0) begin
          $error("%s, MXR set again: G-stage leaf read %0d, %0d GPA hits; expected a GPA hit",
                 what, leaf_read, hits);
        end
      end else begin
        // MXR clear first: the fault leaves nothing to promote
        mxr_walk(0, space, m.base, 0, g_table, rsp, leaf_read, hits);
        expect_guest_fault({what, ", MXR clear first"}, rsp, table_gpa);
        if (!leaf_read) $error("%s, MXR clear first: the G-stage leaf was not read", what);

        // MXR set: nothing was cached, so the leaf is read from memory
        mxr_walk(1, space, m.base, 1, g_table, rsp, leaf_read, hits);
        expect_gpa_fill({what, ", MXR set after the fault"}, rsp, space, table_gpa);
        if (!leaf_read || hits != 0) begin
          $error("%s, MXR set after the fault: G-stage leaf read %0d, %0d GPA hits; expected a read and no hit",
                 what, leaf_read, hits);
        end
      end
      $display("%s: table page %h, G-stage leaf at %h, %0d GPA hits so far", what,
               table_gpa >> 12, g_table, gpa_hits);
      mem[g_table] = saved;
      spaces[space].g_mxr = saved_mxr;
      drain(2000);
    end
    if (walks_done != 10) $error("%0d walks checked, expected 10", walks_done);
  endtask

  // A random draw can leave a guest without a walk that ends in an implicit
  // guest-page fault, because the same draw builds the tables. Such a guest
  // gets directed walks whose last VS-stage table page loses its G-stage
  // leaf. A walk that first stops for an A/D update or a commit walk is
  // retried on another page.
  task automatic top_up_implicit();
    kill_rate = 0;
    for (int space = FirstGuest; space < NumSpaces; space++) begin
      int tries;
      if (!two_stage(space) || spaces[space].mode == SatpBare) continue;
      for (tries = 0; tries < 16; tries++) begin
        int            implicit_faults;
        mapping_t      m;
        longint        table_gpa;
        longint        g_table;
        logic   [63:0] saved;
        implicit_faults = 0;
        for (int l = 0; l < 4; l++) implicit_faults += seen[space][OutGuestImplicit][l];
        if (implicit_faults != 0) break;

        // walk caches of the guest emptied first, since the leaf changes
        for (int k = 0; k < NumCores; k++) while (fill_queue[k].size() != 0) @(negedge clk);
        flits.push_back('{kind: FlitScope, leaf: '0, last: 1, epoch: next_epoch + 1,
                        scope: '{kind: ScopeVmid, virt: 1, vpn: '0, asid: '0,
                                 vmid: spaces[space].vmid}});
        next_epoch++;
        groups++;
        drain(2000);

        m         = pick_fresh(space);
        table_gpa = vs_pte_gpa(space, m.base, 0);
        g_table   = g_leaf_own(space, table_gpa >> 12);
        saved     = mem[g_table];
        mem[g_table][0] = 1'b0;
        @(negedge clk);
        present(0, 0, space, m.base, 0, 8'd1, 0);
        wait_result(0, 0, 5000);
        drain(2000);
        mem[g_table] = saved;
        $display("space %0d vpn %h: directed walk with the G-stage leaf of table page %h cleared",
                 space, m.base, table_gpa >> 12);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    ctrl = '0;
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
    fills_on      = $test$plusargs("FILLS");
    if (!$value$plusargs("FILL_DROP=%d", fill_drop)) fill_drop = 10;
    if (!$value$plusargs("FILL_DELAY=%d", fill_delay)) fill_delay = 40;
    if ($test$plusargs("SHARED_IDS")) ctrl.shared_ids = 1'b1;
    ad_on = $test$plusargs("AD");
    ctrl.ad_hardware = ad_on;
    if (!$value$plusargs("CLEAN=%d", clean_rate)) clean_rate = 0;
    if (!$value$plusargs("COMMIT=%d", commit_rate)) commit_rate = 0;
    if (!$value$plusargs("AT_ERROR=%d", atomic_error_rate)) atomic_error_rate = 0;
    if (!$value$plusargs("AT_CLASH=%d", atomic_clash_rate)) atomic_clash_rate = 0;
    atomic_r_delay = 0;
    atomic_b_delay = 0;
    flit_gaps      = 1;
    auto_requests = 0;
    auto_fences   = 0;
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
    wc_fill_valid  = '0;
    wc_fill        = '0;
    r_valid        = 1'b0;
    r              = '0;
    r_is_bad       = 1'b0;
    b_valid        = 1'b0;
    b              = '0;
    b_is_bad       = 1'b0;
    aw_ready       = 1'b0;
    w_ready        = 1'b0;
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
        if ($test$plusargs("COVER")) begin
          top_up_implicit();
          check_cover();
        end
        if (fills_on) begin
          $display("walk caches: %0d fills promoted, %0d VS, %0d G and %0d GPA hits, %0d VS, %0d G and %0d GPA entries valid at the end",
                   fills_sent, vs_hits, g_hits, gpa_hits, $countones(u_sched.u_wc_vs.valid_q),
                   $countones(u_sched.u_wc_g.valid_q), $countones(u_sched.u_wc_gpa.valid_q));
          // fences clean the G-stage caches often, so they may miss all along
          if (vs_hits == 0 || g_hits + gpa_hits == 0 || (fence_rate == 0 && (g_hits == 0 || gpa_hits == 0)))
            $error("a walk cache never hit");
        end else if (vs_hits + g_hits + gpa_hits != 0) begin
          $error("a walk cache hit without fills");
        end
        if ($test$plusargs("COVER") && fence_rate != 0 && gpa_changes == 0)
          $error("no G-stage leaf was changed under a scope by guest physical address");
      end
      "age":     test_age();
      "abandon": test_abandon();
      "spec":    test_spec();
      "fence":   test_fence_directed();
      "rate":    test_rate();
      "gpa":     test_gpa();
      "vs_leaf_fence": test_vs_leaf_fence();
      "mode_range": test_mode_range();
      "fill_fence": test_fill_fence();
      "held_result": test_held_result();
      "own_table": test_own_table();
      "gpa_mxr": test_gpa_mxr();
      "reset":   test_reset();
      "ad_single": test_ad_single();
      "ad_order": test_ad_order();
      "ad_abandon": test_ad_abandon();
      "ad_squash_handover": test_ad_squash_handover();
      "ad_fence": test_ad_fence();
      "ad_gwrite": test_ad_gwrite();
      "ad_bare": test_ad_bare();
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
    if (ad_on) begin
      $display("A/D update: %0d update outcomes (%0d table, %0d VS leaf, %0d G leaf), %0d commit walks, %0d commit results, %0d AtomicCompares, %0d errors, %0d compare clashes",
               update_results, ad_kinds[AdTable], ad_kinds[AdVsLeaf], ad_kinds[AdGLeaf],
               commit_walks, commit_results, atomics, atomic_errors, atomic_clashes);
      if (atomic_error_rate != 0 && atomic_errors == 0) $error("no AtomicCompare error was answered");
      if (atomic_clash_rate != 0 && atomic_clashes == 0) $error("no AtomicCompare found another value");
      if (commit_rate != 0 && (atomics == 0 || ad_kinds[AdVsLeaf] == 0 || ad_kinds[AdGLeaf] == 0))
        $error("the A/D update outcomes were not all reached");
    end else if (update_results != 0 || atomics != 0) begin
      $error("A/D update is off, yet %0d update outcomes and %0d AtomicCompares", update_results,
             atomics);
    end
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
