// L2 slice testbench: lookups, promotions and scopes against a cycle model
// of the slice contents, filter slots and bank bookings
module tb_slice;
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;

  localparam gdt_cfg_t    Cfg           = ReleaseCfg;
  localparam int unsigned SliceId       = 1;
  localparam int unsigned NumCores      = Cfg.NumCores;
  localparam int unsigned Sets          = Cfg.SliceSets;
  localparam int unsigned Ways          = Cfg.SliceWays;
  localparam int unsigned Banks         = Cfg.SliceBanks;
  localparam int unsigned Depth         = Sets / Banks;
  localparam int unsigned Slots         = 2;
  localparam int          AnswerDelay   = 5;
  // During a sweep every twenty-cycle window admits one lookup. A waiting
  // core can lose one window to its own previous lookup and one to each
  // other core, so it is admitted within NumCores windows of its first
  // presentation and answered five cycles later.
  localparam int          SweepBound    = NumCores * 20 + AnswerDelay;
  // The interface bound of a lookup with no older lookup of its core
  // waiting (n = 0): it loses the window it arrives in and then waits at
  // most four more, and the slice answers five cycles after admission.
  localparam int          WindowBound   = 20 * (1 + 4 * (0 + 1)) + AnswerDelay;
  localparam int          SlotBound     = 400;
  localparam int          Watchdog      = 3000;
  localparam int          HotSets       = 8;
  localparam int          BookRing      = 16;

  logic clk;
  logic rst_n;

  ctrl_t                       ctrl;
  logic       [NumCores-1:0]   lk_valid;
  logic       [NumCores-1:0]   lk_ready;
  slice_req_t [NumCores-1:0]   lk_req;
  logic                        rsp_valid;
  slice_rsp_t                  rsp;
  logic       [NumCores-1:0]   prm_valid;
  logic       [NumCores-1:0]   prm_ready;
  promo_t     [NumCores-1:0]   prm;
  logic                        inv_valid;
  inv_flit_t                   inv_flit;
  logic                        ack_valid;
  logic                        ack_ready;
  inv_flit_t                   ack_flit;
  logic                        sweep_busy;

  gdt_l2_slice #(
    .Cfg    (Cfg),
    .SliceId(SliceId)
  ) dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .ctrl_i      (ctrl),
    .lk_valid_i  (lk_valid),
    .lk_ready_o  (lk_ready),
    .lk_req_i    (lk_req),
    .rsp_valid_o (rsp_valid),
    .rsp_o       (rsp),
    .prm_valid_i (prm_valid),
    .prm_ready_o (prm_ready),
    .prm_i       (prm),
    .inv_valid_i (inv_valid),
    .inv_flit_i  (inv_flit),
    .ack_valid_o (ack_valid),
    .ack_ready_i (ack_ready),
    .ack_flit_o  (ack_flit),
    .sweep_busy_o(sweep_busy)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------
  string test_name;
  int    cycles;
  int    lookup_pct;
  int    hit_pct;
  int    fill_pct;
  int    touch_pct;
  int    scope_pct;
  int    wide_pct;
  int    stale_pct;
  int    ack_ready_pct;
  int    hot_pct;
  int    pool_size;
  bit    check_sweep_bound;
  bit    check_window_bound;
  bit    guest_sweeps;

  int    cycle;
  int    errors;

  // ---------------------------------------------------------------------------
  // Reference model state
  // ---------------------------------------------------------------------------
  tlb_entry_t m_entry [Sets][Ways];
  bit         m_valid [Sets][Ways];
  logic [2:0] m_plru  [Sets];
  epoch_t     m_epoch;
  bit         m_slot_valid [Slots];
  bit         m_slot_wide  [Slots];
  scope_t     m_slot_scope [Slots];
  int         m_slot_since [Slots];
  int         m_young;
  int         m_acks_due;
  int         m_last_flit_cycle;

  typedef struct {
    promo_t     rec;
    int         issue;
    int         set;
    int         victim;
    bit [3:0]   dups;
  } fill_fly_t;

  typedef struct packed {
    slice_req_t req;
    bit         shared_ids;
    int         admit;
    int         first;
    int         set_4k;
    int         set_2m;
    int         set_1g;
    bit         hit_4k;
    int         way_4k;
    tlb_entry_t entry_4k;
    bit         hit_2m;
    int         way_2m;
    tlb_entry_t entry_2m;
    slice_rsp_t expected;
  } lookup_fly_t;

  promo_t      m_fillq[$];
  fill_fly_t   m_fills[$];
  lookup_fly_t m_lookups[$];
  bit          m_book [BookRing][Banks];
  int          latency_hist[int];
  int          max_latency;
  int          hits_seen;
  int          misses_seen;
  int          fills_written;
  int          fills_dropped;
  int          stale_dropped;
  int          refusals;
  int          slots_freed;
  int          widenings;
  int          last_scope_cycle;
  bit          last_answer_hit  [NumCores];
  tlb_entry_t  last_answer_entry[NumCores];
  int          last_answer_cycle[NumCores];

  // ---------------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------------
  tlb_entry_t pool[$];
  int         hot_set[HotSets];
  epoch_t     tree_epoch;

  bit         core_busy   [NumCores];
  bit         core_quiet  [NumCores];
  int         swept_starts[2];
  slice_req_t core_req    [NumCores];
  bit         core_shared [NumCores];
  int         core_next   [NumCores];
  int         core_first  [NumCores];
  promo_t     prm_q       [NumCores][$];
  int         prm_since   [NumCores];
  inv_flit_t  flit_q[$];
  bit         group_open;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int set_4k_of(vpn_t vpn);
    return int'(set_hash_4k(vpn)) % Sets;
  endfunction

  function automatic int set_2m_of(vpn_t vpn);
    return int'(set_hash_2m(vpn)) % Sets;
  endfunction

  function automatic int set_1g_of(vpn_t vpn);
    return int'(set_hash_1g(vpn)) % Sets;
  endfunction

  function automatic int home_set(tlb_entry_t entry);
    case (entry.level)
      Level2M: return set_2m_of(entry.vpn);
      Level1G: return set_1g_of(entry.vpn);
      default: return set_4k_of(entry.vpn);
    endcase
  endfunction

  function automatic int bank_of(int set);
    return set % Banks;
  endfunction

  // tree PLRU written as a table: state bits {right pair, left pair, half}
  function automatic logic [2:0] lru_touch(logic [2:0] state, int way);
    case (way)
      0: return {state[2], 1'b1, 1'b1};
      1: return {state[2], 1'b0, 1'b1};
      2: return {1'b1, state[1], 1'b0};
      default: return {1'b0, state[1], 1'b0};
    endcase
  endfunction

  function automatic int lru_victim(logic [2:0] state);
    if (state[0] == 1'b0) return state[1] ? 1 : 0;
    return state[2] ? 3 : 2;
  endfunction

  function automatic bit covered(tlb_entry_t entry);
    for (int k = 0; k < Slots; k++) begin
      if (m_slot_valid[k] && scope_match(m_slot_scope[k], entry)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit sweep_running();
    for (int k = 0; k < Slots; k++) begin
      if (m_slot_valid[k] && m_slot_wide[k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Only host address scopes probe. Every other scope sweeps, guest address
  // scopes too, because a guest entry may be one piece of a larger VS-stage
  // leaf and sits in the set of its own page.
  function automatic bit swept_scope(scope_t scope);
    return !(scope.kind == ScopeAddr || scope.kind == ScopeAddrAsid) || scope.virt;
  endfunction

  // Merge of two scopes into a wide one: the VMID when both name the same
  // one, all guest entries when both are guest only, else everything.
  function automatic scope_t merge_scopes(scope_t a, scope_t b);
    scope_t merged;
    bit     a_guest;
    bit     b_guest;
    bit     a_vmid;
    bit     b_vmid;
    a_guest = a.virt || a.kind == ScopeVmid || a.kind == ScopeVmidAddr || a.kind == ScopeGpa;
    b_guest = b.virt || b.kind == ScopeVmid || b.kind == ScopeVmidAddr || b.kind == ScopeGpa;
    a_vmid  = a_guest && a.kind != ScopeAll;
    b_vmid  = b_guest && b.kind != ScopeAll;
    merged  = '0;
    if (a_vmid && b_vmid && a.vmid == b.vmid) begin
      merged.kind = ScopeVmid;
      merged.virt = 1'b1;
      merged.vmid = a.vmid;
    end else begin
      merged.kind = ScopeAll;
      merged.virt = a_guest && b_guest;
    end
    return merged;
  endfunction

  function automatic logic [511:0] dut_row(int bank, int row);
    case (bank)
      0: return dut.g_bank[0].u_ram.mem_q[row];
      1: return dut.g_bank[1].u_ram.mem_q[row];
      2: return dut.g_bank[2].u_ram.mem_q[row];
      default: return dut.g_bank[3].u_ram.mem_q[row];
    endcase
  endfunction

  function automatic tlb_entry_t dut_entry(int set, int way);
    logic [511:0] row;
    row = dut_row(bank_of(set), set / Banks);
    return slice_unpack(slice_entry_t'(row[way*SliceEntryWidth+:SliceEntryWidth]));
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------------
  // Entry pool
  // ---------------------------------------------------------------------------
  // A cached entry has A set, and its VS-stage leaf is its own size unless
  // it is a guest entry under a VS-stage translation.
  function automatic tlb_entry_t settled_entry(tlb_entry_t entry);
    tlb_entry_t result;
    result        = entry;
    result.perm.a = 1'b1;
    if (!result.virt) result.vs_bare = 1'b0;
    if (!result.virt || result.vs_bare || result.vs_level < result.level ||
        result.vs_level > Level1G) begin
      result.vs_level = result.level;
    end
    return result;
  endfunction

  // Entries aim at a few hot sets so sets fill up and evict, and the hot
  // sets share banks so lookups conflict.
  function automatic tlb_entry_t make_entry();
    tlb_entry_t entry;
    int         pick;
    logic [7:0] target;
    entry      = '0;
    pick       = $urandom_range(99);
    entry.level = (pick < 55) ? Level4K : (pick < 85) ? Level2M : Level1G;
    entry.vpn  = {$urandom(), $urandom()};
    entry.vpn  = entry.vpn & level_mask(entry.level);
    target     = 8'(($urandom_range(99) < hot_pct) ? hot_set[$urandom_range(HotSets - 1)]
                                                   : $urandom_range(Sets - 1));
    case (entry.level)
      Level4K: entry.vpn[9:2]   = target ^ entry.vpn[17:10] ^ entry.vpn[25:18];
      Level2M: entry.vpn[16:9]  = target ^ entry.vpn[24:17] ^ entry.vpn[32:25];
      default: entry.vpn[25:18] = target ^ entry.vpn[33:26] ^ {6'b0, entry.vpn[35:34]};
    endcase
    entry.virt  = ($urandom_range(3) == 0);
    entry.asid  = asid_t'($urandom_range(1, 3));
    entry.vmid  = entry.virt ? vmid_t'($urandom_range(1, 2)) : '0;
    entry.g     = ($urandom_range(5) == 0);
    entry.core  = core_id_t'($urandom_range(NumCores - 1));
    entry.ppn   = {$urandom(), $urandom()};
    entry.perm  = perm_t'($urandom());
    entry.gperm = 3'($urandom());
    // guest entries under a larger VS-stage leaf, or under vsatp Bare
    entry.vs_bare  = entry.virt && ($urandom_range(3) == 0);
    entry.vs_level = level_e'($urandom_range(int'(entry.level), int'(Level1G)));
    return settled_entry(entry);
  endfunction

  // A lookup and the sharing bit its core would like at admission
  function automatic slice_req_t make_lookup(int core, output bit shared_ids);
    slice_req_t req;
    tlb_entry_t entry;
    req       = '0;
    req.slice = slice_id_t'(SliceId);
    req.core  = core_id_t'(core);
    req.miss  = miss_id_t'($urandom());
    if (pool.size() != 0 && $urandom_range(99) < hit_pct) begin
      entry           = pool[$urandom_range(pool.size() - 1)];
      req.vpn         = entry.vpn | (vpn_t'({$urandom(), $urandom()}) & ~level_mask(entry.level));
      req.ctx.virt    = entry.virt;
      req.ctx.asid    = entry.g ? asid_t'($urandom_range(1, 3)) : entry.asid;
      req.ctx.vmid    = entry.vmid;
      req.ctx.core    = core_id_t'(core);
      shared_ids      = (entry.core != core_id_t'(core)) || ($urandom_range(1) == 0);
    end else begin
      entry           = make_entry();
      req.vpn         = entry.vpn;
      req.ctx.virt    = entry.virt;
      req.ctx.asid    = entry.asid;
      req.ctx.vmid    = entry.vmid;
      req.ctx.core    = core_id_t'(core);
      shared_ids      = $urandom_range(1);
    end
    return req;
  endfunction

  function automatic promo_t make_promo(int core);
    promo_t rec;
    rec       = '0;
    rec.slice = slice_id_t'(SliceId);
    rec.core  = core_id_t'(core);
    rec.epoch = tree_epoch;
    if ($urandom_range(99) < stale_pct) rec.epoch = tree_epoch - epoch_t'($urandom_range(1, 3));
    if (pool.size() == 0 || $urandom_range(fill_pct + touch_pct - 1) >= fill_pct) begin
      rec.kind = PromoTouch;
      rec.set  = set_idx_t'(($urandom_range(1) == 0) ? hot_set[$urandom_range(HotSets - 1)]
                                                     : $urandom_range(Sets - 1));
      rec.way  = way_t'($urandom_range(Ways - 1));
    end else begin
      rec.kind  = PromoFill;
      rec.entry = pool[$urandom_range(pool.size() - 1)];
    end
    return rec;
  endfunction

  function automatic scope_t make_scope(bit wide);
    scope_t     scope;
    tlb_entry_t entry;
    int         pick;
    scope = '0;
    entry = (pool.size() != 0) ? pool[$urandom_range(pool.size() - 1)] : make_entry();
    scope.virt = entry.virt;
    scope.vpn  = (entry.vpn & level_mask(fence_level(entry))) |
                 (vpn_t'({$urandom(), $urandom()}) & ~level_mask(fence_level(entry)));
    scope.asid = entry.asid;
    scope.vmid = entry.virt ? entry.vmid : vmid_t'($urandom_range(1, 2));
    pick = $urandom_range(3);
    if (wide && guest_sweeps) begin
      // sweeps that leave everything but VMID 2 alone
      scope.kind = (pick < 2) ? ScopeVmid : ScopeGpa;
      scope.virt = 1'b1;
      scope.vmid = vmid_t'(2);
    end else if (wide) begin
      case (pick)
        0: scope.kind = ScopeAll;
        1: scope.kind = ScopeAsid;
        2: scope.kind = ScopeVmid;
        default: scope.kind = ScopeGpa;
      endcase
      if (scope.kind == ScopeAll) scope.virt = ($urandom_range(3) == 0);
    end else begin
      case (pick % 3)
        0: scope.kind = ScopeAddr;
        1: scope.kind = ScopeAddrAsid;
        default: scope.kind = ScopeVmidAddr;
      endcase
    end
    return scope;
  endfunction

  task automatic queue_group(int scopes, int wide_percent);
    inv_flit_t flit;
    tree_epoch++;
    for (int i = 0; i < scopes; i++) begin
      flit       = '0;
      flit.kind  = FlitScope;
      flit.epoch = tree_epoch;
      flit.last  = (i == scopes - 1);
      flit.scope = make_scope($urandom_range(99) < wide_percent);
      flit_q.push_back(flit);
    end
    group_open = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Model: state check at the start of a cycle
  // ---------------------------------------------------------------------------
  // An entry the model holds and a filled slot covers may already be cleared
  // in the slice, because the sweep reaches it at its own pace. The model
  // follows such clears. Every other valid bit, entry and PLRU state must
  // match exactly.
  task automatic model_check_state();
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < Ways; w++) begin
        logic dut_valid;
        dut_valid = dut.valid_q[s][w];
        if (m_valid[s][w] && !dut_valid) begin
          if (covered(m_entry[s][w])) m_valid[s][w] = 1'b0;
          else fail($sformatf("set %0d way %0d lost its valid bit", s, w));
        end else if (!m_valid[s][w] && dut_valid === 1'b1) begin
          fail($sformatf("set %0d way %0d valid in the slice, not in the model", s, w));
        end else if (m_valid[s][w] && dut_entry(s, w) !== m_entry[s][w]) begin
          fail($sformatf("set %0d way %0d holds %h, model %h", s, w, dut_entry(s, w),
                         m_entry[s][w]));
        end
      end
      if (dut.plru_q[s] !== m_plru[s]) begin
        fail($sformatf("set %0d PLRU %b, model %b", s, dut.plru_q[s], m_plru[s]));
      end
    end
    for (int k = 0; k < Slots; k++) begin
      if (dut.u_filter.valid_q[k] !== m_slot_valid[k]) begin
        fail($sformatf("filter slot %0d filled %b, model %b", k, dut.u_filter.valid_q[k],
                       m_slot_valid[k]));
      end else if (m_slot_valid[k] && dut.u_filter.scope_q[k] !== m_slot_scope[k]) begin
        fail($sformatf("filter slot %0d scope %p, model %p", k, dut.u_filter.scope_q[k],
                       m_slot_scope[k]));
      end
      if (m_slot_valid[k] && cycle - m_slot_since[k] > SlotBound) begin
        fail($sformatf("filter slot %0d busy for %0d cycles", k, cycle - m_slot_since[k]));
      end
    end
    if (sweep_busy !== (m_slot_valid[0] || m_slot_valid[1])) fail("sweep_busy_o differs");
  endtask

  // first matching way of a set, at the level of the probe
  task automatic model_probe(input slice_req_t req, input bit shared_ids, input int set,
                             input level_e level, output bit hit, output int way,
                             output tlb_entry_t entry);
    hit   = 1'b0;
    way   = 0;
    entry = '0;
    for (int w = 0; w < Ways; w++) begin
      if (!hit && m_valid[set][w] && m_entry[set][w].level == level &&
          entry_match(m_entry[set][w], req.vpn, req.ctx, shared_ids)) begin
        hit   = 1'b1;
        way   = w;
        entry = m_entry[set][w];
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Model: lookups in flight
  // ---------------------------------------------------------------------------
  task automatic model_lookups();
    bit         hit_1g;
    int         way_1g;
    tlb_entry_t entry_1g;
    bit         keep_4k;
    bit         keep_2m;
    bit         keep_1g;
    bit         answered;
    answered = 1'b0;
    foreach (m_lookups[i]) begin
      if (cycle == m_lookups[i].admit + 2) begin
        model_probe(m_lookups[i].req, m_lookups[i].shared_ids, m_lookups[i].set_4k, Level4K,
                    m_lookups[i].hit_4k, m_lookups[i].way_4k, m_lookups[i].entry_4k);
      end
      if (cycle == m_lookups[i].admit + 3) begin
        model_probe(m_lookups[i].req, m_lookups[i].shared_ids, m_lookups[i].set_2m, Level2M,
                    m_lookups[i].hit_2m, m_lookups[i].way_2m, m_lookups[i].entry_2m);
      end
      if (cycle == m_lookups[i].admit + 4) begin
        model_probe(m_lookups[i].req, m_lookups[i].shared_ids, m_lookups[i].set_1g, Level1G,
                    hit_1g, way_1g, entry_1g);
        keep_4k = m_lookups[i].hit_4k && m_valid[m_lookups[i].set_4k][m_lookups[i].way_4k] &&
                  !covered(m_lookups[i].entry_4k);
        keep_2m = m_lookups[i].hit_2m && m_valid[m_lookups[i].set_2m][m_lookups[i].way_2m] &&
                  !covered(m_lookups[i].entry_2m);
        keep_1g = hit_1g && !covered(entry_1g);
        m_lookups[i].expected       = '0;
        m_lookups[i].expected.core  = m_lookups[i].req.core;
        m_lookups[i].expected.miss  = m_lookups[i].req.miss;
        m_lookups[i].expected.epoch = m_epoch;
        m_lookups[i].expected.hit   = keep_4k || keep_2m || keep_1g;
        if (keep_4k) begin
          m_lookups[i].expected.entry = m_lookups[i].entry_4k;
          m_lookups[i].expected.set   = set_idx_t'(m_lookups[i].set_4k);
          m_lookups[i].expected.way   = way_t'(m_lookups[i].way_4k);
        end else if (keep_2m) begin
          m_lookups[i].expected.entry = m_lookups[i].entry_2m;
          m_lookups[i].expected.set   = set_idx_t'(m_lookups[i].set_2m);
          m_lookups[i].expected.way   = way_t'(m_lookups[i].way_2m);
        end else if (keep_1g) begin
          m_lookups[i].expected.entry = entry_1g;
          m_lookups[i].expected.set   = set_idx_t'(m_lookups[i].set_1g);
          m_lookups[i].expected.way   = way_t'(way_1g);
        end
      end
      if (cycle == m_lookups[i].admit + AnswerDelay) begin
        int latency;
        answered = 1'b1;
        if (rsp_valid !== 1'b1) begin
          fail($sformatf("no answer %0d cycles after admission", AnswerDelay));
        end else if (rsp.core !== m_lookups[i].expected.core || rsp.miss !== m_lookups[i].expected.miss ||
                     rsp.hit !== m_lookups[i].expected.hit || rsp.epoch !== m_lookups[i].expected.epoch) begin
          fail($sformatf("answer %p, model %p", rsp, m_lookups[i].expected));
        end else if (rsp.hit && (rsp.entry !== m_lookups[i].expected.entry ||
                                 rsp.set !== m_lookups[i].expected.set ||
                                 rsp.way !== m_lookups[i].expected.way)) begin
          fail($sformatf("hit %p, model %p", rsp, m_lookups[i].expected));
        end
        if (rsp.hit) hits_seen++;
        else         misses_seen++;
        last_answer_hit[m_lookups[i].req.core]   = rsp.hit;
        last_answer_entry[m_lookups[i].req.core] = rsp.entry;
        last_answer_cycle[m_lookups[i].req.core] = cycle;
        latency = cycle - m_lookups[i].first;
        latency_hist[latency] = latency_hist.exists(latency) ? latency_hist[latency] + 1 : 1;
        if (latency > max_latency) max_latency = latency;
        if ((latency - AnswerDelay) % 2 != 0) fail($sformatf("latency %0d off parity", latency));
        if (check_sweep_bound && latency > SweepBound) begin
          fail($sformatf("lookup answered after %0d cycles, bound %0d", latency, SweepBound));
        end
        if (check_window_bound && latency > WindowBound) begin
          fail($sformatf("lookup of core %0d answered after %0d cycles, bound %0d",
                         m_lookups[i].req.core, latency, WindowBound));
        end
      end
    end
    while (m_lookups.size() != 0 && m_lookups[0].admit + AnswerDelay <= cycle) begin
      void'(m_lookups.pop_front());
    end
    if (!answered && rsp_valid === 1'b1) fail("answer without an admitted lookup");
  endtask

  // ---------------------------------------------------------------------------
  // Model: fills
  // ---------------------------------------------------------------------------
  bit       write_now;
  int       write_set;
  int       write_victim;
  bit [3:0] write_dups;
  tlb_entry_t write_entry;

  task automatic model_fills();
    write_now = 1'b0;
    foreach (m_fills[i]) begin
      if (cycle == m_fills[i].issue + 2) begin
        int set;
        set = m_fills[i].set;
        m_fills[i].dups   = '0;
        m_fills[i].victim = -1;
        for (int w = 0; w < Ways; w++) begin
          if (m_valid[set][w] && entry_overlap(m_entry[set][w], m_fills[i].rec.entry)) begin
            m_fills[i].dups[w] = 1'b1;
            if (m_fills[i].victim < 0) m_fills[i].victim = w;
          end
        end
        for (int w = 0; w < Ways; w++) begin
          if (m_fills[i].victim < 0 && !m_valid[set][w]) m_fills[i].victim = w;
        end
        if (m_fills[i].victim < 0) m_fills[i].victim = lru_victim(m_plru[set]);
      end
      if (cycle == m_fills[i].issue + 3) begin
        if (epoch_stale(m_fills[i].rec.epoch, m_epoch) || covered(m_fills[i].rec.entry)) begin
          fills_dropped++;
        end else begin
          write_now    = 1'b1;
          write_set    = m_fills[i].set;
          write_victim = m_fills[i].victim;
          write_dups   = m_fills[i].dups;
          write_entry  = m_fills[i].rec.entry;
          fills_written++;
        end
      end
    end
    while (m_fills.size() != 0 && m_fills[0].issue + 3 <= cycle) void'(m_fills.pop_front());

    // the slice starts the fill at the queue head, in order
    if (dut.u_promo.fill_pop_i === 1'b1) begin
      fill_fly_t fly;
      if (m_fillq.size() == 0) begin
        fail("fill started with an empty model queue");
      end else begin
        if (dut.u_promo.fill_o !== m_fillq[0]) fail("fill started out of order");
        fly       = '{rec: m_fillq.pop_front(), issue: cycle, set: 0, victim: 0, dups: '0};
        fly.set   = home_set(fly.rec.entry);
        // no fill may read a set before an earlier fill to it has written
        foreach (m_fills[i]) begin
          if (m_fills[i].set == fly.set && m_fills[i].issue + 3 >= cycle + 1) begin
            fail($sformatf("fill reads set %0d before the previous fill has written it", fly.set));
          end
        end
        m_fills.push_back(fly);
        m_book[(cycle + 1) % BookRing][bank_of(fly.set)] = 1'b1;
        m_book[(cycle + 3) % BookRing][bank_of(fly.set)] = 1'b1;
      end
    end
    if (dut.u_filter.probe_issue_i === 1'b1) begin
      vpn_t vpn;
      vpn = dut.u_filter.probe_pick_o[1] ? dut.u_filter.scope_q[1].vpn : dut.u_filter.scope_q[0].vpn;
      m_book[(cycle + 1) % BookRing][bank_of(set_4k_of(vpn))] = 1'b1;
      m_book[(cycle + 2) % BookRing][bank_of(set_2m_of(vpn))] = 1'b1;
      m_book[(cycle + 3) % BookRing][bank_of(set_1g_of(vpn))] = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Model: promotions, admissions, and the end of the cycle
  // ---------------------------------------------------------------------------
  bit         touch_now;
  int         touch_set;
  int         touch_way;

  // A record taken in one cycle is judged in the next, against the epoch of
  // that cycle. It waits there while it is a fill and the queue is full, or
  // while it is a touch and an earlier fill has not yet written, because a
  // fill that finds its entry touches it in its write cycle.
  bit         m_held;
  promo_t     m_held_rec;
  localparam int QueueDepth = 4;

  task automatic model_promotions(input int queue_before, input bit fills_busy);
    int taken;
    bit leaves;
    taken     = 0;
    touch_now = 1'b0;
    leaves    = 1'b0;
    if (m_held) begin
      if (epoch_stale(m_held_rec.epoch, m_epoch)) begin
        stale_dropped++;
        leaves = 1'b1;
      end else if (m_held_rec.kind == PromoTouch && queue_before == 0 && !fills_busy) begin
        touch_now = 1'b1;
        touch_set = int'(m_held_rec.set) % Sets;
        touch_way = int'(m_held_rec.way);
        leaves    = 1'b1;
      end else if (m_held_rec.kind == PromoFill && queue_before < QueueDepth) begin
        m_fillq.push_back(m_held_rec);
        leaves = 1'b1;
      end
      if (leaves) m_held = 1'b0;
    end
    for (int c = 0; c < NumCores; c++) begin
      if (prm_valid[c] && prm_ready[c]) begin
        taken++;
        if (m_held) fail("promotion taken while the previous one is still held");
        m_held     = 1'b1;
        m_held_rec = prm[c];
      end
    end
    if (taken > 1) fail("more than one promotion taken in a cycle");
    if (taken == 0 && !m_held && prm_valid !== '0) fail("promotion refused with room");
  endtask

  task automatic model_admissions();
    int admitted;
    admitted = 0;
    for (int c = 0; c < NumCores; c++) begin
      if (lk_ready[c] === 1'b1) admitted++;
      if (lk_ready[c] === 1'b1 && lk_valid[c] !== 1'b1) fail("admitted a core that did not present");
    end
    if (admitted > 1) fail("more than one lookup admitted in a cycle");
    for (int c = 0; c < NumCores; c++) begin
      int s4;
      int s2;
      int s1;
      bit clash;
      if (!lk_valid[c]) continue;
      s4 = set_4k_of(lk_req[c].vpn);
      s2 = set_2m_of(lk_req[c].vpn);
      s1 = set_1g_of(lk_req[c].vpn);
      clash = m_book[(cycle + 1) % BookRing][bank_of(s4)] ||
              m_book[(cycle + 2) % BookRing][bank_of(s2)] ||
              m_book[(cycle + 3) % BookRing][bank_of(s1)];
      if (lk_ready[c]) begin
        lookup_fly_t fly;
        if (clash) fail($sformatf("core %0d admitted onto a booked bank cycle", c));
        fly            = '0;
        fly.req        = lk_req[c];
        fly.shared_ids = ctrl.shared_ids;
        fly.admit      = cycle;
        fly.first      = core_first[c];
        fly.set_4k     = s4;
        fly.set_2m     = s2;
        fly.set_1g     = s1;
        m_lookups.push_back(fly);
        m_book[(cycle + 1) % BookRing][bank_of(s4)] = 1'b1;
        m_book[(cycle + 2) % BookRing][bank_of(s2)] = 1'b1;
        m_book[(cycle + 3) % BookRing][bank_of(s1)] = 1'b1;
      end else begin
        refusals++;
        if (admitted == 0 && !clash && !sweep_running()) begin
          fail($sformatf("core %0d refused with its banks free", c));
        end
      end
    end
  endtask

  task automatic model_end_of_cycle();
    bit freeing[Slots];
    if (touch_now) m_plru[touch_set] = lru_touch(m_plru[touch_set], touch_way);
    if (write_now) begin
      for (int w = 0; w < Ways; w++) begin
        if (write_dups[w]) m_valid[write_set][w] = 1'b0;
      end
      m_entry[write_set][write_victim] = write_entry;
      m_valid[write_set][write_victim] = 1'b1;
      m_plru[write_set] = lru_touch(m_plru[write_set], write_victim);
    end

    // a slot the slice frees must have nothing in its scope left
    for (int k = 0; k < Slots; k++) begin
      freeing[k] = (dut.u_filter.free_now[k] === 1'b1);
      if (freeing[k] && !m_slot_valid[k]) fail($sformatf("slot %0d freed while empty", k));
      if (freeing[k]) begin
        slots_freed++;
        for (int s = 0; s < Sets; s++) begin
          for (int w = 0; w < Ways; w++) begin
            if (scope_match(m_slot_scope[k], m_entry[s][w])) m_valid[s][w] = 1'b0;
          end
        end
        m_slot_valid[k] = 1'b0;
      end
    end

    // scope from the tree
    if (inv_valid && inv_flit.kind == FlitScope) begin
      int slot;
      slot = -1;
      for (int k = Slots - 1; k >= 0; k--) begin
        if (!m_slot_valid[k]) slot = k;
      end
      m_epoch = inv_flit.epoch;
      last_scope_cycle = cycle;
      if (slot >= 0) begin
        m_slot_valid[slot] = 1'b1;
        m_slot_scope[slot] = inv_flit.scope;
        m_slot_wide[slot]  = swept_scope(inv_flit.scope);
        m_slot_since[slot] = cycle;
        m_young            = slot;
      end else begin
        m_slot_scope[m_young] = merge_scopes(m_slot_scope[m_young], inv_flit.scope);
        m_slot_wide[m_young]  = 1'b1;
        m_slot_since[m_young] = cycle;
        widenings++;
      end
      if (inv_flit.last) begin
        m_acks_due++;
        m_last_flit_cycle = cycle;
      end
    end

    for (int b = 0; b < Banks; b++) m_book[cycle % BookRing][b] = 1'b0;
  endtask

  task automatic model_acks();
    if (cycle == m_last_flit_cycle + 1 && ack_valid !== 1'b1) fail("no acknowledgment after the last scope");
    if (ack_valid && ack_ready) begin
      if (m_acks_due == 0) fail("acknowledgment without a group");
      else m_acks_due--;
      if (ack_flit.kind != FlitAck || int'(ack_flit.leaf) != leaf_slice(Cfg, SliceId)) begin
        fail($sformatf("acknowledgment flit %p", ack_flit));
      end
      group_open = 1'b0;
    end
  endtask

  task automatic model_reset();
    for (int s = 0; s < Sets; s++) begin
      m_plru[s] = '0;
      for (int w = 0; w < Ways; w++) begin
        m_valid[s][w] = 1'b0;
        m_entry[s][w] = '0;
      end
    end
    m_epoch = '0;
    for (int k = 0; k < Slots; k++) begin
      m_slot_valid[k] = 1'b0;
      m_slot_wide[k]  = 1'b0;
      m_slot_scope[k] = '0;
    end
    m_young           = 0;
    m_acks_due        = 0;
    m_last_flit_cycle = -10;
    m_fillq.delete();
    m_held = 1'b0;
    m_fills.delete();
    m_lookups.delete();
    for (int i = 0; i < BookRing; i++) begin
      for (int b = 0; b < Banks; b++) m_book[i][b] = 1'b0;
    end
    tree_epoch = '0;
    group_open = 1'b0;
    flit_q.delete();
    for (int c = 0; c < NumCores; c++) begin
      core_busy[c] = 1'b0;
      prm_q[c].delete();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Per-cycle sampling, after the outputs have settled
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    int queue_before;
    bit fills_busy;
    if (!rst_n) begin
      if (lk_ready !== '0 || rsp_valid !== 1'b0 || prm_ready !== '0 || ack_valid !== 1'b0) begin
        fail("valid or ready output high in reset");
      end
      for (int c = 0; c < NumCores; c++) begin
        if (lk_valid[c]) core_next[c] = cycle + 2;
      end
      if (inv_valid) void'(flit_q.pop_front());
    end else begin
      model_check_state();
      model_lookups();
      queue_before = m_fillq.size();
      fills_busy   = 1'b0;
      foreach (m_fills[i]) begin
        if (m_fills[i].issue + 3 >= cycle) fills_busy = 1'b1;
      end
      model_fills();
      model_promotions(queue_before, fills_busy);
      model_admissions();
      model_acks();
      model_end_of_cycle();

      // driver bookkeeping of this cycle's handshakes
      for (int c = 0; c < NumCores; c++) begin
        if (lk_valid[c] && lk_ready[c]) core_busy[c] = 1'b0;
        else if (lk_valid[c]) core_next[c] = cycle + 2;
        if (check_window_bound && core_busy[c] && cycle - core_first[c] == WindowBound - AnswerDelay) begin
          fail($sformatf("lookup of core %0d not admitted %0d cycles after its first presentation",
                         c, WindowBound - AnswerDelay));
        end
        if (core_busy[c] && cycle - core_first[c] > Watchdog) $fatal(1, "core %0d lookup stuck", c);
        if (prm_valid[c] && prm_ready[c]) begin
          void'(prm_q[c].pop_front());
          prm_since[c] = cycle + 1;
        end
        if (prm_q[c].size() != 0 && cycle - prm_since[c] > Watchdog) begin
          $fatal(1, "core %0d promotion stuck", c);
        end
      end
      if (inv_valid) void'(flit_q.pop_front());
    end
  end

  // ---------------------------------------------------------------------------
  // Drivers, just after the clock edge
  // ---------------------------------------------------------------------------
  bit auto_lookups;
  bit auto_promos;
  bit auto_scopes;

  task automatic drive();
    int presenting;
    for (int c = 0; c < NumCores; c++) begin
      if (auto_lookups && !core_quiet[c] && !core_busy[c] && $urandom_range(99) < lookup_pct) begin
        core_busy[c]  = 1'b1;
        core_req[c]   = make_lookup(c, core_shared[c]);
        core_next[c]  = cycle;
        core_first[c] = cycle;
        if (rst_n && sweep_running()) swept_starts[cycle % 2]++;
      end
      lk_valid[c] = core_busy[c] && (core_next[c] == cycle);
      lk_req[c]   = lk_valid[c] ? core_req[c] : slice_req_t'($urandom());
      if (auto_promos && prm_q[c].size() < 2 && $urandom_range(99) < (fill_pct + touch_pct)) begin
        if (prm_q[c].size() == 0) prm_since[c] = cycle;
        prm_q[c].push_back(make_promo(c));
      end
      prm_valid[c] = (prm_q[c].size() != 0);
      prm[c]       = prm_valid[c] ? prm_q[c][0] : promo_t'($urandom());
    end
    if (rst_n && auto_scopes && !group_open && flit_q.size() == 0 && $urandom_range(99) < scope_pct) begin
      queue_group($urandom_range(1, 3), wide_pct);
    end
    inv_valid = (flit_q.size() != 0);
    inv_flit  = inv_valid ? flit_q[0] : inv_flit_t'($urandom());
    ack_ready = ($urandom_range(99) < ack_ready_pct);

    // The sharing bit is one for all cores and the slice takes it in the
    // admission cycle. We give it the wish of one presenting core, picked at
    // random, and a random value in cycles with no lookup, so a slice that
    // took it a cycle early or late would see the wrong value.
    ctrl.shared_ids = $urandom_range(1);
    presenting      = 0;
    for (int c = 0; c < NumCores; c++) begin
      if (lk_valid[c]) begin
        presenting++;
        if ($urandom_range(presenting - 1) == 0) ctrl.shared_ids = core_shared[c];
      end
    end
  endtask

  task automatic step(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
      cycle++;
      drive();
    end
  endtask

  task automatic do_reset(int length);
    rst_n = 1'b0;
    model_reset();
    repeat (length) begin
      @(posedge clk);
      #1;
      cycle++;
      drive();
    end
    // released before the next edge, so this cycle is the first out of reset
    rst_n = 1'b1;
  endtask

  // wait until no slot, queue or lookup is busy
  task automatic drain(int limit);
    int waited;
    waited = 0;
    while ((m_slot_valid[0] || m_slot_valid[1] || flit_q.size() != 0 || group_open ||
            m_fillq.size() != 0 || m_fills.size() != 0 || m_lookups.size() != 0 ||
            prm_q[0].size() + prm_q[1].size() + prm_q[2].size() + prm_q[3].size() != 0 ||
            core_busy[0] || core_busy[1] || core_busy[2] || core_busy[3]) && waited < limit) begin
      step();
      waited++;
    end
    if (waited >= limit) fail("slice did not drain");
  endtask

  // ---------------------------------------------------------------------------
  // Directed pieces
  // ---------------------------------------------------------------------------
  // Back-to-back fills of different entries to one set from two cores, and
  // from one core, so the second reads the row right after the first.
  task automatic fills_to_one_set(int set);
    tlb_entry_t entry;
    promo_t     rec;
    for (int i = 0; i < 6; i++) begin
      entry = make_entry();
      entry.level = Level4K;
      entry.vpn[9:2] = 8'(set) ^ entry.vpn[17:10] ^ entry.vpn[25:18];
      entry = settled_entry(entry);
      pool.push_back(entry);
      rec       = '0;
      rec.slice = slice_id_t'(SliceId);
      rec.kind  = PromoFill;
      rec.entry = entry;
      rec.epoch = tree_epoch;
      rec.core  = core_id_t'(i % 2);
      if (prm_q[i % 2].size() == 0) prm_since[i % 2] = cycle;
      prm_q[i % 2].push_back(rec);
    end
    drain(200);
  endtask

  // two lookups whose probes need one bank in one cycle
  task automatic conflict_pair(int gap);
    slice_req_t first_req;
    slice_req_t second_req;
    int         target_bank;
    drain(100);
    first_req  = make_lookup(0, core_shared[0]);
    target_bank = bank_of(set_2m_of(first_req.vpn));
    // the second lookup's 4 KiB read lands on the first one's 2 MiB bank
    second_req = make_lookup(1, core_shared[1]);
    second_req.vpn[3:2] = 2'(target_bank) ^ set_hash_4k(second_req.vpn)[1:0] ^ second_req.vpn[3:2];
    core_busy[0]  = 1'b1;
    core_req[0]   = first_req;
    core_next[0]  = cycle + 1;
    core_first[0] = cycle + 1;
    core_busy[1]  = 1'b1;
    core_req[1]   = second_req;
    core_next[1]  = cycle + 1 + gap;
    core_first[1] = cycle + 1 + gap;
    drain(100);
  endtask

  // Fill the slice with entries of one ASID (and VMID 1 for guest entries)
  // over all sets, so every row a probe or a sweep reads holds something in
  // scope.
  task automatic populate(int count, bit guest);
    tlb_entry_t entry;
    promo_t     rec;
    int         core;
    for (int i = 0; i < count; i++) begin
      entry      = make_entry();
      entry.virt = guest;
      entry.vmid = vmid_t'(guest);
      entry.asid = asid_t'(1);
      entry.g    = 1'b0;
      entry      = settled_entry(entry);
      pool.push_back(entry);
      rec       = '0;
      rec.slice = slice_id_t'(SliceId);
      rec.kind  = PromoFill;
      rec.entry = entry;
      rec.epoch = tree_epoch;
      core      = i % NumCores;
      rec.core  = core_id_t'(core);
      if (prm_q[core].size() == 0) prm_since[core] = cycle;
      prm_q[core].push_back(rec);
      if (i % 16 == 15) drain(400);
    end
    drain(400);
  endtask

  task automatic send_scope(scope_t scope);
    while (group_open || flit_q.size() != 0) step();
    tree_epoch++;
    flit_q.push_back('{kind: FlitScope, leaf: '0, last: 1'b1, epoch: tree_epoch, scope: scope});
    group_open = 1'b1;
  endtask

  // address probes of entries that are present, at every page size
  task automatic probe_present();
    scope_t scope;
    for (int i = 0; i < 40; i++) begin
      tlb_entry_t entry;
      entry      = pool[$urandom_range(pool.size() - 1)];
      scope      = '0;
      scope.kind = ($urandom_range(1) == 0) ? ScopeAddr : ScopeAddrAsid;
      scope.vpn  = entry.vpn | (vpn_t'($urandom()) & ~level_mask(entry.level));
      scope.asid = entry.asid;
      send_scope(scope);
      step($urandom_range(2, 12));
    end
  endtask

  // Fills aimed just ahead of the sweep, so a fill writes a row in the
  // cycle after the sweep has read it. The sweep position is read from the
  // slice only to aim the stimulus.
  task automatic fills_ahead_of_sweep(int cycles_left);
    tlb_entry_t entry;
    promo_t     rec;
    int         bank;
    int         set;
    int         core;
    while (cycles_left > 0) begin
      bank = $urandom_range(Banks - 1);
      set  = ((int'(dut.u_filter.row_q[bank]) + $urandom_range(3, 8)) % Depth) * Banks + bank;
      entry       = make_entry();
      entry.level = Level4K;
      entry.virt  = 1'b0;
      entry.vmid  = '0;
      entry.asid  = asid_t'(2);
      entry.g     = 1'b0;
      entry.vpn[9:2] = 8'(set) ^ entry.vpn[17:10] ^ entry.vpn[25:18];
      entry     = settled_entry(entry);
      rec       = '0;
      rec.slice = slice_id_t'(SliceId);
      rec.kind  = PromoFill;
      rec.entry = entry;
      rec.epoch = tree_epoch;
      core      = $urandom_range(NumCores - 1);
      rec.core  = core_id_t'(core);
      if (prm_q[core].size() == 0) prm_since[core] = cycle;
      prm_q[core].push_back(rec);
      step(2);
      cycles_left -= 2;
    end
  endtask

  // A lookup of an entry and a scope that covers it, the scope arriving a
  // given number of cycles after the lookup is presented.
  task automatic lookup_then_scope(int delay);
    tlb_entry_t entry;
    scope_t     scope;
    drain(400);
    entry = pool[pool.size() - 1 - $urandom_range(99)];
    core_busy[0]          = 1'b1;
    core_req[0]           = make_lookup(0, core_shared[0]);
    core_req[0].vpn       = entry.vpn | (vpn_t'($urandom()) & ~level_mask(entry.level));
    core_req[0].ctx.virt  = entry.virt;
    core_req[0].ctx.asid  = entry.asid;
    core_req[0].ctx.vmid  = entry.vmid;
    core_shared[0]        = 1'b1;
    core_next[0]          = cycle + 1;
    core_first[0]         = cycle + 1;
    scope      = '0;
    scope.kind = ($urandom_range(1) == 0) ? ScopeAddr : ScopeAddrAsid;
    scope.virt = entry.virt;
    scope.vpn  = core_req[0].vpn;
    scope.asid = entry.asid;
    scope.vmid = entry.vmid;
    step(delay);
    send_scope(scope);
    drain(400);
  endtask

  // a second wide scope arriving while the first one's sweep runs
  task automatic sweep_then_scope(int delay);
    scope_t scope;
    scope      = '0;
    scope.kind = ScopeVmid;
    scope.virt = 1'b1;
    scope.vmid = vmid_t'(1);
    send_scope(scope);
    fills_ahead_of_sweep(delay);
    scope      = '0;
    scope.kind = ScopeAsid;
    scope.asid = asid_t'(1);
    send_scope(scope);
  endtask

  task automatic push_fill(tlb_entry_t entry, int core);
    promo_t rec;
    rec       = '0;
    rec.slice = slice_id_t'(SliceId);
    rec.kind  = PromoFill;
    rec.entry = entry;
    rec.epoch = tree_epoch;
    rec.core  = core_id_t'(core);
    if (prm_q[core].size() == 0) prm_since[core] = cycle;
    prm_q[core].push_back(rec);
  endtask

  task automatic push_lookup(int core, vpn_t vpn, tlb_ctx_t ctx, logic shared_ids);
    core_busy[core]         = 1'b1;
    core_req[core]          = '0;
    core_req[core].slice    = slice_id_t'(SliceId);
    core_req[core].core     = core_id_t'(core);
    core_req[core].miss     = miss_id_t'($urandom());
    core_req[core].vpn      = vpn;
    core_req[core].ctx      = ctx;
    core_req[core].ctx.core = core_id_t'(core);
    core_shared[core]       = shared_ids;
    core_next[core]         = cycle + 1;
    core_first[core]        = cycle + 1;
  endtask

  // A record that the slice has taken but not yet judged is in neither queue
  // that drain() watches.
  task automatic settle();
    drain(200);
    while (m_held) step();
    drain(200);
  endtask

  // ways of a set that the model holds with exactly this entry
  function automatic int model_copies(int set, tlb_entry_t entry);
    int copies;
    copies = 0;
    for (int w = 0; w < Ways; w++) begin
      if (m_valid[set][w] && m_entry[set][w] == entry) copies++;
    end
    return copies;
  endfunction

  // Two 1 GiB entries of one page that differ only in the core tag, or only
  // in the global bit, do not overlap, so a fill keeps both in one set. A
  // lookup with cluster-wide IDs (or with the ASID of the non-global one)
  // then matches both, and the slice must answer with exactly one of them.
  int double_rounds;

  task automatic double_1g(int rounds);
    tlb_entry_t first;
    tlb_entry_t second;
    tlb_ctx_t   ctx;
    int         set;
    for (int round = 0; round < rounds; round++) begin
      first       = make_entry();
      first.level = Level1G;
      first.vpn   = first.vpn & level_mask(Level1G);
      first.virt  = 1'b0;
      first.vmid  = '0;
      first.asid  = asid_t'(1);
      first.g     = 1'b0;
      first.core  = core_id_t'(round % NumCores);
      first       = settled_entry(first);
      second      = first;
      second.ppn  = ~first.ppn;
      if (round % 2 == 0) second.core = core_id_t'((round + 1) % NumCores);
      else                second.g    = 1'b1;
      push_fill(first, round % NumCores);
      push_fill(second, (round + 1) % NumCores);
      settle();

      set = set_1g_of(first.vpn);
      if (model_copies(set, first) != 1 || model_copies(set, second) != 1) begin
        fail($sformatf("round %0d: set %0d does not hold both 1 GiB entries", round, set));
        continue;
      end
      double_rounds++;

      // every core looks up a different 4 KiB page of the 1 GiB page
      ctx      = '0;
      ctx.asid = asid_t'(1);
      for (int c = 0; c < NumCores; c++) begin
        push_lookup(c, first.vpn | (vpn_t'($urandom()) & ~level_mask(Level1G)), ctx, 1'b1);
      end
      settle();
    end
  endtask

  // Two 4 KiB entries are placed where their 4 KiB set is the 2 MiB set of a
  // later fill whose page holds both. That fill overlaps both ways, takes
  // one and must clear the other.
  int dup_rounds;

  task automatic dup_clear(int rounds);
    tlb_entry_t big;
    tlb_entry_t low;
    tlb_entry_t high;
    tlb_ctx_t   ctx;
    set_idx_t   target;
    int         set;
    for (int round = 0; round < rounds; round++) begin
      do begin
        big       = make_entry();
        big.level = Level2M;
        big.vpn   = big.vpn & level_mask(Level2M);
        target    = set_idx_t'(set_2m_of(big.vpn)) ^ big.vpn[17:10] ^ big.vpn[25:18];
      end while (target[7] != big.vpn[9]);
      big.virt      = 1'b0;
      big.vmid      = '0;
      big.asid      = asid_t'(2);
      big.g         = 1'b0;
      big.core      = core_id_t'(round % NumCores);
      low           = big;
      low.level     = Level4K;
      low.vpn[8:0]  = {target[6:0], 2'(round)};
      low.ppn       = {$urandom(), $urandom()};
      high          = low;
      high.vpn[1:0] = low.vpn[1:0] ^ 2'b01;
      high.ppn      = ~low.ppn;
      big           = settled_entry(big);
      low           = settled_entry(low);
      high          = settled_entry(high);
      set = set_2m_of(big.vpn);
      if (set_4k_of(low.vpn) != set || set_4k_of(high.vpn) != set) begin
        $fatal(1, "round %0d: 4 KiB pages not placed in set %0d", round, set);
      end

      push_fill(low, 0);
      push_fill(high, 1);
      settle();
      if (model_copies(set, low) != 1 || model_copies(set, high) != 1) begin
        fail($sformatf("round %0d: set %0d does not hold both 4 KiB entries", round, set));
        continue;
      end

      push_fill(big, 2);
      settle();
      if (model_copies(set, big) != 1 || model_copies(set, low) + model_copies(set, high) != 0) begin
        fail($sformatf("round %0d: set %0d keeps an entry the 2 MiB fill overlaps", round, set));
        continue;
      end
      dup_rounds++;

      // both 4 KiB pages now translate through the 2 MiB entry
      ctx      = '0;
      ctx.asid = asid_t'(2);
      push_lookup(int'(big.core), low.vpn, ctx, 1'b0);
      settle();
      push_lookup(int'(big.core), high.vpn, ctx, 1'b0);
      settle();
    end
  endtask

  // one lookup, waited for until its answer
  task automatic lookup_answer(input int core, input vpn_t vpn, input tlb_ctx_t ctx,
                               output bit hit, output int answered);
    int start;
    start = cycle;
    push_lookup(core, vpn, ctx, 1'b0);
    while (last_answer_cycle[core] <= start) step();
    hit      = last_answer_hit[core];
    answered = last_answer_cycle[core];
  endtask

  function automatic int model_way(int set, tlb_entry_t entry);
    for (int w = 0; w < Ways; w++) begin
      if (m_valid[set][w] && m_entry[set][w] == entry) return w;
    end
    return -1;
  endfunction

  function automatic bit probed_set(vpn_t vpn, int set);
    return set == set_4k_of(vpn) || set == set_2m_of(vpn) || set == set_1g_of(vpn);
  endfunction

  // A guest entry of page size level whose VS-stage leaf is vs_level, at a
  // page of the leaf other than its base. A guest address scope at the
  // leaf's base or at another page of it must remove the entry, and answer
  // its lookups as misses from the cycle the scope is in the filter. Beside
  // it sit a host 4 KiB entry at the scope's page and a guest entry of
  // another VMID, which the scope must leave alone. The entry's set is kept
  // apart from the sets a probe at the scope's page would read, so only a
  // sweep can find it.
  int guest_rounds;
  int guest_filtered;
  int guest_edge_hits;
  int guest_edge_misses;

  task automatic guest_scope_round(level_e level, level_e vs_level, scope_kind_e kind,
                                   bit at_base, int lead);
    tlb_entry_t guest;
    tlb_entry_t other;
    tlb_entry_t host;
    scope_t     scope;
    tlb_ctx_t   guest_ctx;
    tlb_ctx_t   host_ctx;
    vpn_t       base;
    int         guest_set;
    int         host_set;
    int         other_set;
    int         guest_way;
    int         host_way;
    int         other_way;
    int         answered;
    int         misses;
    int         start;
    int         sent;
    bit         hit;

    do begin
      guest          = make_entry();
      guest.virt     = 1'b1;
      guest.vs_bare  = 1'b0;
      guest.level    = level;
      guest.vs_level = vs_level;
      guest.vmid     = vmid_t'(1);
      guest.asid     = asid_t'(1);
      guest.g        = 1'b0;
      guest.core     = core_id_t'(0);
      base           = guest.vpn & level_mask(vs_level);
      guest.vpn      = (guest.vpn & level_mask(level)) | vpn_t'(1 << ((level == Level4K) ? 0 : 9));
      guest.vpn      = base | (guest.vpn & ~level_mask(vs_level));
      guest          = settled_entry(guest);
      scope          = '0;
      scope.kind     = kind;
      scope.virt     = (kind != ScopeVmidAddr);
      scope.asid     = asid_t'(1);
      scope.vmid     = vmid_t'(1);
      scope.vpn      = base;
      if (!at_base) begin
        scope.vpn = base | (vpn_t'({$urandom(), $urandom()}) & ~level_mask(vs_level));
      end
      guest_set = home_set(guest);
    end while ((guest.vpn & level_mask(level)) == (scope.vpn & level_mask(level)) ||
               scope.vpn == base && !at_base || probed_set(scope.vpn, guest_set));

    other      = guest;
    other.vmid = vmid_t'(2);
    other.ppn  = ~guest.ppn;
    host       = guest;
    host.virt  = 1'b0;
    host.vmid  = '0;
    host.level = Level4K;
    host.vpn   = scope.vpn;
    host       = settled_entry(host);
    host_set   = home_set(host);
    other_set  = home_set(other);

    push_fill(guest, 0);
    push_fill(other, 1);
    push_fill(host, 2);
    settle();
    guest_way = model_way(guest_set, guest);
    other_way = model_way(other_set, other);
    host_way  = model_way(host_set, host);
    if (guest_way < 0 || other_way < 0 || host_way < 0) begin
      fail("guest scope round: an entry was not filled");
      return;
    end

    guest_ctx      = '0;
    guest_ctx.virt = 1'b1;
    guest_ctx.asid = asid_t'(1);
    guest_ctx.vmid = vmid_t'(1);
    host_ctx       = '0;
    host_ctx.asid  = asid_t'(1);
    lookup_answer(0, guest.vpn, guest_ctx, hit, answered);
    if (!hit) fail("guest entry missed before its scope");

    // The scope lands lead cycles after a lookup is presented, so over the
    // rounds it meets every stage of the lookup. An answer from two cycles
    // after the scope is taken on must be a miss, and an earlier one the
    // entry itself.
    push_lookup(0, guest.vpn, guest_ctx, 1'b0);
    start = cycle;
    step(lead);
    send_scope(scope);
    sent = cycle;
    while (last_answer_cycle[0] <= start) step();
    if (flit_q.size() == 0 && last_scope_cycle >= sent &&
        last_answer_cycle[0] >= last_scope_cycle + 2) begin
      if (last_answer_hit[0]) fail("guest lookup hit two cycles after its scope");
      else guest_edge_misses++;
    end else if (!last_answer_hit[0]) begin
      fail("guest lookup missed before its scope was in the filter");
    end else begin
      guest_edge_hits++;
    end

    // lookups of the guest page until the slot frees
    misses = 0;
    while (flit_q.size() != 0 || m_slot_valid[0] || m_slot_valid[1]) begin
      lookup_answer(0, guest.vpn | vpn_t'($urandom_range(511) & ~level_mask(level)), guest_ctx,
                    hit, answered);
      if (flit_q.size() == 0 && answered >= last_scope_cycle + 2) begin
        if (hit) fail($sformatf("guest lookup hit %0d cycles after its scope",
                                answered - last_scope_cycle));
        else misses++;
      end
    end
    settle();
    if (misses == 0) fail("no guest lookup answered while the scope was in the filter");

    if (dut.valid_q[guest_set][guest_way] !== 1'b0) begin
      fail($sformatf("guest entry of set %0d kept after scope %p", guest_set, scope));
    end
    if (dut.valid_q[host_set][host_way] !== 1'b1 || dut_entry(host_set, host_way) !== host) begin
      fail($sformatf("host entry of set %0d lost to guest scope %p", host_set, scope));
    end
    if (dut.valid_q[other_set][other_way] !== 1'b1 || dut_entry(other_set, other_way) !== other) begin
      fail($sformatf("guest entry of VMID 2 in set %0d lost to scope %p", other_set, scope));
    end
    lookup_answer(0, guest.vpn, guest_ctx, hit, answered);
    if (hit) fail("guest entry hit after its scope");
    lookup_answer(0, host.vpn, host_ctx, hit, answered);
    if (!hit) fail("host entry missed after a guest scope");
    guest_filtered += misses;
    guest_rounds++;
  endtask

  task automatic guest_scopes();
    scope_kind_e kinds[3] = '{ScopeAddr, ScopeAddrAsid, ScopeVmidAddr};
    int lead;
    lead = 0;
    for (int round = 0; round < 4; round++) begin
      foreach (kinds[k]) begin
        guest_scope_round(Level4K, Level2M, kinds[k], round % 2 == 0, lead % 8);
        guest_scope_round(Level2M, Level1G, kinds[k], round % 2 == 0, (lead + 3) % 8);
        lead++;
      end
    end
  endtask

  // A fill that finds its own entry in a full set must leave the set's
  // PLRU bits as a touch of that way would, computed here from the tree
  // rule. A touch record of the other half taken right after the fill must
  // land after it.
  int touch_rounds;

  task automatic fill_touch(int rounds);
    tlb_entry_t entries[Ways];
    tlb_entry_t rows_before[Ways];
    bit         valid_before[Ways];
    promo_t     rec;
    logic [2:0] expected;
    int         set;
    int         pick;
    int         way;
    int         copies;
    for (int round = 0; round < rounds; round++) begin
      set = hot_set[round % HotSets] ^ (round / HotSets);
      for (int i = 0; i < Ways; i++) begin
        entries[i]       = make_entry();
        entries[i].level = Level4K;
        entries[i].vpn[9:2] = 8'(set) ^ entries[i].vpn[17:10] ^ entries[i].vpn[25:18];
        entries[i]       = settled_entry(entries[i]);
        push_fill(entries[i], i % NumCores);
        settle();
      end
      pick = $urandom_range(Ways - 1);
      way  = model_way(set, entries[pick]);
      if (way < 0 || dut.valid_q[set] !== 4'hf) begin
        fail($sformatf("round %0d: set %0d not full with the new entries", round, set));
        continue;
      end
      for (int w = 0; w < Ways; w++) begin
        rows_before[w]  = dut_entry(set, w);
        valid_before[w] = dut.valid_q[set][w];
      end

      // the fill alone, or followed by a touch of a way in the other half
      expected = lru_touch(dut.plru_q[set], way);
      push_fill(entries[pick], round % NumCores);
      if (round % 2 == 1) begin
        while (prm_q[round % NumCores].size() != 0) step();
        rec       = '0;
        rec.slice = slice_id_t'(SliceId);
        rec.kind  = PromoTouch;
        rec.set   = set_idx_t'(set);
        rec.way   = way_t'(way ^ 2);
        rec.epoch = tree_epoch;
        rec.core  = core_id_t'((round + 1) % NumCores);
        prm_q[(round + 1) % NumCores].push_back(rec);
        prm_since[(round + 1) % NumCores] = cycle;
        expected = lru_touch(expected, way ^ 2);
      end
      settle();

      if (dut.plru_q[set] !== expected) begin
        fail($sformatf("round %0d: set %0d PLRU %b after the fill, a touch gives %b", round, set,
                       dut.plru_q[set], expected));
      end
      copies = 0;
      for (int w = 0; w < Ways; w++) begin
        if (dut.valid_q[set][w] && dut_entry(set, w) == entries[pick]) copies++;
        if (dut.valid_q[set][w] !== valid_before[w] || dut_entry(set, w) !== rows_before[w]) begin
          fail($sformatf("round %0d: set %0d way %0d changed by a fill of its own entry", round,
                         set, w));
        end
      end
      if (copies != 1) fail($sformatf("round %0d: %0d copies of the entry in set %0d", round, copies, set));
      touch_rounds++;
    end
  endtask

  // Four 4 KiB pages that differ only in VPN bits 1:0 share a 4 KiB set,
  // because the set hash skips the bits that pick one of four slices. A
  // cluster of one slice sends all four here, so the set must hold and
  // answer each with its own translation.
  int neighbour_rounds;

  task automatic neighbours(int rounds);
    localparam int Pages = 4;
    tlb_entry_t entries[Pages];
    tlb_ctx_t   ctx;
    bit         hit;
    int         answered;
    int         set;
    for (int round = 0; round < rounds; round++) begin
      entries[0]       = make_entry();
      entries[0].level = Level4K;
      entries[0].vpn   = {$urandom(), $urandom()};
      entries[0]       = settled_entry(entries[0]);
      set              = set_4k_of(entries[0].vpn);
      for (int i = 0; i < Pages; i++) begin
        entries[i]          = entries[0];
        entries[i].vpn[1:0] = 2'(i);
        entries[i].ppn      = {$urandom(), $urandom()};
        push_fill(entries[i], i % NumCores);
        settle();
      end
      for (int i = 0; i < Pages; i++) begin
        if (set_4k_of(entries[i].vpn) != set || model_way(set, entries[i]) < 0) begin
          fail($sformatf("round %0d: page %h is not held in set %0d", round, entries[i].vpn, set));
        end
      end
      for (int i = 0; i < Pages; i++) begin
        ctx      = '0;
        ctx.virt = entries[i].virt;
        ctx.asid = entries[i].asid;
        ctx.vmid = entries[i].vmid;
        lookup_answer(int'(entries[i].core), entries[i].vpn, ctx, hit, answered);
        if (!hit || last_answer_entry[entries[i].core].vpn !== entries[i].vpn ||
            last_answer_entry[entries[i].core].ppn !== entries[i].ppn) begin
          fail($sformatf("round %0d: page %h answered with %s", round, entries[i].vpn,
                         hit ? $sformatf("the PPN of page %h", last_answer_entry[entries[i].core].vpn)
                             : "a miss"));
        end
      end
      neighbour_rounds++;
    end
  endtask

  // One core looks up through long sweeps while the others stay idle. Each
  // idle core is admitted once before the active one, so every idle core
  // is ahead of it in the least recently admitted order. Random gaps
  // between lookups start them on both cycle parities.
  task automatic idle_rounds(int length);
    int core;
    for (int active = 0; active < NumCores; active++) begin
      for (int k = 1; k <= NumCores; k++) begin
        core              = (active + k) % NumCores;
        core_busy[core]   = 1'b1;
        core_req[core]    = make_lookup(core, core_shared[core]);
        core_next[core]   = cycle + 1;
        core_first[core]  = cycle + 1;
        settle();
      end

      for (int c = 0; c < NumCores; c++) core_quiet[c] = (c != active);
      auto_lookups = 1'b1;
      auto_scopes  = 1'b1;
      step(length);
      auto_lookups = 1'b0;
      auto_scopes  = 1'b0;
      settle();
    end
    for (int c = 0; c < NumCores; c++) core_quiet[c] = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 4000;
    lookup_pct        = 40;
    hit_pct           = 70;
    fill_pct          = 6;
    touch_pct         = 3;
    scope_pct         = 1;
    wide_pct          = 40;
    stale_pct         = 10;
    ack_ready_pct     = 70;
    hot_pct           = 60;
    pool_size         = 48;
    check_sweep_bound = 1'b0;
    check_window_bound = 1'b0;
    guest_sweeps      = 1'b0;
    auto_lookups      = 1'b1;
    auto_promos       = 1'b1;
    auto_scopes       = 1'b1;
    case (test_name)
      "basic": begin
        scope_pct = 0;
        stale_pct = 0;
        hot_pct   = 20;
      end
      "conflict": begin
        lookup_pct = 90;
        fill_pct   = 0;
        touch_pct  = 0;
        scope_pct  = 0;
        hot_pct    = 100;
      end
      "sweep": begin
        scope_pct         = 100;
        wide_pct          = 100;
        lookup_pct        = 100;
        fill_pct          = 4;
        touch_pct         = 2;
        check_sweep_bound = 1'b1;
        guest_sweeps      = $test$plusargs("GUEST_SWEEPS");
      end
      "sweep_idle": begin
        scope_pct          = 100;
        wide_pct           = 100;
        lookup_pct         = 40;
        fill_pct           = 0;
        touch_pct          = 0;
        check_window_bound = 1'b1;
      end
      "widen": begin
        scope_pct     = 100;
        wide_pct      = 50;
        ack_ready_pct = 100;
        fill_pct      = 10;
      end
      "scopes": begin
        fill_pct  = 30;
        touch_pct = 5;
        stale_pct = 0;
      end
      "double_1g", "dup_clear", "guest_scopes", "fill_touch", "neighbours": begin
        hot_pct = 0;
      end
      "stale": begin
        stale_pct = 60;
        fill_pct  = 15;
        touch_pct = 10;
      end
      default: ;
    endcase
    void'($value$plusargs("LOOKUP_PCT=%d", lookup_pct));
    void'($value$plusargs("SCOPE_PCT=%d", scope_pct));
    void'($value$plusargs("WIDE_PCT=%d", wide_pct));

    for (int i = 0; i < HotSets; i++) begin
      // hot sets come in pairs on one bank
      hot_set[i] = ((i / 2) * 37 % (Sets / Banks)) * Banks + (i / 2) % Banks;
      if (i % 2 == 1) hot_set[i] = (hot_set[i] + Banks * 5) % Sets;
    end

    ctrl      = '0;
    cycle     = 0;
    errors    = 0;
    double_rounds = 0;
    swept_starts  = '{0, 0};
    for (int c = 0; c < NumCores; c++) core_quiet[c] = 1'b0;
    dup_rounds    = 0;
    guest_rounds  = 0;
    guest_filtered = 0;
    guest_edge_hits = 0;
    guest_edge_misses = 0;
    touch_rounds  = 0;
    neighbour_rounds = 0;
    last_scope_cycle = -10;
    for (int c = 0; c < NumCores; c++) begin
      last_answer_hit[c]   = 1'b0;
      last_answer_cycle[c] = -1;
    end
    lk_valid  = '0;
    lk_req    = '0;
    prm_valid = '0;
    prm       = '0;
    inv_valid = 1'b0;
    inv_flit  = '0;
    ack_ready = 1'b0;
    rst_n     = 1'b0;
    max_latency = 0;

    auto_lookups = 1'b0;
    auto_promos  = 1'b0;
    auto_scopes  = 1'b0;
    do_reset(4);
    for (int i = 0; i < pool_size; i++) pool.push_back(make_entry());

    case (test_name)
      "dr03": begin
        // from reset, then after a sweep has cleared the set
        fills_to_one_set(hot_set[0]);
        fills_to_one_set(hot_set[1]);
        queue_group(1, 100);
        flit_q[0].scope.kind = ScopeAll;
        flit_q[0].scope.virt = 1'b0;
        drain(400);
        fills_to_one_set(hot_set[0]);
        fills_to_one_set(hot_set[0]);
      end
      "double_1g": double_1g(16);
      "guest_scopes": guest_scopes();
      "fill_touch": fill_touch(32);
      "neighbours": neighbours(16);
      "sweep_idle": idle_rounds(cycles / NumCores);
      "dup_clear": dup_clear(16);
      "scopes": begin
        hot_pct = 0;
        for (int round = 0; round < 4; round++) begin
          populate((round % 2 == 1) ? 900 : 400, round % 2 == 1);
          for (int i = 0; i < 32; i++) lookup_then_scope(i % 8);
          auto_lookups = 1'b1;
          auto_promos  = 1'b1;
          probe_present();
          sweep_then_scope($urandom_range(40, 70));
          auto_lookups = 1'b0;
          auto_promos  = 1'b0;
          drain(600);
        end
      end
      "sweep": begin
        if (guest_sweeps) populate(300, 1'b0);
        auto_lookups = 1'b1;
        auto_promos  = 1'b1;
        auto_scopes  = 1'b1;
        step(cycles);
      end
      "conflict": begin
        for (int i = 0; i < 40; i++) conflict_pair(i % 3);
        auto_lookups = 1'b1;
        step(cycles);
      end
      "reset": begin
        auto_lookups = 1'b1;
        auto_promos  = 1'b1;
        auto_scopes  = 1'b1;
        for (int round = 0; round < 4; round++) begin
          step(cycles / 8);
          // reset while a sweep runs
          while (group_open || flit_q.size() != 0) step();
          queue_group(2, 100);
          step($urandom_range(5, 60));
          do_reset($urandom_range(1, 3));
        end
        step(cycles / 2);
      end
      default: begin
        auto_lookups = 1'b1;
        auto_promos  = 1'b1;
        auto_scopes  = 1'b1;
        step(cycles);
      end
    endcase

    auto_lookups = 1'b0;
    auto_promos  = 1'b0;
    auto_scopes  = 1'b0;
    ack_ready_pct = 100;
    drain(1000);
    step(4);

    $display("lookups: %0d hits, %0d misses, %0d refusals; fills: %0d written, %0d dropped; %0d stale records dropped",
             hits_seen, misses_seen, refusals, fills_written, fills_dropped, stale_dropped);
    $display("filter: %0d slots freed, %0d widenings; latest answer %0d cycles after first presentation",
             slots_freed, widenings, max_latency);
    $write("latency histogram (cycles from first presentation: count):");
    foreach (latency_hist[l]) $write(" %0d:%0d", l, latency_hist[l]);
    $write("\n");
    if (hits_seen + misses_seen == 0 && test_name != "dr03" && test_name != "fill_touch") begin
      fail("no lookup answered");
    end
    if (test_name == "scopes" && slots_freed < 60) fail("too few scopes applied");
    if (test_name == "conflict" && !(latency_hist.exists(7))) fail("no lookup paid a conflict");
    if (test_name == "dr03" && fills_written < 24) fail("back-to-back fills missing");
    if (test_name == "widen" && widenings == 0) fail("no slot widened");
    if (test_name == "stale" && stale_dropped == 0) fail("no stale record seen");
    if (test_name == "double_1g" && double_rounds < 16) fail("too few double 1 GiB matches set up");
    if (test_name == "dup_clear" && dup_rounds < 16) fail("too few overlapping fills set up");
    if (test_name == "guest_scopes" && guest_rounds < 24) fail("too few guest scope rounds");
    if (test_name == "guest_scopes") begin
      $display("guest scopes: %0d rounds, %0d lookups answered as misses under a scope",
               guest_rounds, guest_filtered);
      $display("guest scopes: lookups met by their scope: %0d hits, %0d misses", guest_edge_hits,
               guest_edge_misses);
    end
    if (test_name == "guest_scopes" && (guest_edge_hits == 0 || guest_edge_misses == 0)) begin
      fail("guest scopes never met a lookup on both sides of the filter");
    end
    if (test_name == "fill_touch" && touch_rounds < 32) fail("too few fills of a present entry");
    if (test_name == "neighbours" && neighbour_rounds < 16) fail("too few rounds of neighbouring pages");
    if (guest_sweeps && hits_seen == 0) fail("no hit during the sweeps");
    if (test_name == "sweep_idle") begin
      $display("lookups started in a sweep: %0d on even cycles, %0d on odd", swept_starts[0],
               swept_starts[1]);
    end
    if (test_name == "sweep_idle" && (swept_starts[0] < 50 || swept_starts[1] < 50)) begin
      fail($sformatf("lookups started in a sweep: %0d on even cycles, %0d on odd",
                     swept_starts[0], swept_starts[1]));
    end
    if (m_acks_due != 0) fail("acknowledgment missing at the end");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    #10000000;
    $fatal(1, "simulation time limit");
  end

endmodule
