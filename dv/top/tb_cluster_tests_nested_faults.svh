// Directed nested-translation tests: faults, guest hits and nested squash bursts

  localparam bit [7:0] GuestLeafFlags = PteV | PteR | PteW | PteX | PteU | PteA | PteD;
  localparam bit [7:0] VsLeafFlags    = PteLeafRwx;

  typedef bit [55:0] guest_pa_t;

  // ---------------------------------------------------------------------------
  // Guest address space: VS-stage tables in guest physical memory and the
  // Sv48x4 tables that map them
  // ---------------------------------------------------------------------------
  // Every guest page-table page and every data page gets a G-stage root slot
  // of its own, so a change to any G-stage PTE on its path touches nothing
  // else the walk uses.
  class guest_space;
    tb_memory    mem;
    paddr_t      g_root;
    guest_pa_t   vs_root;
    bit          sv39;
    bit          g_bare;
    bit [13:0]   vmid;
    bit [15:0]   asid;
    int unsigned next_slot;

    function new(tb_memory mem, bit sv39, bit g_bare, int unsigned id);
      this.mem    = mem;
      this.sv39   = sv39;
      this.g_bare = g_bare;
      this.vmid   = 14'(id);
      this.asid   = 16'(id + 16'h100);
      next_slot   = $urandom_range(1900, 1);
      if (!g_bare) begin
        // the Sv48x4 root is 16 KiB and aligned to its size
        while (mem.next_table[13:12] != 2'b00) void'(mem.alloc_table());
        g_root = mem.alloc_table();
        repeat (3) void'(mem.alloc_table());
      end
      vs_root = new_table();
    endfunction

    function int top_level();
      return sv39 ? 2 : 3;
    endfunction

    function guest_pa_t fresh_gpa();
      guest_pa_t gpa = {6'b0, 11'(next_slot), 27'($urandom), 12'h000};
      next_slot++;
      return gpa;
    endfunction

    // A guest page-table page, mapped by a 4 KiB G-stage leaf
    function guest_pa_t new_table();
      paddr_t host_page = mem.alloc_table();
      guest_pa_t gpa;
      if (g_bare) return host_page;
      gpa = fresh_gpa();
      map_g(gpa, host_page, 0, GuestLeafFlags);
      return gpa;
    endfunction

    static function paddr_t g_slot(paddr_t level_table, guest_pa_t gpa, int level);
      if (level == 3) return level_table + 56'(gpa[49:39]) * 8;
      return level_table + 56'(gpa[12 + 9 * level +: 9]) * 8;
    endfunction

    static function guest_pa_t vs_slot(guest_pa_t level_table, vaddr_t va, int level);
      return level_table + 56'(va[12 + 9 * level +: 9]) * 8;
    endfunction

    function void map_g(guest_pa_t gpa, paddr_t hpa, int level, bit [7:0] flags,
                        bit [9:0] high = '0);
      paddr_t level_table = g_root;
      if (g_bare) return;
      for (int i = 3; i > level; i--) begin
        paddr_t    slot = g_slot(level_table, gpa, i);
        bit [63:0] pte  = mem.read_now(slot);
        if (!pte[0]) begin
          pte = {10'b0, 44'(mem.alloc_table() >> 12), 2'b0, PteV};
          mem.write(slot, pte);
        end else if (pte[3:1] != 3'b000) begin
          $fatal(1, "guest map: GPA %h crosses a G-stage leaf at level %0d", gpa, i);
        end
        level_table = paddr_t'({pte[53:10], 12'b0});
      end
      mem.write(g_slot(level_table, gpa, level), {high, 44'(hpa >> 12), 2'b0, flags});
    endfunction

    // Host address of the G-stage PTE of a GPA at a level, zero when the
    // path ends above it
    function paddr_t g_pte(guest_pa_t gpa, int level);
      paddr_t level_table = g_root;
      for (int i = 3; i > level; i--) begin
        bit [63:0] pte = mem.read_now(g_slot(level_table, gpa, i));
        if (!pte[0] || pte[3:1] != 3'b000) return '0;
        level_table = paddr_t'({pte[53:10], 12'b0});
      end
      return g_slot(level_table, gpa, level);
    endfunction

    function int g_leaf_level(guest_pa_t gpa);
      for (int i = 3; i >= 0; i--) begin
        paddr_t    addr = g_pte(gpa, i);
        bit [63:0] pte;
        if (addr == '0) return -1;
        pte = mem.read_now(addr);
        if (pte[0] && pte[3:1] != 3'b000) return i;
      end
      return -1;
    endfunction

    function paddr_t g_leaf(guest_pa_t gpa);
      int level = g_leaf_level(gpa);
      if (level < 0) $fatal(1, "guest space: GPA %h has no G-stage leaf", gpa);
      return g_pte(gpa, level);
    endfunction

    // Host address of a guest page-table word as the tables map it now
    function paddr_t host(guest_pa_t gpa);
      int        level;
      bit [63:0] pte;
      paddr_t    mask;
      if (g_bare) return gpa;
      level = g_leaf_level(gpa);
      if (level < 0) $fatal(1, "guest space: GPA %h has no G-stage leaf", gpa);
      pte  = mem.read_now(g_pte(gpa, level));
      mask = (56'd1 << (12 + 9 * level)) - 1;
      return (paddr_t'({pte[53:10], 12'b0}) & ~mask) | (gpa & mask);
    endfunction

    function void map_vs(vaddr_t va, guest_pa_t gpa, int level, bit [7:0] flags,
                         bit [9:0] high = '0);
      guest_pa_t level_table = vs_root;
      for (int i = top_level(); i > level; i--) begin
        paddr_t    addr = host(vs_slot(level_table, va, i));
        bit [63:0] pte  = mem.read_now(addr);
        if (!pte[0]) begin
          pte = {10'b0, 44'(new_table() >> 12), 2'b0, PteV};
          mem.write(addr, pte);
        end else if (pte[3:1] != 3'b000) begin
          $fatal(1, "guest map: VA %h crosses a VS-stage leaf at level %0d", va, i);
        end
        level_table = guest_pa_t'({pte[53:10], 12'b0});
      end
      mem.write(host(vs_slot(level_table, va, level)), {high, 44'(gpa >> 12), 2'b0, flags});
    endfunction

    // GPA of the VS-stage table that holds the PTE of va at a level
    function guest_pa_t vs_table(vaddr_t va, int level);
      guest_pa_t level_table = vs_root;
      for (int i = top_level(); i > level; i--) begin
        bit [63:0] pte = mem.read_now(host(vs_slot(level_table, va, i)));
        level_table = guest_pa_t'({pte[53:10], 12'b0});
      end
      return level_table;
    endfunction

    function paddr_t vs_pte(vaddr_t va, int level);
      return host(vs_slot(vs_table(va, level), va, level));
    endfunction

    function void set_bits(paddr_t addr, bit [63:0] bits);
      mem.write(addr, mem.read_now(addr) | bits);
    endfunction

    function void clear_bits(paddr_t addr, bit [63:0] bits);
      mem.write(addr, mem.read_now(addr) & ~bits);
    endfunction

    function csr_t csr(csr_t base);
      csr_t value = base;
      value.vsatp_mode  = sv39 ? SatpSv39 : SatpSv48;
      value.vsatp_asid  = asid;
      value.vsatp_ppn   = ppn_t'(vs_root >> 12);
      value.hgatp_mode  = g_bare ? SatpBare : HgatpSv48x4;
      value.hgatp_vmid  = vmid;
      value.hgatp_ppn   = g_bare ? ppn_t'(0) : ppn_t'(g_root >> 12);
      value.mstatus_sum  = 1'b0;
      value.mstatus_mxr  = 1'b0;
      value.vsstatus_sum = 1'b0;
      value.vsstatus_mxr = 1'b0;
      return value;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // One directed access and the kind of answer its construction calls for
  // ---------------------------------------------------------------------------
  typedef enum int {
    ExpectOk,
    ExpectPage,
    ExpectGuest,
    ExpectGuestImplicit,
    ExpectAccess
  } expect_e;

  class guest_case;
    guest_space space;
    vaddr_t     va;
    guest_pa_t  gpa;
    access_e    access;
    priv_e      priv;
    bit         virt = 1;
    csr_t       csr;
    expect_e    expected;
    bit         at_port;
    bit         huge;  // a 512 GiB page
    string      what;
    tb_instr    in;
  endclass

  int unsigned guest_ids;
  csr_t        host_csr [Cores];

  function automatic guest_space new_guest_space(bit sv39, bit g_bare = 0);
    guest_space space = new(env.mem, sv39, g_bare, ++guest_ids);
    return space;
  endfunction

  function automatic vaddr_t guest_va(bit sv39);
    int     bits = sv39 ? 39 : 48;
    vaddr_t va   = {$urandom, $urandom};
    vaddr_t low  = (64'd1 << (bits - 1)) - 1;
    va        = $urandom_range(3) == 0 ? (va | ~low) : (va & low);
    va[11:0]  = {9'($urandom), 3'b000};
    return va;
  endfunction

  function automatic paddr_t page_mask(int level);
    return (56'd1 << (12 + 9 * level)) - 1;
  endfunction

  function automatic paddr_t data_hpa(int level);
    paddr_t hpa = paddr_t'({$urandom, $urandom}) & ((56'd1 << 46) - 1);
    return hpa & ~page_mask(level);
  endfunction

  // A guest page of the given VS-stage and G-stage leaf levels and flags in
  // a space of its own
  function automatic guest_case new_guest_case(bit sv39, int vs_level, bit [7:0] vs_flags,
                                               int g_level, bit [7:0] g_flags, access_e access,
                                               priv_e priv, expect_e expected, string what,
                                               bit g_bare = 0);
    guest_case gc = new();
    guest_pa_t base;
    gc.space    = new_guest_space(sv39, g_bare);
    gc.va       = guest_va(sv39);
    gc.access   = access;
    gc.priv     = priv;
    gc.expected = expected;
    gc.what     = what;
    gc.huge     = vs_level == 3 && (g_bare || g_level == 3);
    base        = (g_bare ? guest_pa_t'(data_hpa(vs_level)) : gc.space.fresh_gpa()) &
                  ~page_mask(vs_level);
    gc.gpa      = base | (gc.va[55:0] & page_mask(vs_level));
    gc.space.map_vs(gc.va, base, vs_level, vs_flags);
    gc.space.map_g(gc.gpa & ~page_mask(g_level), data_hpa(g_level), g_level, g_flags);
    gc.csr      = gc.space.csr(host_csr[0]);
    return gc;
  endfunction

  // A G-stage-only page (vsatp Bare): the GPA is the VA
  function automatic guest_case new_bare_vs_case(int g_level, bit [7:0] g_flags, access_e access,
                                                 priv_e priv, expect_e expected, string what);
    guest_case gc = new();
    guest_pa_t page;
    gc.space    = new_guest_space(0);
    page        = gc.space.fresh_gpa();
    gc.va       = {14'b0, page[49:12], 9'($urandom), 3'b000};
    gc.gpa      = gc.va[55:0];
    gc.access   = access;
    gc.priv     = priv;
    gc.expected = expected;
    gc.what     = what;
    gc.space.map_g(gc.gpa & ~page_mask(g_level), data_hpa(g_level), g_level, g_flags);
    gc.csr            = gc.space.csr(host_csr[0]);
    gc.csr.vsatp_mode = SatpBare;
    gc.csr.vsatp_ppn  = '0;
    return gc;
  endfunction

  function automatic access_e access_of(int index);
    case (index % 3)
      0:       return AccFetch;
      1:       return AccLoad;
      default: return AccStore;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Expected answers
  // ---------------------------------------------------------------------------
  function automatic bit expect_holds(expect_e expected, access_e access, ref_result_t ref_result);
    case (expected)
      ExpectOk:            return ref_result.cause == CauseNone;
      ExpectPage:          return ref_result.cause == ref_page_fault(access);
      ExpectGuest:         return ref_result.cause == ref_guest_fault(access) &&
                                  !ref_result.implicit;
      ExpectGuestImplicit: return ref_result.cause == ref_guest_fault(access) &&
                                  ref_result.implicit;
      default:             return ref_result.cause == ref_access_fault(access);
    endcase
  endfunction

  function automatic string answer_text(cause_e cause, paddr_t pa, bit [63:0] gpa, bit implicit);
    return $sformatf("%s pa %h gpa %h implicit %0d", cause.name(), pa, gpa, implicit);
  endfunction

  // The answer must equal the reference model's walk of the tables as they
  // are now, which no earlier access of another space can have cached
  function automatic bit guest_check(tb_instr in, string what, expect_e expected, bit at_port);
    ref_result_t ref_result = ref_translate(env.mem, in.req, in.csr, env.mem.version);
    bit         same;
    string      seen;
    string      want;
    int         latency = in.answer_cycle - in.accept_cycle;
    seen = answer_text(in.rsp.cause, in.rsp.pa, in.rsp.gpa, in.rsp.implicit);
    want = answer_text(ref_result.cause, ref_result.pa, ref_result.gpa, ref_result.implicit);
    if (!expect_holds(expected, in.req.access, ref_result))
      fail($sformatf("%s: the reference model answers %s for a case built as %s", what, want,
                     expected.name()));
    same = in.rsp.cause == ref_result.cause && in.rsp.gpa == ref_result.gpa &&
           in.rsp.implicit == ref_result.implicit &&
           (ref_result.cause != CauseNone || in.rsp.pa == paddr_t'(ref_result.pa));
    if (!same)
      fail($sformatf("%s: ROB %0d %s va %h priv %s virt %0d answered %s at T+%0d, model %s",
                     what, in.rob, in.req.access.name(), in.req.va, in.req.priv.name(),
                     in.req.virt, seen, latency, want));
    if ((at_port || ref_result.at_port) && latency != 2)
      fail($sformatf("%s: answered at T+%0d, expected at the port at T+2", what, latency));
    return same;
  endfunction

  // Up to four cases at once, one per core
  task automatic run_guest_cases(guest_case cases [$]);
    int failures = error_count;
    for (int first = 0; first < cases.size(); first += Cores) begin
      int last = first + Cores < cases.size() ? first + Cores : cases.size();
      for (int i = first; i < last; i++) begin
        tb_core cm = env.cores[i - first];
        cm.csr = cases[i].csr;
        cases[i].in = cm.alloc_mem(cases[i].va, cases[i].access, cases[i].priv, cases[i].what);
        cases[i].in.req.virt = cases[i].virt;
      end
      for (int i = first; i < last; i++) wait_done(cases[i].in);
      for (int i = first; i < last; i++)
        void'(guest_check(cases[i].in, cases[i].what, cases[i].expected, cases[i].at_port));
      drain(20000, 4);
    end
    $display("%0d directed cases, %0d errors", cases.size(), error_count - failures);
  endtask

  task automatic guest_setup();
    env.setup_contexts();
    for (int c = 0; c < Cores; c++) host_csr[c] = env.cores[c].csr;
    reset_cluster();
    axi_latency(10, 30);
  endtask

  // ---------------------------------------------------------------------------
  // G-stage faults on a guest page-table page, at each VS-stage level
  // ---------------------------------------------------------------------------
  typedef enum int {
    TableInvalid,
    TableUserClear,
    TableAccessedClear,
    TableNoRead,
    TableMisaligned,
    TableReserved,
    TableTooWide
  } table_fault_e;

  // Break the G-stage translation of the VS-stage table that holds the
  // level's PTE of the case's VA
  function automatic void break_table(guest_case gc, int level, table_fault_e kind);
    guest_space space = gc.space;
    guest_pa_t  gpa   = space.vs_table(gc.va, level);
    paddr_t     leaf  = space.g_leaf(gpa);
    case (kind)
      TableInvalid:       space.clear_bits(leaf, 64'(PteV));
      TableUserClear:     space.clear_bits(leaf, 64'(PteU));
      TableAccessedClear: space.clear_bits(leaf, 64'(PteA));
      // X alone, which an implicit read accepts only with mstatus.MXR
      TableNoRead:        space.clear_bits(leaf, 64'(PteR | PteW));
      TableMisaligned: begin
        paddr_t hpa = data_hpa(1) | 56'h1000;
        env.mem.write(space.g_pte(gpa, 1), {10'b0, 44'(hpa >> 12), 2'b0, GuestLeafFlags});
      end
      TableReserved:      space.set_bits(leaf, 64'd1 << $urandom_range(63, 54));
      default: begin
        if (level == space.top_level()) gc.csr.vsatp_ppn[38] = 1'b1;
        else space.set_bits(space.vs_pte(gc.va, level + 1), 64'd1 << 48);
      end
    endcase
  endfunction

  task automatic test_nested_implicit(bit sv39);
    guest_case cases [$];
    guest_setup();
    for (int level = sv39 ? 2 : 3; level >= 0; level--) begin
      for (int kind = 0; kind <= int'(TableTooWide); kind++) begin
        for (int a = 0; a < 3; a++) begin
          table_fault_e fault = table_fault_e'(kind);
          guest_case    gc;
          gc = new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags, access_of(a), PrivS,
                              ExpectGuestImplicit,
                              $sformatf("%s table level %0d %s %s", sv39 ? "Sv39" : "Sv48", level,
                                        fault.name(), access_of(a).name()));
          break_table(gc, level, fault);
          cases.push_back(gc);
        end
      end
    end
    // with mstatus.MXR an execute-only G-stage leaf serves the implicit read
    for (int a = 0; a < 3; a++) begin
      guest_case gc = new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags, access_of(a), PrivS,
                                     ExpectOk, $sformatf("table G leaf X only with mstatus.MXR %s",
                                                         access_of(a).name()));
      break_table(gc, 0, TableNoRead);
      gc.csr.mstatus_mxr = 1'b1;
      cases.push_back(gc);
    end
    run_guest_cases(cases);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // VS-stage faults
  // ---------------------------------------------------------------------------
  task automatic test_nested_vs();
    guest_case cases [$];
    guest_setup();
    for (int a = 0; a < 6; a++) begin
      access_e   access = access_of(a);
      bit        sv39   = a >= 3;
      string     space  = sv39 ? "Sv39" : "Sv48";
      guest_case gc;

      cases.push_back(new_guest_case(sv39, 0, VsLeafFlags & ~PteV, 0, GuestLeafFlags, access,
                                     PrivS, ExpectPage, {space, " VS leaf invalid"}));
      cases.push_back(new_guest_case(sv39, 0, PteV | PteW | PteX | PteA | PteD, 0, GuestLeafFlags,
                                     access, PrivS, ExpectPage, {space, " VS leaf W without R"}));
      gc = new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags, access, PrivS, ExpectPage,
                          {space, " VS leaf reserved bit"});
      gc.space.set_bits(gc.space.vs_pte(gc.va, 0), 64'd1 << $urandom_range(63, 54));
      cases.push_back(gc);
      gc = new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags, access, PrivS, ExpectPage,
                          {space, " VS non-leaf invalid"});
      gc.space.clear_bits(gc.space.vs_pte(gc.va, 1), 64'(PteV));
      cases.push_back(gc);
      gc = new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags, access, PrivS, ExpectPage,
                          {space, " VS non-leaf reserved bit"});
      gc.space.set_bits(gc.space.vs_pte(gc.va, gc.space.top_level()), 64'd1 << $urandom_range(63, 54));
      cases.push_back(gc);
      for (int f = 0; f < 3; f++) begin
        bit [7:0] flags [3] = '{PteA, PteD, PteU};
        gc = new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags, access, PrivS, ExpectPage,
                            $sformatf("%s VS non-leaf with flag %h", space, flags[f]));
        gc.space.set_bits(gc.space.vs_pte(gc.va, 1 + f % 2), 64'(flags[f]));
        cases.push_back(gc);
      end
      cases.push_back(new_guest_case(sv39, 0, PteV, 0, GuestLeafFlags, access, PrivS, ExpectPage,
                                     {space, " VS level 0 non-leaf"}));
      gc = new_guest_case(sv39, 1, VsLeafFlags, 0, GuestLeafFlags, access, PrivS, ExpectPage,
                          {space, " VS misaligned 2 MiB leaf"});
      gc.space.set_bits(gc.space.vs_pte(gc.va, 1), 64'd1 << 10);
      cases.push_back(gc);
      gc = new_guest_case(sv39, 2, VsLeafFlags, 0, GuestLeafFlags, access, PrivS, ExpectPage,
                          {space, " VS misaligned 1 GiB leaf"});
      gc.space.set_bits(gc.space.vs_pte(gc.va, 2), 64'd1 << (10 + 9 + $urandom_range(8)));
      cases.push_back(gc);
      cases.push_back(new_guest_case(sv39, 0, VsLeafFlags & ~PteA, 0, GuestLeafFlags, access,
                                     PrivS, ExpectPage, {space, " VS leaf A clear"}));
      cases.push_back(new_guest_case(sv39, 0, VsLeafFlags & ~PteD, 0, GuestLeafFlags, access,
                                     PrivS, access == AccStore ? ExpectPage : ExpectOk,
                                     {space, " VS leaf D clear"}));
      // privilege: VU needs U, VS may not fetch from U and needs vsstatus.SUM
      cases.push_back(new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags, access, PrivU,
                                     ExpectPage, {space, " VU access to a supervisor page"}));
      cases.push_back(new_guest_case(sv39, 0, VsLeafFlags | PteU, 0, GuestLeafFlags, access, PrivU,
                                     ExpectOk, {space, " VU access to a user page"}));
      cases.push_back(new_guest_case(sv39, 0, VsLeafFlags | PteU, 0, GuestLeafFlags, access, PrivS,
                                     ExpectPage, {space, " VS access to a user page, SUM clear"}));
      gc = new_guest_case(sv39, 0, VsLeafFlags | PteU, 0, GuestLeafFlags, access, PrivS,
                          access == AccFetch ? ExpectPage : ExpectOk,
                          {space, " VS access to a user page, vsstatus.SUM"});
      gc.csr.vsstatus_sum = 1'b1;
      cases.push_back(gc);
      gc = new_guest_case(sv39, 0, VsLeafFlags | PteU, 0, GuestLeafFlags, access, PrivS, ExpectPage,
                          {space, " VS access to a user page, mstatus.SUM only"});
      gc.csr.mstatus_sum = 1'b1;
      cases.push_back(gc);
      // type checks: a load needs R, or X with either MXR
      cases.push_back(new_guest_case(sv39, 0, PteV | PteX | PteA | PteD, 0, GuestLeafFlags, access,
                                     PrivS, access == AccFetch ? ExpectOk : ExpectPage,
                                     {space, " VS leaf X only"}));
      for (int mxr = 1; mxr < 4; mxr++) begin
        gc = new_guest_case(sv39, 0, PteV | PteX | PteA | PteD, 0, GuestLeafFlags, access, PrivS,
                            access == AccStore ? ExpectPage : ExpectOk,
                            $sformatf("%s VS leaf X only, vsstatus.MXR %0d mstatus.MXR %0d", space,
                                      mxr[0], mxr[1]));
        gc.csr.vsstatus_mxr = mxr[0];
        gc.csr.mstatus_mxr  = mxr[1];
        cases.push_back(gc);
      end
      cases.push_back(new_guest_case(sv39, 0, PteV | PteR | PteA | PteD, 0, GuestLeafFlags, access,
                                     PrivS, access == AccLoad ? ExpectOk : ExpectPage,
                                     {space, " VS leaf R only"}));
      cases.push_back(new_guest_case(sv39, 0, PteV | PteR | PteW | PteA | PteD, 0, GuestLeafFlags,
                                     access, PrivS, access == AccFetch ? ExpectPage : ExpectOk,
                                     {space, " VS leaf RW"}));
    end
    run_guest_cases(cases);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // G-stage faults on the final GPA, permissions and the hypervisor accesses
  // ---------------------------------------------------------------------------
  task automatic test_nested_gstage();
    guest_case cases [$];
    guest_setup();
    for (int a = 0; a < 6; a++) begin
      access_e   access = access_of(a);
      bit        sv39   = a >= 3;
      string     space  = sv39 ? "Sv39" : "Sv48";
      guest_case gc;

      cases.push_back(new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags & ~PteV, access,
                                     PrivS, ExpectGuest, {space, " G leaf invalid"}));
      cases.push_back(new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags & ~PteU, access,
                                     PrivS, ExpectGuest, {space, " G leaf U clear"}));
      cases.push_back(new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags & ~PteA, access,
                                     PrivS, ExpectGuest, {space, " G leaf A clear"}));
      cases.push_back(new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags & ~PteD, access,
                                     PrivS, access == AccStore ? ExpectGuest : ExpectOk,
                                     {space, " G leaf D clear"}));
      cases.push_back(new_guest_case(sv39, 0, VsLeafFlags, 0,
                                     GuestLeafFlags & ~(PteR | PteX) | PteW, access, PrivS,
                                     ExpectGuest, {space, " G leaf W without R"}));
      cases.push_back(new_guest_case(sv39, 0, VsLeafFlags, 0, PteV, access, PrivS, ExpectGuest,
                                     {space, " G level 0 non-leaf"}));
      gc = new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags, access, PrivS, ExpectGuest,
                          {space, " G leaf reserved bit"});
      gc.space.set_bits(gc.space.g_leaf(gc.gpa), 64'd1 << $urandom_range(63, 54));
      cases.push_back(gc);
      for (int level = 1; level < 4; level++) begin
        gc = new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags, access, PrivS, ExpectGuest,
                            $sformatf("%s G non-leaf level %0d %s", space, level,
                                      level == 1 ? "invalid" : (level == 2 ? "with A" : "with U")));
        if (level == 1) gc.space.clear_bits(gc.space.g_pte(gc.gpa, 1), 64'(PteV));
        else gc.space.set_bits(gc.space.g_pte(gc.gpa, level), 64'(level == 2 ? PteA : PteU));
        cases.push_back(gc);
      end
      gc = new_guest_case(sv39, 0, VsLeafFlags, 1, GuestLeafFlags, access, PrivS, ExpectGuest,
                          {space, " G misaligned 2 MiB leaf"});
      gc.space.set_bits(gc.space.g_leaf(gc.gpa), 64'd1 << (10 + $urandom_range(8)));
      cases.push_back(gc);
      gc = new_guest_case(sv39, 0, VsLeafFlags, 2, GuestLeafFlags, access, PrivS, ExpectGuest,
                          {space, " G misaligned 1 GiB leaf"});
      gc.space.set_bits(gc.space.g_leaf(gc.gpa), 64'd1 << (10 + $urandom_range(17)));
      cases.push_back(gc);
      // the VS leaf points beyond the 50-bit guest physical space
      gc = new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags, access, PrivS, ExpectGuest,
                          {space, " final GPA beyond 50 bits"});
      gc.space.set_bits(gc.space.vs_pte(gc.va, 0), 64'd1 << (10 + $urandom_range(43, 38)));
      cases.push_back(gc);

      // G-stage permissions, with mstatus.MXR alone
      cases.push_back(new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags & ~PteX, access, PrivS,
                                     access == AccFetch ? ExpectGuest : ExpectOk,
                                     {space, " G leaf without X"}));
      cases.push_back(new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags & ~PteW, access, PrivS,
                                     access == AccStore ? ExpectGuest : ExpectOk,
                                     {space, " G leaf without W"}));
      cases.push_back(new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags & ~(PteR | PteW),
                                     access, PrivS, access == AccFetch ? ExpectOk : ExpectGuest,
                                     {space, " G leaf X only"}));
      gc = new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags & ~(PteR | PteW), access, PrivS,
                          access == AccStore ? ExpectGuest : ExpectOk,
                          {space, " G leaf X only, mstatus.MXR"});
      gc.csr.mstatus_mxr = 1'b1;
      cases.push_back(gc);
      gc = new_guest_case(sv39, 0, VsLeafFlags, 0, GuestLeafFlags & ~(PteR | PteW), access, PrivS,
                          access == AccFetch ? ExpectOk : ExpectGuest,
                          {space, " G leaf X only, vsstatus.MXR only"});
      gc.csr.vsstatus_mxr = 1'b1;
      cases.push_back(gc);
      // the VS-stage check comes first
      cases.push_back(new_guest_case(sv39, 0, VsLeafFlags & ~PteA, 0, GuestLeafFlags & ~PteV,
                                     access, PrivS, ExpectPage,
                                     {space, " VS A clear ahead of an invalid G leaf"}));
    end

    // HLVX needs X at both stages
    begin
      bit [7:0] vs_flags [3] = '{PteV | PteR | PteA | PteD, PteV | PteX | PteA | PteD, VsLeafFlags};
      bit [7:0] g_flags [3]  = '{GuestLeafFlags, GuestLeafFlags & ~PteX,
                                 GuestLeafFlags & ~(PteR | PteW)};
      expect_e  results [3]  = '{ExpectPage, ExpectGuest, ExpectOk};
      foreach (results[i])
        for (int priv = 0; priv < 2; priv++)
          cases.push_back(new_guest_case(i == 1, 0, vs_flags[i] | (priv == 0 ? PteU : 8'h00), 0,
                                         g_flags[i], AccHlvx, priv == 0 ? PrivU : PrivS, results[i],
                                         $sformatf("HLVX case %0d as V%s", i, priv == 0 ? "U" : "S")));
    end

    // HLV and HSV under VU and VS privilege
    for (int priv = 0; priv < 2; priv++) begin
      priv_e    p      = priv == 0 ? PrivU : PrivS;
      bit [7:0] user   = priv == 0 ? PteU : 8'h00;
      string    mode   = priv == 0 ? "VU" : "VS";
      guest_case gc;
      cases.push_back(new_guest_case(0, 0, VsLeafFlags | user, 0, GuestLeafFlags, AccHlv, p,
                                     ExpectOk, {"HLV as ", mode}));
      cases.push_back(new_guest_case(1, 0, VsLeafFlags | user, 0, GuestLeafFlags, AccHsv, p,
                                     ExpectOk, {"HSV as ", mode}));
      cases.push_back(new_guest_case(0, 0, VsLeafFlags | (user ^ PteU), 0, GuestLeafFlags, AccHlv,
                                     p, ExpectPage, {"HLV as ", mode, " with the wrong U"}));
      cases.push_back(new_guest_case(0, 0, (VsLeafFlags | user) & ~PteW, 0, GuestLeafFlags, AccHsv,
                                     p, ExpectPage, {"HSV as ", mode, " to a VS page without W"}));
      cases.push_back(new_guest_case(1, 0, (VsLeafFlags | user) & ~PteD, 0, GuestLeafFlags, AccHsv,
                                     p, ExpectPage, {"HSV as ", mode, " to a VS page with D clear"}));
      cases.push_back(new_guest_case(0, 0, VsLeafFlags | user, 0, GuestLeafFlags & ~PteW, AccHsv,
                                     p, ExpectGuest, {"HSV as ", mode, " to a G page without W"}));
      cases.push_back(new_guest_case(1, 0, VsLeafFlags | user, 0, GuestLeafFlags & ~PteR, AccHlv,
                                     p, ExpectGuest, {"HLV as ", mode, " to a G page without R"}));
      gc = new_guest_case(0, 0, PteV | PteX | PteA | PteD | user, 0, GuestLeafFlags, AccHlv, p,
                          ExpectOk, {"HLV as ", mode, " to an X-only VS page, vsstatus.MXR"});
      gc.csr.vsstatus_mxr = 1'b1;
      cases.push_back(gc);
    end

    // Page sizes of both stages, and each stage alone
    for (int vs_level = 0; vs_level < 4; vs_level++)
      for (int g_level = 0; g_level < 4; g_level++)
        for (int a = 0; a < 3; a++)
          if (vs_level < 3 || a == 1)
            cases.push_back(new_guest_case(vs_level == 3 ? 0 : (vs_level + g_level + a) % 2 == 1,
                                           vs_level, VsLeafFlags, g_level, GuestLeafFlags,
                                           access_of(a), PrivS, ExpectOk,
                                           $sformatf("VS level %0d G level %0d", vs_level, g_level)));
    for (int a = 0; a < 3; a++) begin
      cases.push_back(new_guest_case(a == 1, 1, VsLeafFlags, 0, GuestLeafFlags, access_of(a), PrivS,
                                     ExpectOk, "hgatp Bare", 1));
      cases.push_back(new_guest_case(a == 2, 0, VsLeafFlags & ~PteA, 0, GuestLeafFlags,
                                     access_of(a), PrivS, ExpectPage, "hgatp Bare, VS A clear", 1));
      cases.push_back(new_bare_vs_case(a, GuestLeafFlags, access_of(a), PrivU, ExpectOk,
                                       "vsatp Bare"));
      cases.push_back(new_bare_vs_case(0, GuestLeafFlags & ~PteU, access_of(a), PrivS, ExpectGuest,
                                       "vsatp Bare, G leaf U clear"));
      cases.push_back(new_bare_vs_case(1, GuestLeafFlags & ~(PteR | PteW | PteX) | PteX,
                                       access_of(a), PrivS,
                                       access_of(a) == AccFetch ? ExpectOk : ExpectGuest,
                                       "vsatp Bare, G leaf X only"));
    end
    run_guest_cases(cases);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Answers decided at the port, at T+2
  // ---------------------------------------------------------------------------
  task automatic test_nested_port();
    guest_case cases [$];
    guest_setup();
    for (int a = 0; a < 3; a++) begin
      access_e   access = access_of(a);
      guest_case gc;
      vaddr_t    wide;

      // non-canonical guest VAs
      gc = new_guest_case(1, 0, VsLeafFlags, 0, GuestLeafFlags, access, PrivS, ExpectPage,
                          "Sv39 non-canonical");
      gc.va ^= vaddr_t'(1) << (38 + $urandom_range(25, 1));
      cases.push_back(gc);
      gc = new_guest_case(1, 0, VsLeafFlags, 0, GuestLeafFlags, access, PrivS, ExpectPage,
                          "Sv39 with bit 38 alone");
      gc.va[38] = ~gc.va[39];
      cases.push_back(gc);
      gc = new_guest_case(0, 0, VsLeafFlags, 0, GuestLeafFlags, access, PrivS, ExpectPage,
                          "Sv48 non-canonical");
      gc.va ^= vaddr_t'(1) << (47 + $urandom_range(16, 1));
      cases.push_back(gc);

      // unsupported modes
      gc = new_guest_case(0, 0, VsLeafFlags, 0, GuestLeafFlags, access, PrivS, ExpectPage,
                          "vsatp Sv57");
      gc.csr.vsatp_mode = 4'd10;
      cases.push_back(gc);
      gc = new_guest_case(0, 0, VsLeafFlags, 0, GuestLeafFlags, access, PrivS, ExpectPage,
                          "vsatp reserved MODE");
      gc.csr.vsatp_mode = 4'd1 + 4'($urandom_range(6));
      cases.push_back(gc);
      gc = new_guest_case(1, 0, VsLeafFlags, 0, GuestLeafFlags, access, PrivS, ExpectPage,
                          "hgatp Sv39x4");
      gc.csr.hgatp_mode = 4'd8;
      cases.push_back(gc);
      gc = new_guest_case(0, 0, VsLeafFlags, 0, GuestLeafFlags, access, PrivS, ExpectPage,
                          "hgatp Sv57x4");
      gc.csr.hgatp_mode = 4'd10;
      cases.push_back(gc);

      // vsatp Bare over Sv48x4 with a VA beyond 50 bits
      wide = {$urandom, $urandom};
      wide[63:50] = 14'd1 << $urandom_range(13);
      gc = new_bare_vs_case(0, GuestLeafFlags, access, PrivS, ExpectGuest,
                            "vsatp Bare, VA beyond 50 bits");
      gc.va = wide;
      cases.push_back(gc);
      gc = new_bare_vs_case(0, GuestLeafFlags, access, PrivU, ExpectGuest,
                            "vsatp Bare, VA with bit 63");
      gc.va[63] = 1'b1;
      cases.push_back(gc);

      // vsatp and hgatp Bare: the VA is the address
      for (int high = 0; high < 2; high++) begin
        gc = new_bare_vs_case(0, GuestLeafFlags, access, high ? PrivU : PrivS,
                              high ? ExpectAccess : ExpectOk,
                              high ? "vsatp and hgatp Bare, VA beyond 56 bits" :
                                     "vsatp and hgatp Bare");
        gc.csr.hgatp_mode = SatpBare;
        gc.csr.hgatp_ppn  = '0;
        gc.va             = {high ? 8'(1 << $urandom_range(7)) : 8'h00, 56'({$urandom, $urandom})};
        cases.push_back(gc);
      end
    end
    foreach (cases[i]) cases[i].at_port = 1;
    run_guest_cases(cases);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // AXI errors on VS-stage and G-stage PTE reads
  // ---------------------------------------------------------------------------
  task automatic test_nested_axi();
    guest_case cases [$];
    guest_setup();
    for (int a = 0; a < 3; a++) begin
      access_e access = access_of(a);
      for (int level = 0; level < 4; level++) begin
        guest_case gc = new_guest_case(0, 0, VsLeafFlags, 0, GuestLeafFlags, access, PrivS,
                                       ExpectAccess, $sformatf("error on the VS PTE of level %0d",
                                                               level));
        env.mem.error_at[gc.space.vs_pte(gc.va, level)] = 1;
        cases.push_back(gc);
        gc = new_guest_case(1, 0, VsLeafFlags, 0, GuestLeafFlags, access, PrivS, ExpectAccess,
                            $sformatf("error on the G PTE of level %0d for a VS table", level));
        env.mem.error_at[gc.space.g_pte(gc.space.vs_table(gc.va, $urandom_range(2)), level)] = 1;
        cases.push_back(gc);
        gc = new_guest_case(a == 0, 0, VsLeafFlags, 0, GuestLeafFlags, access, PrivS, ExpectAccess,
                            $sformatf("error on the G PTE of level %0d for the final GPA", level));
        env.mem.error_at[gc.space.g_pte(gc.gpa, level)] = 1;
        cases.push_back(gc);
      end
    end
    run_guest_cases(cases);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // One guest page from a walk, an L1 hit and an L2 hit
  // ---------------------------------------------------------------------------
  int unsigned filler_pages;

  // Loads on single-stage pages of core 0 until every DTLB slot has been
  // replaced. An insert takes an invalid slot before the round-robin one, so
  // the first refill needs two rounds.
  task automatic refill_dtlb();
    tb_core  cm = env.cores[0];
    tb_instr loads [$];
    csr_t    saved = cm.csr;
    int      count = (filler_pages == 0 ? 2 : 1) * ReleaseCfg.DtlbEntries + 8;
    cm.csr = host_csr[0];
    for (int i = 0; i < count; i++) begin
      vaddr_t va = 64'h0000_4000_0000_0000 + 64'(filler_pages++) * 64'h1000;
      env.mem.map(env.roots[0], va, data_hpa(0), 0, PteLeafRw);
      loads.push_back(cm.alloc_mem(va, AccLoad));
      if (loads.size() == 8) begin
        foreach (loads[j]) wait_done(loads[j]);
        loads.delete();
      end
    end
    foreach (loads[j]) wait_done(loads[j]);
    drain(20000, 20);
    cm.csr = saved;
  endtask

  typedef enum int {
    RouteWalk,
    RouteHit,
    RouteL2,
    RouteHitOrL2
  } route_e;

  // One access on core 0 alone, answered by the given route. A retired
  // translation may stay in the shadow buffer, so the first access through
  // the other L1 may hit there or in the slice.
  task automatic guest_access(guest_case gc, vaddr_t offset, access_e access, route_e route,
                              expect_e expected, string what);
    tb_core      cm = env.cores[0];
    tb_instr     in;
    int unsigned reads;
    int          latency;
    bit          walked;
    // A 512 GiB guest page is never cached, so every access to it walks
    if (gc.huge) route = RouteWalk;
    drain(20000, 30);
    cm.csr = gc.csr;
    reads  = env.axi.reads;
    in     = cm.alloc_mem(gc.va + offset, access, gc.priv, what);
    in.req.virt = 1'b1;
    wait_done(in);
    latency = in.answer_cycle - in.accept_cycle;
    walked  = env.axi.reads != reads;
    void'(guest_check(in, what, expected, 0));
    case (route)
      RouteHit:
        if (latency != 2) fail($sformatf("%s: answered at T+%0d, expected a hit at T+2", what, latency));
      RouteL2:
        if (latency != 8 || walked)
          fail($sformatf("%s: answered at T+%0d after %0d AXI reads, expected an uncontended L2 hit at T+8",
                         what, latency, env.axi.reads - reads));
      RouteHitOrL2:
        if (!(latency inside {2, 8}) || walked)
          fail($sformatf("%s: answered at T+%0d after %0d AXI reads, expected a hit at T+2 or T+8",
                         what, latency, env.axi.reads - reads));
      default:
        if (!walked) fail($sformatf("%s: answered at T+%0d without a walk", what, latency));
    endcase
  endtask

  task automatic test_nested_hits();
    int levels [6][2] = '{'{0, 0}, '{1, 0}, '{0, 1}, '{1, 1}, '{2, 1}, '{3, 3}};
    guest_setup();
    foreach (levels[i]) begin
      int        vs_level = levels[i][0];
      int        g_level  = levels[i][1];
      guest_case gc = new_guest_case(vs_level < 3 && i % 2 == 1, vs_level, VsLeafFlags, g_level,
                                     GuestLeafFlags, AccLoad, PrivS, ExpectOk,
                                     $sformatf("VS level %0d G level %0d", vs_level, g_level));
      string     what = gc.what;
      // the offsets below stay inside the first 4 KiB page
      gc.va[11:0] = '0;
      guest_access(gc, 0, AccLoad, RouteWalk, ExpectOk, {what, " first load"});
      guest_access(gc, 64'h18, AccLoad, RouteHit, ExpectOk, {what, " load"});
      guest_access(gc, 64'h20, AccStore, RouteHit, ExpectOk, {what, " store"});
      guest_access(gc, 64'h28, AccFetch, RouteHitOrL2, ExpectOk, {what, " fetch after the load"});
      guest_access(gc, 64'h30, AccFetch, RouteHit, ExpectOk, {what, " fetch"});
      refill_dtlb();
      guest_access(gc, 64'h38, AccLoad, RouteL2, ExpectOk, {what, " load after the DTLB refill"});
      guest_access(gc, 64'h40, AccLoad, RouteHit, ExpectOk, {what, " load after the L2 hit"});
      guest_access(gc, 64'h48, AccFetch, RouteHit, ExpectOk, {what, " fetch after the DTLB refill"});
      // the next G-stage page of the same VS-stage page has no G-stage leaf,
      // so the cached entry must not cover it
      if (vs_level > g_level) begin
        vaddr_t mask = vaddr_t'(page_mask(vs_level));
        vaddr_t next = (gc.va & ~mask) | ((gc.va + (64'h1000 << (9 * g_level))) & mask);
        guest_access(gc, next - gc.va, AccLoad, RouteWalk, ExpectGuest,
                     {what, " load of the next G-stage page"});
      end
    end

    // A store finds a usable VS-stage entry whose G-stage denies W or has D
    // clear, so it walks and takes the guest-page fault with its own GPA
    for (int variant = 0; variant < 3; variant++) begin
      bit [7:0]  g_flags = variant == 0 ? GuestLeafFlags & ~PteW :
                           (variant == 1 ? GuestLeafFlags & ~PteD : GuestLeafFlags);
      bit [7:0]  vs_flags = variant == 2 ? VsLeafFlags & ~PteD : VsLeafFlags;
      expect_e   fault = variant == 2 ? ExpectPage : ExpectGuest;
      guest_case gc = new_guest_case(variant == 1, 0, vs_flags, 0, g_flags, AccLoad, PrivS, ExpectOk,
                                     variant == 0 ? "G leaf without W" :
                                     (variant == 1 ? "G leaf D clear" : "VS leaf D clear"));
      string     what = gc.what;
      gc.va[11:0] = '0;
      guest_access(gc, 64'h100, AccLoad, RouteWalk, ExpectOk, {what, " first load"});
      guest_access(gc, 64'h108, AccLoad, RouteHit, ExpectOk, {what, " load"});
      guest_access(gc, 64'h110 + 64'(variant) * 64'h208, AccStore, RouteWalk, fault,
                   {what, " store after the load hit"});
      guest_access(gc, 64'h118, AccLoad, RouteHit, ExpectOk, {what, " load after the store"});
      guest_access(gc, 64'h120, AccFetch, RouteHitOrL2, ExpectOk, {what, " fetch"});
      guest_access(gc, 64'h128, AccAmo, RouteWalk, fault, {what, " AMO after the fetch"});
      refill_dtlb();
      guest_access(gc, 64'h130, AccLoad, RouteL2, ExpectOk, {what, " load after the DTLB refill"});
      guest_access(gc, 64'h138, AccStore, RouteWalk, fault, {what, " store after the L2 hit"});
    end
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Squash non-interference with nested wrong-path bursts
  // ---------------------------------------------------------------------------
  // Core 0 runs an Sv48 guest and core 1 an Sv39 guest. Each has pages the
  // correct path uses, pages only a wrong path touches, and pages that fault
  // at either stage or on a table page.
  guest_space squash_spaces [2];
  vaddr_t     squash_pages [2][$];
  vaddr_t     squash_wrong [2][$];
  vaddr_t     squash_faults [2][$];
  tb_instr    squash_checked [$];
  expect_e    squash_expected [$];
  longint     squash_start;

  task automatic squash_at(longint offset);
    while (cycle < squash_start + offset) tick();
  endtask

  function automatic vaddr_t squash_map(int core, int index, int vs_level, int g_level,
                                        bit [7:0] vs_flags, bit [7:0] g_flags);
    guest_space space = squash_spaces[core];
    vaddr_t     va    = 64'h0000_0010_0000_0000 + 64'(index) * 64'h8000_0000;
    guest_pa_t  base  = space.fresh_gpa() & ~page_mask(vs_level);
    space.map_vs(va, base, vs_level, vs_flags);
    space.map_g(base & ~page_mask(g_level), data_hpa(g_level), g_level, g_flags);
    return va;
  endfunction

  function automatic void squash_build();
    for (int core = 0; core < 2; core++) begin
      guest_space space = new_guest_space(core == 1);
      int         index = 0;
      squash_spaces[core] = space;
      squash_pages[core].delete();
      squash_wrong[core].delete();
      squash_faults[core].delete();
      for (int i = 0; i < 12; i++)
        squash_pages[core].push_back(squash_map(core, index++, i % 3, (i / 3) % 2, VsLeafFlags,
                                                GuestLeafFlags));
      for (int i = 0; i < 8; i++)
        squash_wrong[core].push_back(squash_map(core, index++, i % 2, i % 3 == 0, VsLeafFlags,
                                                GuestLeafFlags));
      squash_faults[core].push_back(squash_map(core, index++, 0, 0, VsLeafFlags,
                                               GuestLeafFlags & ~PteW));
      squash_faults[core].push_back(squash_map(core, index++, 0, 0, VsLeafFlags | PteU,
                                               GuestLeafFlags));
      squash_faults[core].push_back(squash_map(core, index++, 0, 0, VsLeafFlags & ~PteA,
                                               GuestLeafFlags));
      begin
        vaddr_t    va = squash_map(core, index++, 0, 0, VsLeafFlags, GuestLeafFlags);
        guest_pa_t level_table = space.vs_table(va, 0);
        space.clear_bits(space.g_leaf(level_table), 64'(PteV));
        squash_faults[core].push_back(va);
      end
      env.cores[core].csr = space.csr(host_csr[core]);
    end
  endfunction

  function automatic tb_instr squash_access(int core, vaddr_t va, access_e access,
                                            expect_e expected = ExpectOk);
    tb_instr in = env.cores[core].alloc_mem(va, access, PrivS, "guest");
    in.req.virt = 1'b1;
    squash_checked.push_back(in);
    squash_expected.push_back(expected);
    return in;
  endfunction

  // The fault pages fail at the G-stage for stores, at the VS-stage, and
  // on a table page
  function automatic expect_e squash_fault_expect(int index, access_e access);
    case (index)
      0:       return access == AccStore ? ExpectGuest : ExpectOk;
      1, 2:    return ExpectPage;
      default: return ExpectGuestImplicit;
    endcase
  endfunction

  task automatic squash_program(string scenario, bit burst);
    case (scenario)
      // bursts that walk, hit the L1s, the shadow buffers and the slices,
      // and fault, behind a correct-path access held in its shadow entry
      "random": begin
        for (int step = 0; step < 14; step++) begin
          tb_instr held [2];
          tb_instr branch [2];
          squash_at(step * 600);
          for (int core = 0; core < 2; core++) begin
            int p = (step * 5) % 12;
            held[core] = squash_access(core, squash_pages[core][p] + 64'h40,
                                       step % 4 == 3 ? AccFetch : AccLoad);
            held[core].hold = 1;
            if (step >= 3)
              void'(squash_access(core, squash_pages[core][((step - 3) * 5) % 12] + 64'h48,
                                  step % 2 ? AccFetch : AccStore));
          end
          for (int core = 0; core < 2; core++) wait_done(held[core]);
          if (burst) begin
            for (int core = 0; core < 2; core++) begin
              vaddr_t  own  = held[core].req.va;
              int      seen = ((step + 11) * 5) % 12;
              access_e fault_access = step % 3 == 1 ? AccFetch : AccStore;
              branch[core] = env.cores[core].alloc_branch(1, 1000000);
              void'(squash_access(core, own + 64'h80, AccLoad));
              void'(squash_access(core, squash_wrong[core][step % 8] + 64'h10,
                                  step % 2 ? AccStore : AccLoad));
              void'(squash_access(core, squash_pages[core][seen] + 64'h18, AccLoad));
              void'(squash_access(core, squash_pages[core][seen] + 64'h20, AccFetch));
              void'(squash_access(core, squash_faults[core][step % 4] + 64'h28, fault_access,
                                  squash_fault_expect(step % 4, fault_access)));
              void'(squash_access(core, squash_wrong[core][(step + 3) % 8] + 64'h30, AccFetch));
            end
            // every third burst outlives its nested walks, so wrong-path
            // results and faults reach the shadow buffers and the ports
            tick(step % 3 == 2 ? 1500 : 2 + (step * 37) % 150);
            for (int core = 0; core < 2; core++) branch[core].resolve_at = cycle + core;
            while (env.cores[0].on_wrong_path() || env.cores[1].on_wrong_path()) tick();
          end
          squash_at(step * 600 + 400);
          for (int core = 0; core < 2; core++) held[core].hold = 0;
        end
      end
      // an older guest access hits a shadow entry that a younger wrong-path
      // one owns, and the younger one is squashed in the cycle after the
      // older one is accepted, or one later
      "shadow": begin
        for (int step = 0; step < 8; step++) begin
          vaddr_t  va = squash_pages[0][step] + 64'h58;
          access_e access = step % 3 == 2 ? AccFetch : AccLoad;
          tb_instr older;
          tb_instr branch;
          squash_at(step * 600);
          older = squash_access(0, va, access);
          older.defer = 1;
          branch = env.cores[0].alloc_branch(burst, 1000000);
          if (burst) begin
            tb_instr younger = squash_access(0, va + 64'h8, access);
            wait_done(younger);
          end
          squash_at(step * 600 + 300);
          older.defer = 0;
          wait_accepted(older, 50);
          if (burst) branch.resolve_at = cycle + step % 2;
          wait_done(older);
        end
      end
      default: $fatal(1, "unknown nested squash scenario %s", scenario);
    endcase
  endtask

  task automatic test_squash_nested(string scenario);
    env.setup_contexts();
    for (int c = 0; c < Cores; c++) host_csr[c] = env.cores[c].csr;
    squash_build();
    foreach (env.cores[c]) env.cores[c].start_rob = 8'd200;
`ifdef GDT_TB_STATE
    axi_latency(40, 40);
    for (int run = 0; run < 2; run++) begin
      reset_cluster();
      squash_start = cycle;
      squash_checked.delete();
      squash_expected.delete();
      squash_program(scenario, run == 0);
      drain(40000, 300);
      foreach (squash_checked[i])
        if (squash_checked[i].answered)
          void'(guest_check(squash_checked[i], $sformatf("run %0d", run), squash_expected[i], 0));
      print_design_counters();
      u_state.snapshot(run);
      tick();
    end
    void'(u_state.compare({"nested ", scenario}));
    require(u_state.guest_entries(1) > 0, "no guest entry was compared");
`else
    fail("squash comparison needs the state probe (dv/top/tb_state.f)");
`endif
  endtask

  // ---------------------------------------------------------------------------
  task automatic run_nested_fault_test(string name, output bit found);
    found = 1;
    case (name)
      "nested_fault_implicit_sv48": test_nested_implicit(0);
      "nested_fault_implicit_sv39": test_nested_implicit(1);
      "nested_fault_vs":            test_nested_vs();
      "nested_fault_gstage":        test_nested_gstage();
      "nested_fault_port":          test_nested_port();
      "nested_fault_axi":           test_nested_axi();
      "nested_fault_hits":          test_nested_hits();
      "squash_nested_random":       test_squash_nested("random");
      "squash_nested_shadow":       test_squash_nested("shadow");
      default:                      found = 0;
    endcase
  endtask
