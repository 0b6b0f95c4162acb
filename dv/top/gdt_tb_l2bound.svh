// Latency bound of every L2 answer, from the ports and the slice probe

// Which rule an L2 answer is held to. L2RuleTouching is the one of the
// interface specification (Fences, L2 answers under fences). L2RuleAnyScope
// is the sweep bound with the n of the slice probe, from the RTL before
// slice answers were dropped only for touching scopes, and stays selectable
// for comparison.
typedef enum int {
  L2RuleAnyScope,
  L2RuleTouching
} l2_rule_e;

typedef longint l2_cycles_t [$];

// A lookup presented by a miss entry, or a walk request taken (entry -1)
typedef struct {
  vpn_t   vpn;
  int     entry;
  longint cycle;
} l2_event_t;

// A fence as the bound needs it: its scope and the cycles it is in flight
typedef struct {
  fence_record_t scope;
  longint        from;
  longint        to;      // -1 while open
  int            source;  // sending cluster of a remote request, else -1
  int            tag;
} l2_fence_t;

class tb_l2_bound;
  tb_env       env;
  l2_rule_e    rule = L2RuleTouching;
  // Every L2 answer is held to the bound of the rule, also one whose page
  // missed in the slice while it waited, and a lookup of its page must have
  // been seen
  bit          strict;
  bit          keep_fences;  // fences stay listed for the test

  // Accepted memory requests and fences of each core in acceptance order,
  // the L2 answers not yet checked (by acceptance cycle), the cycles of
  // every L2 answer, the slice answers the probe saw and the remote
  // requests taken by the fabric port. The probe adds the lookups each core
  // presented and the walk requests the scheduler took.
  tb_instr       requests [NumCores][$];
  tb_instr       fences [NumCores][$];
  bit            pending [NumCores][longint];
  bit            answer_at [NumCores][longint];
  slice_answer_t seen [NumCores][$];
  l2_event_t     presented [NumCores][$];
  l2_event_t     walks [NumCores][$];
  l2_fence_t     remote [$];
  longint        resets [$];
  longint        sweep_ends [NumSlices][$];

  // results
  int unsigned checked;
  int unsigned over_seven;
  int unsigned at_sweep_start;
  int unsigned in_sweep;
  int unsigned touched;       // answers with c above zero
  int unsigned after_miss;    // answers whose page missed in the slice while they waited
  int unsigned after_walk;    // answers held from a presentation after a walk
  int unsigned out_of_order;  // answers with a younger request accepted earlier and open at T
  int unsigned by_n [int];
  longint      worst_margin = -1000000;
  string       worst_text;
  int unsigned other_over;    // answers past the bound of the rule not enforced
  longint      other_worst = -1000000;
  string       other_text;

  function new(tb_env env);
    string name;
    this.env = env;
    if ($value$plusargs("L2_RULE=%s", name)) rule = name == "any" ? L2RuleAnyScope : L2RuleTouching;
  endfunction

  // The bound itself, the one place the bench computes it. n is at most 7.
  static function longint limit(l2_rule_e rule, longint accept, int n, int c);
    longint window = 20 * (1 + 4 * (n + 1));
    if (rule == L2RuleAnyScope) return accept + 8 + window;
    return accept + 8 + (c + 1) * window + 6 * c;
  endfunction

  static function string rule_name(l2_rule_e rule);
    return rule == L2RuleAnyScope ? "any scope drops" : "touching scopes only";
  endfunction

  // -------------------------------------------------------------------------
  // Observations
  // -------------------------------------------------------------------------
  function void note_request(int core, tb_instr in);
    if (in.kind == KindFence) fences[core].push_back(in);
    else requests[core].push_back(in);
  endfunction

  function void note_answer(int core, tb_instr in);
    pending[core][in.accept_cycle] = 1;
    answer_at[core][in.answer_cycle] = 1;
  endfunction

  function void note_slice_answer(int core, slice_answer_t answer);
    seen[core].push_back(answer);
  endfunction

  function void note_lookup(int core, int entry, vpn_t vpn);
    l2_event_t e = '{vpn: vpn, entry: entry, cycle: cycle};
    presented[core].push_back(e);
  endfunction

  function void note_walk_request(int core, vpn_t vpn);
    l2_event_t e = '{vpn: vpn, entry: -1, cycle: cycle};
    walks[core].push_back(e);
  endfunction

  // A reset drops every request in flight, remote ones included
  function void note_reset();
    resets.push_back(cycle);
    foreach (remote[i]) if (remote[i].to < 0) remote[i].to = cycle;
  endfunction

  function void note_sweep_end(int slice);
    sweep_ends[slice].push_back(cycle);
  endfunction

  // The fabric port took a request's address flit, or sent its
  // acknowledgment
  function void note_remote_taken(int source, int tag, scope_t scope);
    l2_fence_t f;
    f.scope  = fabric_record(scope, 0);
    f.from   = cycle;
    f.to     = -1;
    f.source = source;
    f.tag    = tag;
    remote.push_back(f);
  endfunction

  function void note_remote_acked(int source, int tag);
    foreach (remote[i])
      if (remote[i].to < 0 && remote[i].source == source && remote[i].tag == tag) begin
        remote[i].to = cycle;
        return;
      end
  endfunction

  // First reset after a cycle, or -1
  function longint reset_after(longint from);
    foreach (resets[i]) if (resets[i] > from) return resets[i];
    return -1;
  endfunction

  // -------------------------------------------------------------------------
  // Fences in flight and the requests they touch
  // -------------------------------------------------------------------------
  static function fence_record_t local_scope(tb_instr in);
    fence_record_t f;
    f.access   = in.req.access;
    f.virt     = in.req.virt;
    f.rs1_zero = in.req.rs1_zero;
    f.rs2_zero = in.req.rs2_zero;
    f.va       = in.req.va;
    f.asid     = in.req.operand;
    f.vmid     = in.csr.hgatp_vmid;
    // SFENCE.VMA and SINVAL.VMA with V = 1 act as the HFENCE.VVMA forms
    if (in.req.virt && in.req.access == AccSfenceVma) f.access = AccHfenceVvma;
    if (in.req.virt && in.req.access == AccSinvalVma) f.access = AccHinvalVvma;
    return f;
  endfunction

  // A squashed fence that had started still completes inside the cluster
  // without an answer, so it counts until the wide-fence bound and one
  // group after its squash
  function longint local_end(int core, int index);
    tb_instr in = fences[core][index];
    longint  lost = reset_after(in.accept_cycle);
    longint  stop = -1;
    if (in.req.access inside {AccSinvalVma, AccHinvalVvma, AccHinvalGvma}) begin
      for (int j = index + 1; j < fences[core].size(); j++)
        if (fences[core][j].req.access inside {AccSfenceWInval, AccSfenceInvalIr} &&
            fences[core][j].answered) begin
          stop = fences[core][j].answer_cycle;
          break;
        end
    end else if (in.answered) begin
      stop = in.answer_cycle;
    end else if (in.squashed) begin
      stop = in.squash_cycle + env.fence_bound_wide + env.fence_bound_group;
    end
    if (lost >= 0 && (stop < 0 || lost < stop)) stop = lost;
    return stop;
  endfunction

  // The scope removes a non-global entry of the request's V, ASID and VMID
  // in the 512 GiB region of its VA. Remote scopes carry VA bits 49:12 only,
  // which decide the region for every canonical VA.
  static function bit touches(fence_record_t f, tb_instr q);
    bit        guest  = q.req.virt;
    bit [15:0] asid   = guest ? 16'(q.csr.vsatp_asid) : 16'(q.csr.satp_asid);
    bit        region = f.va[49:39] == q.req.va[49:39];
    case (f.access)
      AccSfenceVma, AccSinvalVma: begin
        if (f.rs1_zero && f.rs2_zero) return 1;
        if (guest) return 0;
      end
      AccHfenceVvma, AccHinvalVvma: begin
        if (!guest || q.csr.hgatp_vmid != f.vmid) return 0;
      end
      AccHfenceGvma, AccHinvalGvma:
        return guest && (f.rs2_zero || vmid_t'(f.asid) == q.csr.hgatp_vmid);
      default: return 0;
    endcase
    if (!f.rs2_zero && f.asid != asid) return 0;
    return f.rs1_zero || region;
  endfunction

  // c of an answer: fences in flight at some cycle from T to the answer
  // that touch it or one of the older requests counted in n
  function int count_touching(int core, int r, longint from, ref tb_instr touch_set [$]);
    tb_instr rq = requests[core][r];
    int      c  = 0;
    foreach (env.cores[k])
      foreach (fences[k][i]) begin
        tb_instr f    = fences[k][i];
        longint  stop = local_end(k, i);
        bit      hit  = 0;
        if (f.accept_cycle > rq.answer_cycle || (stop >= 0 && stop < from)) continue;
        foreach (touch_set[q]) if (touches(local_scope(f), touch_set[q])) hit = 1;
        c += hit;
      end
    foreach (remote[i]) begin
      bit hit = 0;
      if (remote[i].from > rq.answer_cycle || (remote[i].to >= 0 && remote[i].to < from)) continue;
      foreach (touch_set[q]) if (touches(remote[i].scope, touch_set[q])) hit = 1;
      c += hit;
    end
    return c;
  endfunction

  // -------------------------------------------------------------------------
  // n, from the slice probe (the sweep bound) or from the ports
  // -------------------------------------------------------------------------
  // The cycle in which a request's lookup ended: its slice hit for an L2
  // answer, else its first slice miss (or, squashed or lost in a reset, its
  // first unused slice hit) after acceptance. A request still waiting with
  // no such answer ends now. -1 when no lookup of its own is seen.
  function longint lookup_end(int core, tb_instr q, ref l2_cycles_t misses [vpn_t],
                              ref l2_cycles_t unused [vpn_t]);
    vpn_t   v       = q.req.va[49:12];
    longint lost    = reset_after(q.accept_cycle);
    bit     waiting = !q.answered && !q.squashed && lost < 0;
    longint last;
    if (q.answered) last = q.answer_cycle;
    else if (q.squashed) last = q.squash_cycle + 200;
    else if (lost >= 0) last = lost;
    else last = cycle;
    if (q.answered && answer_at[core].exists(q.answer_cycle)) return q.answer_cycle - 1;
    if (!q.squashed && misses.exists(v))
      foreach (misses[v][i]) if (misses[v][i] >= q.accept_cycle + 7 && misses[v][i] < last) return misses[v][i];
    if (waiting) return cycle;
    if (unused.exists(v))
      foreach (unused[v][i]) if (unused[v][i] >= q.accept_cycle + 7 && unused[v][i] < last) return unused[v][i];
    return -1;
  endfunction

  // Still open in a cycle: not answered, squashed or lost in a reset by then
  function bit open_at(tb_instr q, longint at);
    longint lost = reset_after(q.accept_cycle);
    if (lost >= 0 && lost <= at) return 0;
    if (q.squashed && q.squash_cycle <= at) return 0;
    return !q.answered || q.answer_cycle > at;
  endfunction

  // T of an answer. When its miss entry went back to its lookup after a
  // walk, T is two cycles before the first presentation that followed the
  // last such return. A slice miss that a touching scope dropped is
  // presented again without a walk, so a return counts only when the
  // scheduler took a walk request for the page in between.
  //
  // A slice miss before the acceptance belongs to the request's entry only
  // when the request merged into it, which needs an earlier request of the
  // page still open. Otherwise it is an earlier use of the entry, whose
  // walk would move T up to the request's own first lookup.
  function longint start_of(int core, tb_instr rq);
    vpn_t   rv     = rq.req.va[49:12];
    longint start  = rq.accept_cycle;
    int     entry  = -1;
    bit     merged = 0;
    if (!env.probe_on) return start;
    foreach (seen[core][i])
      if (seen[core][i].hit && seen[core][i].vpn == rv && seen[core][i].cycle == rq.answer_cycle - 1)
        entry = seen[core][i].entry;
    if (entry < 0) return start;
    foreach (requests[core][i]) begin
      tb_instr first = requests[core][i];
      if (first == rq || first.accept_cycle >= rq.accept_cycle || first.req.va[49:12] != rv) continue;
      if (open_at(first, rq.accept_cycle) || first.squashed && first.squash_cycle >= rq.accept_cycle - 2)
        merged = 1;
    end

    foreach (seen[core][i]) begin
      slice_answer_t miss   = seen[core][i];
      longint        again  = -1;
      bit            walked = 0;
      if (miss.hit || miss.entry != entry || miss.vpn != rv || miss.cycle >= rq.answer_cycle - 1) continue;
      if (miss.cycle < rq.accept_cycle + 2 && !merged) continue;
      foreach (presented[core][j])
        if (presented[core][j].entry == entry && presented[core][j].vpn == rv &&
            presented[core][j].cycle > miss.cycle) begin
          again = presented[core][j].cycle;
          break;
        end
      if (again < 0 || again > rq.answer_cycle - 6) continue;
      foreach (walks[core][j])
        if (walks[core][j].vpn == rv && walks[core][j].cycle >= miss.cycle && walks[core][j].cycle < again)
          walked = 1;
      if (walked && again - 2 > start) start = again - 2;
    end
    return start;
  endfunction

  function bit swept(int slice, longint from, longint to);
    if (slice < 0) return 0;
    foreach (env.sweep_starts[slice][i]) begin
      longint start = env.sweep_starts[slice][i];
      longint stop  = i < sweep_ends[slice].size() ? sweep_ends[slice][i] : cycle;
      if (start <= to && stop >= from) return 1;
    end
    return 0;
  endfunction

  // -------------------------------------------------------------------------
  // The check
  // -------------------------------------------------------------------------
  // Check the L2 answers of a core answered up to a cycle
  function void check_core(int core, longint upto);
    l2_cycles_t misses [vpn_t];
    l2_cycles_t unused [vpn_t];
    longint     ends [$];
    bit         any = 0;
    foreach (pending[core][a]) if (a <= upto) any = 1;
    if (!any) return;
    foreach (seen[core][i]) begin
      slice_answer_t s = seen[core][i];
      if (!s.hit) misses[s.vpn].push_back(s.cycle);
      else if (!answer_at[core].exists(s.cycle + 1)) unused[s.vpn].push_back(s.cycle);
    end
    foreach (requests[core][i]) ends.push_back(-2);

    foreach (requests[core][r]) begin
      tb_instr rq = requests[core][r];
      vpn_t    rv = rq.req.va[49:12];
      tb_instr touch_set [$];
      int      slice = -1;
      int      n_probe = 0;
      int      n_port = 0;
      int      younger_ahead = 0;  // younger in program order, accepted earlier, open at T
      int      same_slice = 0;
      int      c;
      int      n;
      longint  start;
      longint  bound;
      longint  other;
      bit      missed_first;
      if (!pending[core].exists(rq.accept_cycle) || !rq.answered || rq.answer_cycle > upto) continue;
      pending[core].delete(rq.accept_cycle);
      if (env.vpn_slice[core].exists(rv)) slice = env.vpn_slice[core][rv];
      else if (strict && env.probe_on)
        fail($sformatf("L2 bound: core %0d ROB %0d answered from L2 with no lookup seen", core, rq.rob));
      touch_set.push_back(rq);
      start = start_of(core, rq);
      if (start > rq.accept_cycle) after_walk++;

      // A core presents its lookups in acceptance order, and the ports
      // cannot tell an L2 wait from a walk wait, so n counts every request
      // accepted earlier that missed the hit lane and was open in some cycle
      // from T to the answer, whatever its program order
      foreach (requests[core][q]) begin
        tb_instr older = requests[core][q];
        if (older == rq) continue;
        if (older.accept_cycle >= rq.accept_cycle || !open_at(older, start)) continue;
        if (!older.missed && !(older.squashed && older.squash_cycle <= older.accept_cycle + 2)) continue;
        if (older.order > rq.order) younger_ahead++;
        touch_set.push_back(older);
        n_port++;
      end

      for (int q = r - 1; q >= 0 && requests[core][q].accept_cycle + 700 > rq.accept_cycle; q--) begin
        tb_instr older = requests[core][q];
        vpn_t    qv    = older.req.va[49:12];
        if (older.accept_cycle >= rq.accept_cycle) continue;
        if (!older.missed && !(older.squashed && older.squash_cycle <= older.accept_cycle + 2)) continue;
        if (env.probe_on) begin
          if (!env.vpn_slice[core].exists(qv)) continue;
          if (ends[q] == -2) ends[q] = lookup_end(core, older, misses, unused);
          if (ends[q] < rq.accept_cycle + 2) continue;
        end else if (!open_at(older, rq.accept_cycle + 2)) begin
          continue;
        end
        n_probe++;
        if (slice >= 0 && env.vpn_slice[core].exists(qv) && env.vpn_slice[core][qv] == slice) same_slice++;
      end
      if (n_probe > 7) begin
        over_seven++;
        n_probe = 7;
      end
      if (n_port > 7) n_port = 7;
      if (younger_ahead > 0) out_of_order++;
      n = rule == L2RuleAnyScope ? n_probe : n_port;
      c = count_touching(core, r, start, touch_set);
      by_n[n] = by_n.exists(n) ? by_n[n] + 1 : 1;
      checked++;
      if (c > 0) touched++;
      if (slice >= 0) begin
        foreach (env.sweep_starts[slice][i])
          if (env.sweep_starts[slice][i] >= rq.accept_cycle + 2 && env.sweep_starts[slice][i] < rq.answer_cycle) begin
            at_sweep_start++;
            break;
          end
        if (swept(slice, rq.accept_cycle, rq.answer_cycle)) in_sweep++;
      end

      // the other rule's bound is only reported
      other = rule == L2RuleAnyScope ? limit(L2RuleTouching, start, n_port, c) :
                                       limit(L2RuleAnyScope, rq.accept_cycle, n_probe, 0);
      if (rq.answer_cycle > other) other_over++;
      if (rq.answer_cycle - other > other_worst) begin
        other_worst = rq.answer_cycle - other;
        other_text  = $sformatf("core %0d ROB %0d at %0d, latency %0d", core, rq.rob,
                                rq.answer_cycle, rq.answer_cycle - rq.accept_cycle);
      end

      // The sweep bound states nothing for an answer whose page missed in
      // the slice while it waited, so that rule only counts it
      missed_first = 0;
      if (misses.exists(rv))
        foreach (misses[rv][i])
          if (misses[rv][i] >= rq.accept_cycle + 7 && misses[rv][i] < rq.answer_cycle - 1) missed_first = 1;
      if (missed_first) after_miss++;
      if (missed_first && rule == L2RuleAnyScope && !strict) continue;

      if (rule == L2RuleAnyScope) start = rq.accept_cycle;
      bound = limit(rule, start, n, c);
      if (rq.answer_cycle - bound > worst_margin) begin
        worst_margin = rq.answer_cycle - bound;
        worst_text   = $sformatf("core %0d ROB %0d at %0d, T %0d, n %0d, c %0d, latency %0d", core, rq.rob,
                                 rq.answer_cycle, start, n, c, rq.answer_cycle - rq.accept_cycle);
      end
      if (rq.answer_cycle > bound) begin
        string text = "";
        foreach (seen[core][i])
          if (seen[core][i].vpn == rv && seen[core][i].cycle >= rq.accept_cycle &&
              seen[core][i].cycle < rq.answer_cycle && text.len() < 200)
            text = {text, $sformatf(" %0d%s", seen[core][i].cycle, seen[core][i].hit ? "" : " (miss)")};
        fail($sformatf("L2 bound (%s): core %0d ROB %0d va %h (slice %0d, n %0d, %0d older lookups for that slice, %0d younger requests accepted earlier and open at T, c %0d) accepted at %0d, T %0d, answered from L2 at %0d, bound %0d; slice answers for its page at:%s",
                       rule_name(rule), core, rq.rob, rq.req.va, slice, n, same_slice, younger_ahead, c,
                       rq.accept_cycle, start, rq.answer_cycle, bound, text));
      end
    end
    prune(core);
  endfunction

  // Drop what no later check can need: what ended more than 1,000 cycles
  // before the oldest request still open or answer still pending
  function void prune(int core);
    longint keep = cycle;
    foreach (requests[core][i]) begin
      tb_instr q = requests[core][i];
      if (open_at(q, cycle) && q.accept_cycle < keep) keep = q.accept_cycle;
    end
    foreach (pending[core][a]) if (a < keep) keep = a;
    keep -= 1000;
    while (requests[core].size() > 0 && requests[core][0].accept_cycle < keep)
      void'(requests[core].pop_front());
    while (seen[core].size() > 0 && seen[core][0].cycle < keep) void'(seen[core].pop_front());
    while (presented[core].size() > 0 && presented[core][0].cycle < keep) void'(presented[core].pop_front());
    while (walks[core].size() > 0 && walks[core][0].cycle < keep) void'(walks[core].pop_front());
    foreach (answer_at[core][a]) if (a < keep) answer_at[core].delete(a);
    // a SINVAL form stays until the fence that ends it is gone too
    while (!keep_fences && fences[core].size() > 0) begin
      longint stop = local_end(core, 0);
      if (stop < 0 || stop >= keep) break;
      void'(fences[core].pop_front());
    end
  endfunction

  // Every few hundred cycles, the answers of a thousand cycles ago, so the
  // lists stay short in long tests
  function void step();
    longint keep = cycle - 4000;
    if (cycle % 256 != 0) return;
    for (int c = 0; c < NumCores; c++) check_core(c, cycle - 1000);
    while (!keep_fences && remote.size() > 0 && remote[0].to >= 0 && remote[0].to < keep)
      void'(remote.pop_front());
  endfunction

  function void check_all();
    for (int c = 0; c < NumCores; c++) check_core(c, cycle);
  endfunction

  function void report(int unsigned l2_answers);
    string line = "";
    check_all();
    foreach (by_n[n]) line = {line, $sformatf(" n=%0d:%0d", n, by_n[n])};
    if (checked > 0) begin
      $display("  L2 bound (%s): %0d answers checked by their own n:%s; %0d during a sweep of their slice, %0d waiting when it began; %0d with a touching fence in flight; %0d after a slice miss of their page%s; %0d timed from a lookup after a walk; %0d behind a younger request accepted earlier; %0d counted more than 7 older lookups; closest to the bound %0d cycles (%s)",
               rule_name(rule), checked, line, in_sweep, at_sweep_start, touched, after_miss,
               rule == L2RuleAnyScope && !strict ? " (not held to this rule)" : "", after_walk,
               out_of_order, over_seven, worst_margin, worst_text);
      $display("  L2 bound (%s), not enforced: %0d answers past it, closest %0d cycles (%s)",
               rule_name(rule == L2RuleAnyScope ? L2RuleTouching : L2RuleAnyScope), other_over,
               other_worst, other_text);
    end
    if (checked != l2_answers)
      fail($sformatf("L2 bound: %0d L2 answers but %0d checked", l2_answers, checked));
  endfunction
endclass
