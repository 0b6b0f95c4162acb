// Core model with its ROB and the checks on its port

class tb_instr;
  instr_kind_e kind;
  rob_idx_t    rob;
  longint      order;           // program order, across ROB index reuse
  core_req_t   req;
  csr_t        csr;
  bit          wrong_path;
  bit          mispredict;
  longint      resolve_at;
  bit          hold;            // retirement waits for the test
  bit          defer;           // not presented until the test clears it
  bit          accepted;
  longint      accept_cycle;
  int unsigned accept_version;
  bit          missed;
  bit          squashed;
  longint      squash_cycle;
  longint      head_cycle = -1;  // first cycle with the retire pointer on it
  bit          overlapped;       // another fence was in flight when it started
  bit          answered;
  longint      answer_cycle;
  longint      l2_start;        // T of an L2 answer
  bit          retired;
  longint      retire_cycle;
  core_rsp_t   rsp;
  path_e       path;
  string       label;
endclass

// ---------------------------------------------------------------------------
// Core model: ROB, issue, retire, squash, fences, and the checks on the
// answers of its port
// ---------------------------------------------------------------------------
class tb_core;
  virtual gdt_tb_core_if vif;
  tb_env       env;
  int          id;

  // state
  tb_instr     rob_q [$];
  tb_instr     by_rob [int];
  tb_instr     present;
  tb_instr     squashed [int];
  longint      squashed_at [int];
  rob_idx_t    retire_ptr;
  rob_idx_t    next_rob;
  longint      allocated;
  csr_t        csr;
  bit          squash_drive;
  rob_idx_t    squash_drive_idx;
  bit          squash_request;
  bit          squash_all_request;
  rob_idx_t    squash_request_idx;
  bit          prev_refused;
  int          head_wait;
  longint      last_squash = -1000;
  int          probe_fence_pct = 0;  // present younger requests behind a pending fence
  longint      last_answer;
  int          start_rob = -1;      // -1: random after every reset
  // accepted memory accesses that reached the retire pointer, kept across
  // resets because an A/D update they made stays in memory
  tb_instr     head_log [$];
  // every accepted memory access, while a test asks for it
  bit          keep_log;
  tb_instr     mem_log [$];

  // random traffic knobs
  bit          random_on;
  int          alloc_pct = 60;
  int          retire_pct = 70;
  int          max_in_flight = 24;
  int          nop_pct = 15;
  int          branch_pct = 4;
  int          mispredict_pct = 50;
  int          fence_pct = 0;
  int          interrupt_pct = 0;
  int          trap_pct = 30;
  int          withdraw_pct = 20;
  int          fetch_pct = 20;
  int          store_pct = 25;
  int          user_pct = 30;
  int          machine_pct = 3;
  int          odd_va_pct = 3;
  page_t       pages [$];
  int          guest_pct = 0;        // accesses with V = 1, to guest_pages
  int          hyper_pct = 0;        // guest accesses made as HLV, HLVX or HSV
  int          guest_fence_pct = 0;  // fences that are HFENCE.VVMA or HFENCE.GVMA
  page_t       guest_pages [$];
  int          page_window = 0;      // 0: all pages
  int          hot_pct = 80;         // share of accesses inside the window

  // statistics
  int unsigned accepted_count;
  int unsigned answered_count;
  int unsigned squashed_count;
  int unsigned retired_count;
  int unsigned fences_done;
  longint      fence_latency [$];

  function new(tb_env env, int id, virtual gdt_tb_core_if vif);
    this.env = env;
    this.id  = id;
    this.vif = vif;
    reset();
  endfunction

  function void reset();
    rob_q.delete();
    by_rob.delete();
    squashed.delete();
    squashed_at.delete();
    present        = null;
    retire_ptr     = start_rob < 0 ? rob_idx_t'($urandom) : rob_idx_t'(start_rob);
    next_rob       = retire_ptr;
    squash_drive   = 0;
    squash_request = 0;
    squash_all_request = 0;
    prev_refused   = 0;
    last_answer    = cycle;
  endfunction

  function void clear_head_log();
    head_log.delete();
  endfunction

  function int in_flight();
    return rob_q.size();
  endfunction

  function int outstanding();
    int n = 0;
    foreach (rob_q[i]) if (rob_q[i].kind inside {KindMem, KindFence} && !rob_q[i].answered) n++;
    return n;
  endfunction

  function bit idle();
    return rob_q.size() == 0 && !squash_request;
  endfunction

  function bit fence_pending();
    foreach (rob_q[i]) if (rob_q[i].kind == KindFence && !rob_q[i].answered) return 1;
    return 0;
  endfunction

  // The Svinval forms are queued and never hold the other requests
  function bit fence_started();
    foreach (rob_q[i])
      if (rob_q[i].kind == KindFence && rob_q[i].accepted && !rob_q[i].answered &&
          !(rob_q[i].req.access inside {AccSinvalVma, AccHinvalVvma, AccHinvalGvma})) return 1;
    return 0;
  endfunction

  function bit on_wrong_path();
    foreach (rob_q[i]) if (rob_q[i].kind == KindBranch && rob_q[i].mispredict) return 1;
    return 0;
  endfunction

  // Allocation
  function tb_instr alloc(instr_kind_e kind);
    tb_instr in = new();
    if (rob_q.size() >= RobSize - 1) $fatal(1, "core %0d: ROB overflow", id);
    in.kind       = kind;
    in.rob        = next_rob;
    in.order      = allocated++;
    in.wrong_path = on_wrong_path();
    in.req        = '0;
    in.req.rob    = next_rob;
    in.req.priv   = PrivS;
    in.req.access = AccLoad;
    in.req.spec   = in.wrong_path || (rob_q.size() > 0);
    next_rob++;
    rob_q.push_back(in);
    by_rob[in.rob] = in;
    return in;
  endfunction

  function tb_instr alloc_mem(vaddr_t va, access_e access, priv_e priv = PrivS,
                              string label = "", bit virt = 0);
    tb_instr in = alloc(KindMem);
    in.req.va     = va;
    in.req.access = access;
    in.req.priv   = priv;
    in.req.virt   = virt;
    in.label      = label;
    return in;
  endfunction

  // A guest access (V = 1) in VS-mode or VU-mode
  function tb_instr alloc_guest(vaddr_t va, access_e access, priv_e priv = PrivS,
                                string label = "");
    return alloc_mem(va, access, priv, label, 1);
  endfunction

  function tb_instr alloc_nop();
    return alloc(KindNop);
  endfunction

  function tb_instr alloc_branch(bit mispredict, int resolve_delay);
    tb_instr in = alloc(KindBranch);
    in.mispredict = mispredict;
    in.resolve_at = mispredict ? cycle + resolve_delay : 0;
    return in;
  endfunction

  function tb_instr alloc_fence(bit rs1_zero, vaddr_t va, bit rs2_zero, bit [15:0] asid,
                                access_e access = AccSfenceVma, bit virt = 0);
    tb_instr in = alloc(KindFence);
    in.req.access   = access;
    in.req.virt     = virt;
    in.req.va       = va;
    in.req.operand  = asid;
    in.req.rs1_zero = rs1_zero;
    in.req.rs2_zero = rs2_zero;
    return in;
  endfunction

  // Squash request for the next cycle; idx = retire pointer minus one
  // squashes everything
  function void squash(rob_idx_t idx);
    squash_request     = 1;
    squash_request_idx = idx;
  endfunction

  // Squash everything not yet retired, judged against the retire pointer
  // of the cycle the squash is presented in
  function void squash_all();
    squash_request     = 1;
    squash_all_request = 1;
  endfunction

  // ---------------------------------------------------------------------
  // Sampling at the clock edge
  // ---------------------------------------------------------------------
  function void sample(bit rst_active);
    if (rst_active) begin
      if (vif.req_ready) fail($sformatf("core %0d: request ready during reset", id));
      if (vif.hit_valid) fail($sformatf("core %0d: hit lane valid during reset", id));
      if (vif.refill_valid) fail($sformatf("core %0d: refill lane valid during reset", id));
      return;
    end

    // request transfer
    prev_refused = 0;
    if (vif.req_valid && present != null && present.rob == retire_ptr && !vif.req_ready) begin
      head_wait++;
      if (head_wait == HeadWaitLimit)
        fail($sformatf("core %0d: request ROB %0d at the retire pointer refused for %0d cycles",
                       id, present.rob, HeadWaitLimit));
    end else begin
      head_wait = 0;
    end
    if (vif.req_valid) begin
      if (present == null) fail($sformatf("core %0d: testbench presents no request", id));
      else if (vif.req_ready) begin
        if (present.kind == KindMem && fence_started() &&
            !(vif.refill_valid && vif.refill.fence_ack))
          fail($sformatf("core %0d: ROB %0d accepted while a fence of this core is pending",
                         id, present.rob));
        present.accepted       = 1;
        present.accept_cycle   = cycle;
        present.accept_version = env.mem.version;
        present.csr            = vif.csr;
        if (keep_log && present.kind == KindMem) mem_log.push_back(present);
        if (present.kind inside {KindMem, KindFence}) env.l2_bound.note_request(id, present);
        accepted_count++;
        if (env.trace)
          $display("%0d core %0d accept ROB %0d %s va %h priv %s", cycle, id, present.rob,
                   present.req.access.name(), present.req.va, present.req.priv.name());
        present = null;
      end else begin
        prev_refused = 1;
      end
    end

    // hit lane
    begin
      tb_instr t2 = null;
      foreach (rob_q[i]) begin
        if (rob_q[i].accepted && rob_q[i].accept_cycle == cycle - 2 &&
            rob_q[i].kind == KindMem)
          t2 = rob_q[i];
      end
      if (vif.hit_valid) begin
        core_rsp_t rsp = vif.hit;
        if (t2 == null || t2.rob != rsp.rob) begin
          fail($sformatf("core %0d: hit-lane answer for ROB %0d, but the request accepted two cycles ago is %s",
                         id, rsp.rob, t2 == null ? "none (or squashed)" : $sformatf("ROB %0d", t2.rob)));
          report_squashed(rsp.rob);
        end else if (rsp.fence_ack) begin
          fail($sformatf("core %0d: fence_ack on the hit lane, ROB %0d", id, rsp.rob));
        end else begin
          answer(t2, rsp, PathHit);
        end
      end else if (t2 != null) begin
        t2.missed = 1;
      end
    end

    // refill lane
    if (vif.refill_valid) begin
      core_rsp_t rsp = vif.refill;
      tb_instr   in  = by_rob.exists(rsp.rob) ? by_rob[rsp.rob] : null;
      if (in == null || !in.accepted || in.answered) begin
        fail($sformatf("core %0d: refill-lane answer (fence_ack %0d) for ROB %0d, which has no request waiting",
                       id, rsp.fence_ack, rsp.rob));
        report_squashed(rsp.rob);
      end else if (rsp.fence_ack != (in.kind == KindFence)) begin
        fail($sformatf("core %0d: ROB %0d answered with fence_ack %0d for a %s",
                       id, rsp.rob, rsp.fence_ack, in.kind.name()));
      end else if (in.kind == KindMem && !in.missed) begin
        fail($sformatf("core %0d: ROB %0d answered on the refill lane %0d cycles after acceptance",
                       id, rsp.rob, cycle - in.accept_cycle));
      end else begin
        answer(in, rsp, in.kind == KindFence ? PathFence : PathWalk);
      end
    end
  endfunction

  function void report_squashed(rob_idx_t rob);
    if (squashed.exists(rob))
      fail($sformatf("core %0d:   ROB %0d (%s %h) was squashed at cycle %0d",
                     id, rob, squashed[rob].req.access.name(), squashed[rob].req.va,
                     squashed_at[rob]));
  endfunction

  function void answer(tb_instr in, core_rsp_t rsp, path_e path);
    int latency = cycle - in.accept_cycle;
    if (env.trace)
      $display("%0d core %0d answer ROB %0d %s pa %h after %0d (head from %0d)", cycle, id,
               in.rob, rsp.fence_ack ? "fence_ack" : rsp.cause.name(), rsp.pa, latency,
               in.head_cycle);
    in.answered     = 1;
    in.answer_cycle = cycle;
    in.rsp          = rsp;
    answered_count++;
    last_answer = cycle;
    if (path == PathFence) begin
      longint start = in.head_cycle > in.accept_cycle ? in.head_cycle : in.accept_cycle;
      latency = cycle - start;
      env.fence_acked(this, in);
      env.check_fence_bound(this, in, latency);
      fence_latency.push_back(latency);
      fences_done++;
      env.hist.add(PathFence, latency);
      return;
    end
    in.path = env.check_answer(this, in, path);
    if (in.path == PathL2) latency = cycle - in.l2_start;
    env.hist.add(in.path, latency);
    if (in.req.virt) env.guest_hist.add(in.path, latency);
  endfunction

  // ---------------------------------------------------------------------
  // Driving the next cycle
  // ---------------------------------------------------------------------
  function void drive(bit rst_active);
    if (rst_active) begin
      vif.req_valid    = 0;
      vif.squash_valid = 0;
      vif.retire_ptr   = retire_ptr;
      vif.csr          = csr;
      return;
    end

    do_retire();
    if (rob_q.size() > 0 && rob_q[0].head_cycle < 0) begin
      rob_q[0].head_cycle = cycle + 1;
      if (rob_q[0].kind == KindFence) rob_q[0].overlapped = env.fence_in_flight(this);
    end
    // accepted in this cycle's sample at the latest, so the log sees it
    if (rob_q.size() > 0 && rob_q[0].kind == KindMem && rob_q[0].accepted &&
        (head_log.size() == 0 || head_log[$] != rob_q[0]))
      head_log.push_back(rob_q[0]);
    if (random_on) random_step();
    do_squash();
    choose_present();

    vif.retire_ptr   = retire_ptr;
    vif.squash_valid = squash_drive;
    vif.squash_idx   = squash_drive_idx;
    vif.csr          = csr;
    vif.req_valid    = present != null;
    vif.req          = present != null ? present.req : core_req_t'('0);
  endfunction

  function bit complete(tb_instr in);
    case (in.kind)
      KindNop:    return 1;
      KindBranch: return !in.mispredict;
      default:    return in.answered;
    endcase
  endfunction

  function void do_retire();
    int n = 0;
    if (random_on && $urandom_range(99) >= retire_pct) return;
    while (rob_q.size() > 0 && n < 4) begin
      tb_instr head = rob_q[0];
      if (head.hold || !complete(head)) break;
      // a faulting access traps: flush from it instead of retiring
      if (random_on && head.kind == KindMem && head.rsp.cause != CauseNone &&
          $urandom_range(99) < trap_pct && !squash_request) begin
        squash_request     = 1;
        squash_request_idx = head.rob - 1;
        break;
      end
      void'(rob_q.pop_front());
      by_rob.delete(head.rob);
      head.retired      = 1;
      head.retire_cycle = cycle + 1;
      retire_ptr++;
      retired_count++;
      n++;
    end
  endfunction

  function void do_squash();
    squash_drive = 0;
    // mispredicted branches resolve
    foreach (rob_q[i]) begin
      if (rob_q[i].kind == KindBranch && rob_q[i].mispredict && rob_q[i].resolve_at <= cycle &&
          !squash_request) begin
        squash_request     = 1;
        squash_request_idx = rob_q[i].rob;
        rob_q[i].mispredict = 0;
        break;
      end
    end
    if (!squash_request) return;
    if (squash_all_request) squash_request_idx = retire_ptr - 1;
    squash_all_request = 0;
    squash_request   = 0;
    squash_drive     = 1;
    squash_drive_idx = squash_request_idx;
    last_squash = cycle + 1;
    if (env.trace)
      $display("%0d core %0d squash after ROB %0d, retire pointer %0d", cycle + 1, id,
               squash_request_idx, retire_ptr);
    apply_squash(squash_request_idx);
  endfunction

  // Drop everything younger than idx, judged against the new retire pointer
  function void apply_squash(rob_idx_t idx);
    rob_idx_t age_s = rob_idx_t'(idx - retire_ptr);
    bit       all   = age_s == '1;
    if (!all && age_s >= rob_idx_t'(next_rob - retire_ptr))
      $fatal(1, "core %0d: squash index %0d outside the ROB window", id, idx);
    while (rob_q.size() > 0) begin
      tb_instr  last = rob_q[$];
      rob_idx_t age  = rob_idx_t'(last.rob - retire_ptr);
      if (!all && age <= age_s) break;
      void'(rob_q.pop_back());
      by_rob.delete(last.rob);
      last.squashed         = 1;
      last.squash_cycle     = cycle + 1;
      squashed[last.rob]    = last;
      squashed_at[last.rob] = cycle + 1;
      squashed_count++;
      if (present == last) present = null;
    end
    next_rob = idx + 1;
  endfunction

  function void choose_present();
    tb_instr ready_list [$];
    // program order up to the first unanswered fence, which goes only
    // when every older request is in
    foreach (rob_q[i]) begin
      tb_instr in = rob_q[i];
      if (in.kind == KindFence) begin
        if (in.answered) continue;
        if (!in.accepted && ready_list.size() == 0 && !in.defer) ready_list.push_back(in);
        // now and then a younger request checks that the port refuses it
        if (in.accepted && probe_fence_pct > 0 && $urandom_range(99) < probe_fence_pct)
          for (int j = i + 1; j < rob_q.size(); j++)
            if (rob_q[j].kind == KindMem && !rob_q[j].accepted) begin
              ready_list.push_back(rob_q[j]);
              break;
            end
        break;
      end
      if (in.kind == KindMem && !in.accepted && !in.defer) ready_list.push_back(in);
    end
    if (ready_list.size() == 0) begin
      present = null;
      return;
    end
    // the request at the retire pointer goes ahead of refused younger ones
    if (ready_list[0].rob == retire_ptr) begin
      present = ready_list[0];
      return;
    end
    foreach (ready_list[i]) begin
      if (ready_list[i] == present) begin
        if (!(prev_refused && $urandom_range(99) < withdraw_pct)) return;
      end
    end
    if (!random_on) present = ready_list[0];
    else present = ready_list[$urandom_range(ready_list.size() > 3 ? 3 : ready_list.size() - 1)];
  endfunction

  // ---------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------
  function vaddr_t random_va(bit guest = 0);
    int     pick;
    page_t  page;
    vaddr_t offset;
    if (guest) begin
      if ($urandom_range(99) < odd_va_pct) begin
        case ($urandom_range(2))
          0: return {16'h8000, 48'($urandom)};
          1: return {14'h0001, 50'($urandom)};
          default: return 64'h0000_3c00_0000_0000 | 64'($urandom);
        endcase
      end
      page   = guest_pages[$urandom_range(guest_pages.size() - 1)];
      offset = {$urandom, $urandom} & ((64'd1 << (12 + 9 * page.level)) - 1);
      return page.va | (offset & ~64'h7);
    end
    if ($urandom_range(99) < odd_va_pct) begin
      case ($urandom_range(2))
        0: return {16'h8000, 48'($urandom)} ;               // non-canonical
        1: return 64'h0000_7f00_0000_0000 | 64'($urandom);  // unmapped
        default: return {16'hffff, 1'b1, 47'($urandom)};  // high half, unmapped
      endcase
    end
    // mostly a hot window of pages, sometimes any page
    if (page_window > 0 && page_window < pages.size() &&
        (hot_pct >= 100 || $urandom_range(99) < hot_pct))
      pick = $urandom_range(page_window - 1);
    else
      pick = $urandom_range(pages.size() - 1);
    page   = pages[pick];
    offset = {$urandom, $urandom} & ((64'd1 << (12 + 9 * page.level)) - 1);
    return page.va | (offset & ~64'h7);
  endfunction

  function void random_step();
    if (fence_pending() && (probe_fence_pct == 0 || rob_q.size() > 4)) return;
    if (rob_q.size() >= max_in_flight || $urandom_range(99) >= alloc_pct) begin
      if (interrupt_pct > 0 && $urandom_range(999) < interrupt_pct && !squash_request &&
          rob_q.size() > 0 && !fence_pending()) begin
        squash_request     = 1;
        squash_request_idx = retire_ptr - 1;
      end
      return;
    end
    if ($urandom_range(999) < fence_pct) begin
      if ($urandom_range(99) < guest_fence_pct)
        env.random_guest_fence(this);
      else
        void'(alloc_fence($urandom_range(1), env.random_page_va(id), $urandom_range(1),
                          env.asid_of(id)));
      return;
    end
    if ($urandom_range(99) < nop_pct) begin
      void'(alloc_nop());
      return;
    end
    if ($urandom_range(99) < branch_pct) begin
      bit mis = !on_wrong_path() && $urandom_range(99) < mispredict_pct;
      void'(alloc_branch(mis, $urandom_range(40, 1)));
      return;
    end
    begin
      access_e acc;
      priv_e   priv;
      int      roll = $urandom_range(99);
      if (roll < fetch_pct) acc = AccFetch;
      else if (roll < fetch_pct + store_pct) acc = ($urandom_range(9) == 0) ? AccAmo : AccStore;
      else acc = AccLoad;
      roll = $urandom_range(99);
      priv = roll < machine_pct ? PrivM : (roll < machine_pct + user_pct ? PrivU : PrivS);
      if (guest_pages.size() > 0 && $urandom_range(99) < guest_pct) begin
        if (priv == PrivM) priv = PrivS;
        if ($urandom_range(99) < hyper_pct)
          case ($urandom_range(2))
            0: acc = AccHlv;
            1: acc = AccHlvx;
            default: acc = AccHsv;
          endcase
        void'(alloc_guest(random_va(1), acc, priv));
      end else if (priv == PrivM)
        void'(alloc_mem(64'h0000_0000_4000_0000 | 64'($urandom & 32'hffff_fff8), acc, priv));
      else
        void'(alloc_mem(random_va(), acc, priv));
    end
  endfunction
endclass
