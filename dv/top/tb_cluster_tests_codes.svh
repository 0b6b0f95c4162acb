// Answer codes of every fault cause on both lanes, against the interface specification's table

  // Rows fetch, load, store; columns access, page, guest-page fault
  localparam int SpecFaultCodes [3][3] = '{'{1, 12, 20}, '{5, 13, 21}, '{7, 15, 23}};
  localparam int SpecTranslationCode = 0;

  typedef enum int {
    OutcomeTranslation,
    OutcomeAccess,
    OutcomePage,
    OutcomeGuest
  } code_outcome_e;

  class code_case;
    access_e       access;
    code_outcome_e outcome;
    bit            hit_lane;
    int            core;
    vaddr_t        va;
    priv_e         priv;
    bit            virt;
    csr_t          csr;
    paddr_t        error_addr;
    string         how;
    tb_instr       in;
  endclass

  // The cause field as the cluster drives it, by core and ROB index. The
  // models see the answer only after the port's number became a label.
  logic [4:0] code_port [Cores][int];

  // Started by the test rather than declared as an always block, which would
  // move the random seeds of every other row
  task automatic code_watch_ports();
    forever begin
      @(posedge clk);
      for (int c = 0; c < Cores; c++) begin
        if (core_hit_valid[c] === 1'b1 && !core_hit[c].fence_ack)
          code_port[c][int'(core_hit[c].rob)] = core_hit[c].cause;
        if (core_refill_valid[c] === 1'b1 && !core_refill[c].fence_ack)
          code_port[c][int'(core_refill[c].rob)] = core_refill[c].cause;
      end
    end
  endtask

  csr_t          code_host_csr;
  tb_guest_space code_guest;
  int unsigned   code_pages;
  int unsigned   code_seen [int][2];

  function automatic int code_row(access_e access);
    case (access)
      AccFetch:                 return 0;
      AccLoad, AccHlv, AccHlvx: return 1;
      default:                  return 2;
    endcase
  endfunction

  function automatic int spec_code(access_e access, code_outcome_e outcome);
    if (outcome == OutcomeTranslation) return SpecTranslationCode;
    return SpecFaultCodes[code_row(access)][int'(outcome) - 1];
  endfunction

  function automatic string spec_code_name(int row, code_outcome_e outcome);
    string rows [3]    = '{"fetch", "load", "store"};
    string columns [4] = '{"translation", "access fault", "page fault", "guest-page fault"};
    if (outcome == OutcomeTranslation) return columns[0];
    return {rows[row], " ", columns[int'(outcome)]};
  endfunction

  function automatic vaddr_t code_random_va(int bits);
    return {$urandom, $urandom} & ((64'd1 << bits) - 1) & ~64'h7;
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  // Answers decided at the port, on the hit lane at T+2
  function automatic void code_port_case(code_case entry);
    case (entry.outcome)
      OutcomeTranslation, OutcomeAccess: begin
        entry.va = code_random_va(56);
        if (entry.outcome == OutcomeAccess) entry.va[56 + $urandom_range(7)] = 1'b1;
        if (entry.virt) begin
          entry.csr.vsatp_mode = SatpBare;
          entry.csr.hgatp_mode = SatpBare;
          entry.csr.hgatp_ppn  = '0;
          entry.how = "V = 1, vsatp and hgatp Bare";
        end else begin
          entry.priv = PrivM;
          entry.how  = "M-mode";
        end
        if (entry.outcome == OutcomeAccess) entry.how = {entry.how, ", VA beyond 56 bits"};
      end
      OutcomePage: begin
        entry.va = code_random_va(47);
        entry.va[48 + $urandom_range(15)] = 1'b1;
        entry.how = entry.virt ? "vsatp Sv48, non-canonical VA" : "satp Sv48, non-canonical VA";
      end
      default: begin
        entry.va = code_random_va(50);
        entry.va[50 + $urandom_range(13)] = 1'b1;
        entry.csr.vsatp_mode = SatpBare;
        entry.how = "vsatp Bare over Sv48x4, VA beyond 50 bits";
      end
    endcase
  endfunction

  // Answers of a walk, on the refill lane. Every case has a page of its own,
  // so nothing of an earlier case is cached for it. The leaf slot of a VA
  // with bit 12 clear is at an even word, so its error is SLVERR.
  function automatic void code_walk_case(code_case entry);
    bit [7:0] leaf_ok = PteV | PteR | PteW | PteX | PteA | PteD;
    bit [7:0] leaf    = entry.outcome == OutcomePage ? leaf_ok & ~PteV : leaf_ok;
    if (entry.virt) begin
      paddr_t gpa;
      code_guest.fault_region(entry.va, gpa, leaf, leaf_ok | PteU, entry.outcome != OutcomeGuest);
      entry.va |= vaddr_t'({$urandom_range(511), 3'b000});
      if (entry.outcome == OutcomeAccess)
        entry.error_addr = env.mem.vs_pte_addr(code_guest.vs_root_gpa, code_guest.g_root, entry.va, 0);
      case (entry.outcome)
        OutcomeTranslation: entry.how = "nested walk";
        OutcomeAccess:      entry.how = "nested walk, SLVERR on the VS-stage leaf";
        OutcomePage:        entry.how = "nested walk, VS-stage leaf V clear";
        default:            entry.how = "nested walk, no G-stage leaf";
      endcase
    end else begin
      entry.va = 64'h0000_3400_0000_0000 + 64'(code_pages++) * 64'h0020_0000 +
              64'({$urandom_range(511), 3'b000});
      env.mem.map(env.roots[0], entry.va, paddr_t'({$urandom_range(32'h00ff_ffff, 32'h0010_0000), 12'h000}),
                  0, leaf);
      if (entry.outcome == OutcomeAccess) entry.error_addr = env.mem.pte_addr(env.roots[0], entry.va, 0);
      case (entry.outcome)
        OutcomeTranslation: entry.how = "Sv48 walk";
        OutcomeAccess:      entry.how = "Sv48 walk, SLVERR on the leaf";
        default:            entry.how = "Sv48 walk, leaf V clear";
      endcase
    end
    if (entry.error_addr != '0) begin
      if (entry.error_addr[3]) $fatal(1, "answer codes: leaf slot %h would answer DECERR", entry.error_addr);
      env.mem.error_at[entry.error_addr] = 1;
    end
  endfunction

  // HLV, HLVX and HSV always translate with V = 1, and a guest-page fault
  // needs it for the others too
  function automatic code_case code_new_case(access_e access, code_outcome_e outcome, bit hit_lane);
    code_case entry = new();
    entry.access   = access;
    entry.outcome  = outcome;
    entry.hit_lane = hit_lane;
    entry.priv     = PrivS;
    entry.virt     = access inside {AccHlv, AccHlvx, AccHsv} || outcome == OutcomeGuest;
    entry.csr      = entry.virt ? code_guest.with_csr(code_host_csr) : code_host_csr;
    if (hit_lane) code_port_case(entry);
    else code_walk_case(entry);
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  function automatic void code_check(code_case entry);
    tb_instr    in      = entry.in;
    logic [4:0] raw     = code_port[entry.core].exists(int'(in.rob)) ? code_port[entry.core][int'(in.rob)] : 'x;
    int         want    = spec_code(entry.access, entry.outcome);
    int         latency = int'(in.answer_cycle - in.accept_cycle);
    bit         on_hit  = in.path == PathHit;
    string      what    = $sformatf("%s (%s, %s, %s lane)",
                                    spec_code_name(code_row(entry.access), entry.outcome),
                                    entry.access.name(), entry.how, entry.hit_lane ? "hit" : "refill");
    if ($isunknown(raw)) begin
      fail($sformatf("%s: ROB %0d va %h has no answer at the port, or one with an unknown cause %b",
                     what, in.rob, entry.va, raw));
      return;
    end
    code_seen[int'(raw)][on_hit]++;
    if (int'(raw) != want)
      fail($sformatf("%s: ROB %0d va %h answered cause %0d, the specification gives %0d", what,
                     in.rob, entry.va, int'(raw), want));
    if (entry.hit_lane && (!on_hit || latency != 2))
      fail($sformatf("%s: answered on the %s lane at T+%0d, expected the hit lane at T+2", what,
                     on_hit ? "hit" : "refill", latency));
    if (!entry.hit_lane && on_hit)
      fail($sformatf("%s: answered on the hit lane at T+%0d, expected a walk answer", what, latency));
    if (entry.error_addr != '0 &&
        !(env.axi.last_r.exists(entry.error_addr) && env.axi.last_r[entry.error_addr] >= in.accept_cycle))
      fail($sformatf("%s: the PTE at %h was not read after the acceptance", what, entry.error_addr));
  endfunction

  // Counts per code and lane, in the order of the table
  function automatic void code_report();
    int  codes [$];
    bit  listed [int];
    codes.push_back(SpecTranslationCode);
    foreach (SpecFaultCodes[row, column]) codes.push_back(SpecFaultCodes[row][column]);
    $display("answers by code:");
    foreach (codes[i]) begin
      int     code = codes[i];
      int     row  = i == 0 ? 0 : (i - 1) / 3;
      string  name = spec_code_name(row, i == 0 ? OutcomeTranslation : code_outcome_e'((i - 1) % 3 + 1));
      int     hit  = code_seen.exists(code) ? code_seen[code][1] : 0;
      int     walk = code_seen.exists(code) ? code_seen[code][0] : 0;
      listed[code] = 1;
      $display("  %2d %s: hit lane %0d, refill lane %0d", code, name, hit, walk);
      if (hit + walk == 0) fail($sformatf("answer_codes: no answer with code %0d (%s)", code, name));
    end
    foreach (code_seen[code])
      if (!listed.exists(code))
        $display("  %2d not in the table: hit lane %0d, refill lane %0d", code, code_seen[code][1],
                 code_seen[code][0]);
  endfunction

  // ---------------------------------------------------------------------------
  // Every access kind with each outcome, at the port and after a walk
  // ---------------------------------------------------------------------------
  task automatic test_answer_codes();
    access_e  kinds [7] = '{AccFetch, AccLoad, AccHlv, AccHlvx, AccStore, AccAmo, AccHsv};
    code_case cases [$];
    env.setup_contexts();
    code_host_csr             = env.cores[0].csr;
    code_host_csr.mstatus_sum = 1'b0;
    code_host_csr.mstatus_mxr = 1'b0;
    code_guest = new(env.mem, "answer codes", SatpSv48, 1, 16'h0c0d, vmid_t'(12),
                     64'h0000_0500_0000_0000, 56'h0000_0200_0000_0000);
    foreach (kinds[k])
      for (int outcome = 0; outcome < 4; outcome++)
        for (int lane = 0; lane < 2; lane++)
          cases.push_back(code_new_case(kinds[k], code_outcome_e'(outcome), lane == 0));
    reset_cluster();
    tick(4);
    axi_latency(10, 30);
    fork
      code_watch_ports();
    join_none

    // one case per core at a time
    for (int first = 0; first < cases.size(); first += Cores) begin
      int last = first + Cores < cases.size() ? first + Cores : cases.size();
      for (int i = first; i < last; i++) begin
        tb_core cm = env.cores[i - first];
        cases[i].core = i - first;
        cm.csr      = cases[i].csr;
        cases[i].in = cm.alloc_mem(cases[i].va, cases[i].access, cases[i].priv,
                                   cases[i].how, cases[i].virt);
      end
      for (int i = first; i < last; i++) wait_done(cases[i].in);
      tick(1);
      for (int i = first; i < last; i++) code_check(cases[i]);
      foreach (code_port[c]) code_port[c].delete();
      drain(20000, 4);
    end
    $display("%0d answer-code cases", cases.size());
    code_report();
  endtask
