// Unit testbench of the L1 TLB and the shadow buffer, wired as in a core
module tb_l1_shadow;
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;

  parameter int unsigned ItlbEntries   = 48;
  parameter int unsigned DtlbEntries   = 64;
  parameter int unsigned ShadowEntries = 16;
  parameter int unsigned Cycles        = 20000;

  localparam int unsigned CoreId   = 1;
  localparam int unsigned Slices   = ReleaseCfg.NumSlices;
  localparam int unsigned MaxL1    = (ItlbEntries > DtlbEntries) ? ItlbEntries : DtlbEntries;
  localparam int unsigned Watchdog = Cycles + 5000;

  localparam int OwnerNone    = 0;
  localparam int OwnerSpec    = 1;
  localparam int OwnerRetired = 2;
  localparam int OwnerDone    = 3;

  localparam int UnitItlb   = 0;
  localparam int UnitDtlb   = 1;
  localparam int UnitShadow = 2;

  // ---------------------------------------------------------------------------
  // Clock, reset, stimulus signals
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  logic        lk_valid;
  vpn_t        lk_vpn;
  tlb_ctx_t    lk_ctx;
  logic        lk_shared;
  access_e     lk_access;
  priv_e       lk_priv;
  logic        lk_sum;
  logic        lk_mxr;
  logic        lk_gmxr;
  rob_idx_t    lk_rob;
  slice_id_t   lk_slice;
  rob_idx_t    retire_ptr;
  logic        squash_valid;
  rob_idx_t    squash_idx;
  logic        ins_valid;
  shadow_ins_t ins;
  epoch_t      epoch;
  logic        inv_valid;
  scope_t      inv_scope;
  epoch_t      inv_epoch;
  logic        prm_ready;
  logic        wc_ready;

  logic        itlb_match;
  logic        dtlb_match;
  logic        itlb_hit;
  logic        itlb_perm_ok;
  tlb_entry_t  itlb_entry;
  logic        dtlb_hit;
  logic        dtlb_perm_ok;
  tlb_entry_t  dtlb_entry;
  logic        shadow_hit;
  logic        shadow_perm_ok;
  tlb_entry_t  shadow_entry;
  logic        itlb_ins_valid;
  tlb_entry_t  itlb_ins_entry;
  logic        dtlb_ins_valid;
  tlb_entry_t  dtlb_ins_entry;
  logic        prm_valid;
  promo_t      prm;
  logic        wc_valid;
  wc_fill_t    wc_fill;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  gdt_l1_tlb #(
    .Entries(ItlbEntries)
  ) u_itlb (
    .clk_i          (clk),
    .rst_ni         (rst_ni),
    .lookup_valid_i (lk_valid && is_fetch(lk_access)),
    .lookup_vpn_i   (lk_vpn),
    .lookup_ctx_i   (lk_ctx),
    .lookup_shared_i(lk_shared),
    .lookup_access_i(lk_access),
    .lookup_priv_i  (lk_priv),
    .lookup_sum_i   (lk_sum),
    .lookup_mxr_i   (lk_mxr),
    .lookup_gmxr_i  (lk_gmxr),
    .match_o        (itlb_match),
    .hit_o          (itlb_hit),
    .hit_perm_ok_o  (itlb_perm_ok),
    .hit_entry_o    (itlb_entry),
    .inv_valid_i    (inv_valid),
    .inv_scope_i    (inv_scope),
    .insert_valid_i (itlb_ins_valid),
    .insert_entry_i (itlb_ins_entry)
  );

  gdt_l1_tlb #(
    .Entries(DtlbEntries)
  ) u_dtlb (
    .clk_i          (clk),
    .rst_ni         (rst_ni),
    .lookup_valid_i (lk_valid && !is_fetch(lk_access)),
    .lookup_vpn_i   (lk_vpn),
    .lookup_ctx_i   (lk_ctx),
    .lookup_shared_i(lk_shared),
    .lookup_access_i(lk_access),
    .lookup_priv_i  (lk_priv),
    .lookup_sum_i   (lk_sum),
    .lookup_mxr_i   (lk_mxr),
    .lookup_gmxr_i  (lk_gmxr),
    .match_o        (dtlb_match),
    .hit_o          (dtlb_hit),
    .hit_perm_ok_o  (dtlb_perm_ok),
    .hit_entry_o    (dtlb_entry),
    .inv_valid_i    (inv_valid),
    .inv_scope_i    (inv_scope),
    .insert_valid_i (dtlb_ins_valid),
    .insert_entry_i (dtlb_ins_entry)
  );

  gdt_shadow_buffer #(
    .Entries(ShadowEntries),
    .CoreId (CoreId)
  ) u_shadow (
    .clk_i           (clk),
    .rst_ni          (rst_ni),
    .lookup_valid_i  (lk_valid),
    .lookup_vpn_i    (lk_vpn),
    .lookup_ctx_i    (lk_ctx),
    .lookup_shared_i (lk_shared),
    .lookup_access_i (lk_access),
    .lookup_priv_i   (lk_priv),
    .lookup_sum_i    (lk_sum),
    .lookup_mxr_i    (lk_mxr),
    .lookup_gmxr_i   (lk_gmxr),
    .lookup_rob_i    (lk_rob),
    .lookup_slice_i   (lk_slice),
    .lookup_l1_match_i(itlb_match || dtlb_match),
    .hit_o           (shadow_hit),
    .hit_perm_ok_o   (shadow_perm_ok),
    .hit_entry_o     (shadow_entry),
    .retire_ptr_i    (retire_ptr),
    .squash_valid_i  (squash_valid),
    .squash_idx_i    (squash_idx),
    .ins_valid_i     (ins_valid),
    .ins_i           (ins),
    .epoch_i         (epoch),
    .inv_valid_i     (inv_valid),
    .inv_scope_i     (inv_scope),
    .inv_epoch_i     (inv_epoch),
    .itlb_ins_valid_o(itlb_ins_valid),
    .itlb_ins_entry_o(itlb_ins_entry),
    .dtlb_ins_valid_o(dtlb_ins_valid),
    .dtlb_ins_entry_o(dtlb_ins_entry),
    .prm_valid_o     (prm_valid),
    .prm_ready_i     (prm_ready),
    .prm_o           (prm),
    .wc_fill_valid_o (wc_valid),
    .wc_fill_ready_i (wc_ready),
    .wc_fill_o       (wc_fill)
  );

  // the epoch a core keeps
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni)        epoch <= '0;
    else if (inv_valid) epoch <= inv_epoch;
  end

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  bit         m_l1_valid [2][MaxL1];
  tlb_entry_t m_l1_entry [2][MaxL1];
  int         m_l1_rr    [2];
  int         m_l1_size  [2];

  bit         m_exp_hit   [3];
  bit         m_exp_perm  [3];
  tlb_entry_t m_exp_entry [3];

  bit         m_sv      [ShadowEntries];
  tlb_entry_t m_se      [ShadowEntries];
  epoch_t     m_sep     [ShadowEntries];
  int         m_own     [2][ShadowEntries];
  rob_idx_t   m_own_rob [2][ShadowEntries];
  bit         m_sdone   [ShadowEntries];
  bit         m_swalk   [ShadowEntries];
  slice_id_t  m_sslice  [ShadowEntries];       // source slice
  set_idx_t   m_sset    [ShadowEntries];
  way_t       m_sway    [ShadowEntries];
  int         m_q_l1    [2][$];
  int         m_q_slice [$];
  bit         m_prm_valid;
  promo_t     m_prm;
  bit         m_sfv     [ShadowEntries][WalkFills];
  wc_entry_t  m_sfill   [ShadowEntries][WalkFills];
  int         m_q_fill  [$];
  bit         m_wc_valid;
  wc_fill_t   m_wc;
  rob_idx_t   m_prev_ptr;
  bit         m_stage_valid [2];
  tlb_entry_t m_stage_entry [2];

  // what the last model step decided, for directed checks
  bit         m_ins_done;
  int         m_ins_slot;
  bit         m_l1_ins_done [2];
  int         m_l1_ins_slot [2];

  int errors;
  int cycle;

  // event counts of the random test
  int n_victim;
  int n_refused;
  int n_rr;
  int n_same_slot;
  int n_fill_sent;
  int n_fill_clean;
  int n_touch;
  int n_turned;
  int n_gated;

  function automatic bit owner_retired(int state);
    return (state == OwnerRetired) || (state == OwnerDone);
  endfunction

  function automatic bit owner_live(int state);
    return (state == OwnerSpec) || (state == OwnerRetired);
  endfunction

  function automatic void model_reset();
    m_l1_size = '{ItlbEntries, DtlbEntries};
    for (int l = 0; l < 2; l++) begin
      m_l1_rr[l]       = 0;
      m_stage_valid[l] = 1'b0;
      for (int i = 0; i < MaxL1; i++) m_l1_valid[l][i] = 1'b0;
      m_q_l1[l].delete();
    end
    for (int u = 0; u < 3; u++) m_exp_hit[u] = 1'b0;
    for (int i = 0; i < ShadowEntries; i++) begin
      m_sv[i]     = 1'b0;
      m_own[0][i] = OwnerNone;
      m_own[1][i] = OwnerNone;
      m_sdone[i]  = 1'b0;
      for (int k = 0; k < WalkFills; k++) m_sfv[i][k] = 1'b0;
    end
    m_q_slice.delete();
    m_q_fill.delete();
    m_prm_valid = 1'b0;
    m_wc_valid  = 1'b0;
    m_prev_ptr  = retire_ptr;
  endfunction

  typedef struct {
    int slot;
    int age;
  } push_t;

  // A fence drops a walk-cache fill when it names the fill's context and, for
  // an address scope, an address under the fill's table. G-stage and GPA
  // fills belong to their VMID's G-stage and see only full, VMID and GPA
  // scopes.
  function automatic bit ref_fill_in_scope(scope_t scope, wc_entry_t fill);
    bit   stage_vs;
    bit   under;
    bit   ctx_ok;
    vpn_t low;
    stage_vs = fill.kind == WcVs;
    low      = vpn_t'((64'd1 << (9 * int'(fill.level))) - 1);
    under    = (scope.vpn & ~low) == (fill.page & ~low);
    ctx_ok   = (fill.virt == scope.virt) && (!scope.virt || fill.vmid == scope.vmid);
    if (scope.kind == ScopeAll) return !scope.virt || fill.virt || !stage_vs;
    if (scope.kind == ScopeVmid) return (fill.virt || !stage_vs) && fill.vmid == scope.vmid;
    if (scope.kind == ScopeGpa)
      return (fill.virt || !stage_vs) && fill.vmid == scope.vmid && (stage_vs || under);
    if (!stage_vs) return 1'b0;
    case (scope.kind)
      ScopeAsid:     return ctx_ok && !fill.g && fill.asid == scope.asid;
      ScopeAddr:     return ctx_ok && under;
      ScopeAddrAsid: return ctx_ok && under && !fill.g && fill.asid == scope.asid;
      ScopeVmidAddr: return fill.virt && fill.vmid == scope.vmid && under;
      default:       return 1'b1;
    endcase
  endfunction

  function automatic bit any_fill(int slot);
    for (int k = 0; k < WalkFills; k++) if (m_sfv[slot][k]) return 1'b1;
    return 1'b0;
  endfunction

  // One clock of the L1s and the shadow buffer, from the inputs of this cycle
  function automatic void model_step();
    rob_idx_t   ptr;
    bit         fetch;
    bit         next_hit   [3];
    bit         next_perm  [3];
    tlb_entry_t next_entry [3];
    bit         smatch     [ShadowEntries];
    bit         sinv       [ShadowEntries];
    int         own_old    [2][ShadowEntries];
    bit         sv_old     [ShadowEntries];
    bit         sdone_old  [ShadowEntries];
    int         head_l1    [2];
    int         head_slice;
    bit         l1_ins_valid [2];
    tlb_entry_t l1_ins_entry [2];
    bit         prm_load;
    promo_t     prm_next;
    int         head_fill;
    int         fill_pick;
    bit         fill_load;
    wc_fill_t   fill_next;
    bit         fclean   [ShadowEntries][WalkFills];
    int         hit_slot [3];
    bit         own_l1_hit;
    // insert decision
    int         ins_own    [2];
    bit         ins_ok;
    int         ins_slot;
    int         ins_age;
    int         victim;
    int         victim_age;
    push_t      pushes     [4][$];

    ptr   = retire_ptr;
    fetch = is_fetch(lk_access);

    // T+1 compare on the state of this cycle
    for (int u = 0; u < 3; u++) begin
      hit_slot[u]   = -1;
      next_hit[u]   = 1'b0;
      next_perm[u]  = 1'b0;
      next_entry[u] = '0;
    end
    for (int l = 0; l < 2; l++) begin
      if (lk_valid && (fetch == (l == UnitItlb))) begin
        for (int i = 0; i < m_l1_size[l]; i++) begin
          if (!next_hit[l] && m_l1_valid[l][i] &&
              !(inv_valid && scope_match(inv_scope, m_l1_entry[l][i])) &&
              entry_match(m_l1_entry[l][i], lk_vpn, lk_ctx, lk_shared) &&
              ref_usable(m_l1_entry[l][i], lk_access, lk_gmxr)) begin
            next_hit[l]   = 1'b1;
            hit_slot[l]   = i;
            next_entry[l] = m_l1_entry[l][i];
            next_perm[l]  = m_l1_entry[l][i].vs_bare ||
                            perm_ok(m_l1_entry[l][i].perm, lk_access, lk_priv, lk_sum, lk_mxr);
          end
        end
      end
    end
    // The L1 of the access tells in T+1 whether any entry was usable.
    if (itlb_match !== next_hit[UnitItlb])
      fail($sformatf("ITLB match %b, model %b", itlb_match, next_hit[UnitItlb]));
    if (dtlb_match !== next_hit[UnitDtlb])
      fail($sformatf("DTLB match %b, model %b", dtlb_match, next_hit[UnitDtlb]));
    own_l1_hit = next_hit[fetch ? UnitItlb : UnitDtlb];

    // A shadow entry matches only a lookup whose own page selects its source
    // slice.
    for (int i = 0; i < ShadowEntries; i++) begin
      bit same_page;
      sinv[i]   = m_sv[i] && inv_valid && scope_match(inv_scope, m_se[i]);
      same_page = lk_valid && m_sv[i] && entry_match(m_se[i], lk_vpn, lk_ctx, lk_shared) &&
                  ref_usable(m_se[i], lk_access, lk_gmxr);
      smatch[i] = same_page && (m_sslice[i] == lk_slice);
      n_turned += same_page && !smatch[i];
      if (smatch[i] && !sinv[i] && !next_hit[UnitShadow]) begin
        next_hit[UnitShadow]   = 1'b1;
        hit_slot[UnitShadow]   = i;
        next_entry[UnitShadow] = m_se[i];
        next_perm[UnitShadow]  = m_se[i].vs_bare ||
                                 perm_ok(m_se[i].perm, lk_access, lk_priv, lk_sum, lk_mxr);
      end
      sv_old[i]     = m_sv[i];
      sdone_old[i]  = m_sdone[i];
      for (int k = 0; k < WalkFills; k++) begin
        fclean[i][k] = m_sv[i] && m_sfv[i][k] && inv_valid &&
                       ref_fill_in_scope(inv_scope, m_sfill[i][k]);
      end
      own_old[0][i] = m_own[0][i];
      own_old[1][i] = m_own[1][i];
    end

    // insert decision, on owners after this cycle's retirement
    ins_own[0] = ins.itlb_owner_valid ? OwnerSpec : OwnerNone;
    ins_own[1] = ins.dtlb_owner_valid ? OwnerSpec : OwnerNone;
    for (int o = 0; o < 2; o++) begin
      rob_idx_t rob;
      rob = (o == 0) ? ins.itlb_owner : ins.dtlb_owner;
      if (ins_own[o] == OwnerSpec && rob_retired(rob, ptr)) ins_own[o] = OwnerRetired;
      else if (ins_own[o] == OwnerSpec && squash_valid && rob_squashed(rob, squash_idx, ptr))
        ins_own[o] = OwnerNone;
    end
    ins_age = 1000;
    if (owner_retired(ins_own[0]) || owner_retired(ins_own[1])) ins_age = -1;
    else begin
      if (ins_own[0] == OwnerSpec) ins_age = rob_age(ins.itlb_owner, ptr);
      if (ins_own[1] == OwnerSpec && rob_age(ins.dtlb_owner, ptr) < ins_age)
        ins_age = rob_age(ins.dtlb_owner, ptr);
    end
    victim     = -1;
    victim_age = -1;
    ins_slot   = -1;
    for (int i = 0; i < ShadowEntries; i++) begin
      if (!m_sv[i] && ins_slot < 0) ins_slot = i;
    end
    for (int i = 0; i < ShadowEntries; i++) begin
      int  state [2];
      int  age;
      bit  any_spec;
      bit  any_ret;
      age      = 1000;
      any_spec = 1'b0;
      any_ret  = 1'b0;
      for (int o = 0; o < 2; o++) begin
        state[o] = m_own[o][i];
        if (state[o] == OwnerSpec && rob_retired(m_own_rob[o][i], ptr)) state[o] = OwnerRetired;
        if (state[o] == OwnerSpec) begin
          any_spec = 1'b1;
          if (rob_age(m_own_rob[o][i], ptr) < age) age = rob_age(m_own_rob[o][i], ptr);
        end
        if (owner_retired(state[o])) any_ret = 1'b1;
      end
      if (m_sv[i] && any_spec && !any_ret && age > victim_age) begin
        victim     = i;
        victim_age = age;
      end
    end
    ins_ok = ins_valid && (owner_live(ins_own[0]) || owner_live(ins_own[1])) &&
             !epoch_stale(ins.epoch, epoch) && !(inv_valid && scope_match(inv_scope, ins.entry));
    if (ins_slot < 0) begin
      ins_slot = victim;
      n_refused += ins_ok && !((victim >= 0) && (victim_age > ins_age));
      ins_ok   = ins_ok && (victim >= 0) && (victim_age > ins_age);
      n_victim += ins_ok;
    end
    n_same_slot += ins_ok && (ins_slot == hit_slot[UnitShadow]);

    // promotion heads of this cycle
    head_l1[0] = (m_q_l1[0].size() != 0) ? m_q_l1[0][0] : -1;
    head_l1[1] = (m_q_l1[1].size() != 0) ? m_q_l1[1][0] : -1;
    head_slice = (m_q_slice.size() != 0) ? m_q_slice[0] : -1;
    // The L1s write what was staged in the last cycle, and the heads of this
    // cycle are staged unless a fence cleans them now.
    for (int l = 0; l < 2; l++) begin
      l1_ins_valid[l]     = m_stage_valid[l];
      l1_ins_entry[l]     = m_stage_entry[l];
      m_stage_valid[l]    = (head_l1[l] >= 0) && !sinv[head_l1[l]];
      m_stage_entry[l]    = (head_l1[l] >= 0) ? m_se[head_l1[l]] : '0;
    end
    prm_load = (head_slice >= 0) && !sinv[head_slice] && (!m_prm_valid || prm_ready);
    prm_next = '0;
    // A record goes to the source slice, as a fill for a walk and as a touch
    // for an L2 hit.
    if (head_slice >= 0) begin
      prm_next.slice = m_sslice[head_slice];
      prm_next.core  = core_id_t'(CoreId);
      prm_next.kind  = m_swalk[head_slice] ? PromoFill : PromoTouch;
      prm_next.entry = m_se[head_slice];
      prm_next.set   = m_sset[head_slice];
      prm_next.way   = m_sway[head_slice];
      prm_next.epoch = inv_valid ? inv_epoch : m_sep[head_slice];
    end

    // walk-cache fill of this cycle: the head entry's lowest fill
    head_fill = (m_q_fill.size() != 0) ? m_q_fill[0] : -1;
    fill_pick = -1;
    fill_next = '0;
    if (head_fill >= 0) begin
      for (int k = WalkFills - 1; k >= 0; k--) if (m_sfv[head_fill][k]) fill_pick = k;
      fill_next.entry = m_sfill[head_fill][fill_pick];
      fill_next.epoch = inv_valid ? inv_epoch : m_sep[head_fill];
    end
    fill_load = (head_fill >= 0) && !sinv[head_fill] && !fclean[head_fill][fill_pick] &&
                (!m_wc_valid || wc_ready);

    // shadow entries: retire, claim, squash, promote, clean, free
    for (int i = 0; i < ShadowEntries; i++) begin
      if (m_sv[i]) begin
        for (int o = 0; o < 2; o++) begin
          if (m_own[o][i] == OwnerSpec && rob_retired(m_own_rob[o][i], ptr))
            m_own[o][i] = OwnerRetired;
          // an access whose own L1 hits takes no owner
          if (smatch[i] && (fetch == (o == 0)) &&
              (m_own[o][i] == OwnerNone ||
               (m_own[o][i] == OwnerSpec && rob_older(lk_rob, m_own_rob[o][i], ptr)))) begin
            n_gated += own_l1_hit;
            if (!own_l1_hit) begin
              m_own[o][i]     = OwnerSpec;
              m_own_rob[o][i] = lk_rob;
            end
          end
          if (squash_valid && m_own[o][i] == OwnerSpec &&
              rob_squashed(m_own_rob[o][i], squash_idx, ptr))
            m_own[o][i] = OwnerNone;
          if (head_l1[o] == i) m_own[o][i] = OwnerDone;
        end
        if (head_slice == i && prm_load) m_sdone[i] = 1'b1;
        for (int k = 0; k < WalkFills; k++) begin
          n_fill_clean += fclean[i][k];
          if (fclean[i][k]) m_sfv[i][k] = 1'b0;
        end
        n_fill_sent += (head_fill == i) && fill_load;
        if (head_fill == i && fill_load) m_sfv[i][fill_pick] = 1'b0;
        if (sinv[i]) m_sv[i] = 1'b0;
        // a head stays one more cycle, until its staged L1 insert is written
        if (!(owner_live(m_own[0][i]) || owner_live(m_own[1][i]) ||
              head_l1[0] == i || head_l1[1] == i ||
              ((!m_sdone[i] || any_fill(i)) &&
               (owner_retired(m_own[0][i]) || owner_retired(m_own[1][i])))))
          m_sv[i] = 1'b0;
        if (!m_sv[i]) for (int k = 0; k < WalkFills; k++) m_sfv[i][k] = 1'b0;
        if (inv_valid) m_sep[i] = inv_epoch;
      end
    end

    m_ins_done = ins_ok;
    m_ins_slot = ins_slot;
    if (ins_ok) begin
      m_sv[ins_slot]         = 1'b1;
      m_se[ins_slot]         = ins.entry;
      m_sep[ins_slot]        = inv_valid ? inv_epoch : epoch;
      m_own[0][ins_slot]     = ins_own[0];
      m_own[1][ins_slot]     = ins_own[1];
      m_own_rob[0][ins_slot] = ins.itlb_owner;
      m_own_rob[1][ins_slot] = ins.dtlb_owner;
      m_sdone[ins_slot]      = 1'b0;
      m_swalk[ins_slot]      = ins.from_walk;
      m_sslice[ins_slot]     = ins.slice;
      m_sset[ins_slot]       = ins.set;
      m_sway[ins_slot]       = ins.way;
      for (int k = 0; k < WalkFills; k++) begin
        m_sfill[ins_slot][k] = ins.fills.entry[k];
        m_sfv[ins_slot][k]   = ins.fills.valid[k] &&
                               !(inv_valid && ref_fill_in_scope(inv_scope, ins.fills.entry[k]));
      end
      sv_old[ins_slot]       = 1'b0;
    end

    // promotion queues in retire order; same-cycle pushes by ROB age
    for (int l = 0; l < 2; l++) begin
      int keep [$];
      for (int k = 0; k < m_q_l1[l].size(); k++) begin
        if (m_sv[m_q_l1[l][k]] && m_own[l][m_q_l1[l][k]] == OwnerRetired)
          keep.push_back(m_q_l1[l][k]);
      end
      m_q_l1[l] = keep;
    end
    begin
      int keep [$];
      foreach (m_q_slice[k]) begin
        if (m_sv[m_q_slice[k]] && !m_sdone[m_q_slice[k]]) keep.push_back(m_q_slice[k]);
      end
      m_q_slice = keep;
    end
    begin
      int keep [$];
      foreach (m_q_fill[k]) begin
        if (m_sv[m_q_fill[k]] && any_fill(m_q_fill[k])) keep.push_back(m_q_fill[k]);
      end
      m_q_fill = keep;
    end
    for (int i = 0; i < ShadowEntries; i++) begin
      if (m_sv[i]) begin
        bit was_slice;
        for (int o = 0; o < 2; o++) begin
          if (m_own[o][i] == OwnerRetired && !(sv_old[i] && own_old[o][i] == OwnerRetired))
            pushes[o].push_back('{slot: i, age: rob_age(m_own_rob[o][i], m_prev_ptr)});
        end
        was_slice = sv_old[i] && !sdone_old[i] &&
                    (owner_retired(own_old[0][i]) || owner_retired(own_old[1][i]));
        if (!m_sdone[i] && !was_slice &&
            (owner_retired(m_own[0][i]) || owner_retired(m_own[1][i]))) begin
          int age;
          // the record takes the place of the older retired owner
          age = 1000;
          for (int o = 1; o >= 0; o--) begin
            if (owner_retired(m_own[o][i]) && rob_age(m_own_rob[o][i], m_prev_ptr) < age) begin
              age = rob_age(m_own_rob[o][i], m_prev_ptr);
            end
          end
          pushes[2].push_back('{slot: i, age: age});
          if (any_fill(i)) pushes[3].push_back('{slot: i, age: age});
        end
      end
    end
    for (int s = 0; s < 4; s++) begin
      pushes[s].sort with (item.age * 64 + item.slot);
      for (int k = 0; k < pushes[s].size(); k++) begin
        if (s < 2)       m_q_l1[s].push_back(pushes[s][k].slot);
        else if (s == 2) m_q_slice.push_back(pushes[s][k].slot);
        else             m_q_fill.push_back(pushes[s][k].slot);
      end
    end

    // slice record register
    if (prm_load) begin
      n_touch    += prm_next.kind == PromoTouch;
      m_prm_valid = 1'b1;
      m_prm       = prm_next;
    end else if (prm_ready) begin
      m_prm_valid = 1'b0;
    end
    if (fill_load) begin
      m_wc_valid = 1'b1;
      m_wc       = fill_next;
    end else if (wc_ready) begin
      m_wc_valid = 1'b0;
    end

    // L1s: fence, then promotion with duplicate replacement
    for (int l = 0; l < 2; l++) begin
      bit clear [MaxL1];
      int target;
      int first_overlap;
      int first_free;
      first_overlap       = -1;
      first_free          = -1;
      m_l1_ins_done[l]    = 1'b0;
      for (int i = 0; i < m_l1_size[l]; i++) begin
        clear[i] = m_l1_valid[l][i] && inv_valid && scope_match(inv_scope, m_l1_entry[l][i]);
        if (m_l1_valid[l][i] && entry_overlap(m_l1_entry[l][i], l1_ins_entry[l]) &&
            first_overlap < 0)
          first_overlap = i;
        if (!m_l1_valid[l][i] && first_free < 0) first_free = i;
      end
      if (l1_ins_valid[l] && !(inv_valid && scope_match(inv_scope, l1_ins_entry[l]))) begin
        for (int i = 0; i < m_l1_size[l]; i++) begin
          if (m_l1_valid[l][i] && entry_overlap(m_l1_entry[l][i], l1_ins_entry[l])) clear[i] = 1;
        end
        if (first_overlap >= 0)   target = first_overlap;
        else if (first_free >= 0) target = first_free;
        else begin
          n_rr++;
          target     = m_l1_rr[l];
          m_l1_rr[l] = (m_l1_rr[l] + 1) % m_l1_size[l];
        end
        for (int i = 0; i < m_l1_size[l]; i++) if (clear[i]) m_l1_valid[l][i] = 1'b0;
        m_l1_valid[l][target] = 1'b1;
        m_l1_entry[l][target] = l1_ins_entry[l];
        m_l1_ins_done[l]      = 1'b1;
        n_same_slot          += (target == hit_slot[l]);
        m_l1_ins_slot[l]      = target;
      end else begin
        for (int i = 0; i < m_l1_size[l]; i++) if (clear[i]) m_l1_valid[l][i] = 1'b0;
      end
    end

    m_exp_hit   = next_hit;
    m_exp_perm  = next_perm;
    m_exp_entry = next_entry;
    m_prev_ptr  = ptr;
  endfunction

  // ---------------------------------------------------------------------------
  // Comparison
  // ---------------------------------------------------------------------------
  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic void check_hit(int unit, logic hit, logic perm, tlb_entry_t entry);
    string name;
    name = (unit == UnitItlb) ? "ITLB" : (unit == UnitDtlb) ? "DTLB" : "shadow";
    if (hit !== m_exp_hit[unit]) begin
      fail($sformatf("%s hit %b, model %b", name, hit, m_exp_hit[unit]));
    end else if (hit) begin
      if (entry !== m_exp_entry[unit])
        fail($sformatf("%s entry %h, model %h", name, entry, m_exp_entry[unit]));
      if (perm !== m_exp_perm[unit])
        fail($sformatf("%s permission %b, model %b", name, perm, m_exp_perm[unit]));
    end
  endfunction

  function automatic void check_outputs();
    check_hit(UnitItlb, itlb_hit, itlb_perm_ok, itlb_entry);
    check_hit(UnitDtlb, dtlb_hit, dtlb_perm_ok, dtlb_entry);
    check_hit(UnitShadow, shadow_hit, shadow_perm_ok, shadow_entry);
    if (itlb_ins_valid !== m_stage_valid[0])
      fail($sformatf("ITLB promotion %b, model %b", itlb_ins_valid, m_stage_valid[0]));
    else if (itlb_ins_valid && itlb_ins_entry !== m_stage_entry[0])
      fail("ITLB promotion entry differs");
    if (dtlb_ins_valid !== m_stage_valid[1])
      fail($sformatf("DTLB promotion %b, model %b", dtlb_ins_valid, m_stage_valid[1]));
    else if (dtlb_ins_valid && dtlb_ins_entry !== m_stage_entry[1])
      fail("DTLB promotion entry differs");
    if (prm_valid !== m_prm_valid)
      fail($sformatf("prm_valid %b, model %b", prm_valid, m_prm_valid));
    else if (prm_valid && prm !== m_prm) fail($sformatf("prm %h, model %h", prm, m_prm));
    if (wc_valid !== m_wc_valid)
      fail($sformatf("walk-cache fill valid %b, model %b", wc_valid, m_wc_valid));
    else if (wc_valid && wc_fill !== m_wc)
      fail($sformatf("walk-cache fill %h, model %h", wc_fill, m_wc));
  endfunction

  function automatic void check_state();
    for (int i = 0; i < ItlbEntries; i++) begin
      if (u_itlb.valid_q[i] !== m_l1_valid[0][i]) fail($sformatf("ITLB valid[%0d]", i));
      else if (m_l1_valid[0][i] && u_itlb.entry_q[i] !== m_l1_entry[0][i])
        fail($sformatf("ITLB entry[%0d]", i));
    end
    for (int i = 0; i < DtlbEntries; i++) begin
      if (u_dtlb.valid_q[i] !== m_l1_valid[1][i]) fail($sformatf("DTLB valid[%0d]", i));
      else if (m_l1_valid[1][i] && u_dtlb.entry_q[i] !== m_l1_entry[1][i])
        fail($sformatf("DTLB entry[%0d]", i));
    end
    if (u_itlb.rr_ptr_q !== m_l1_rr[0]) fail("ITLB replacement pointer");
    if (u_dtlb.rr_ptr_q !== m_l1_rr[1]) fail("DTLB replacement pointer");
    for (int i = 0; i < ShadowEntries; i++) begin
      if (u_shadow.valid_q[i] !== m_sv[i]) begin
        fail($sformatf("shadow valid[%0d] %b, model %b", i, u_shadow.valid_q[i], m_sv[i]));
      end else if (m_sv[i]) begin
        if (u_shadow.entry_q[i] !== m_se[i]) fail($sformatf("shadow entry[%0d]", i));
        if (u_shadow.epoch_q[i] !== m_sep[i]) fail($sformatf("shadow epoch[%0d]", i));
        for (int k = 0; k < WalkFills; k++) begin
          if (u_shadow.fill_valid_q[i][k] !== m_sfv[i][k])
            fail($sformatf("shadow fill valid[%0d][%0d] %b, model %b", i, k,
                           u_shadow.fill_valid_q[i][k], m_sfv[i][k]));
          else if (m_sfv[i][k] && u_shadow.fill_entry_q[i][k] !== m_sfill[i][k])
            fail($sformatf("shadow fill[%0d][%0d]", i, k));
        end
        if (int'(u_shadow.itlb_owner_q[i].state) != m_own[0][i] ||
            (m_own[0][i] != OwnerNone && u_shadow.itlb_owner_q[i].rob !== m_own_rob[0][i]))
          fail($sformatf("shadow ITLB owner[%0d] %0d/%0d, model %0d/%0d", i,
                         u_shadow.itlb_owner_q[i].state, u_shadow.itlb_owner_q[i].rob,
                         m_own[0][i], m_own_rob[0][i]));
        if (int'(u_shadow.dtlb_owner_q[i].state) != m_own[1][i] ||
            (m_own[1][i] != OwnerNone && u_shadow.dtlb_owner_q[i].rob !== m_own_rob[1][i]))
          fail($sformatf("shadow DTLB owner[%0d] %0d/%0d, model %0d/%0d", i,
                         u_shadow.dtlb_owner_q[i].state, u_shadow.dtlb_owner_q[i].rob,
                         m_own[1][i], m_own_rob[1][i]));
        if (u_shadow.source_slice_q[i] !== m_sslice[i])
          fail($sformatf("shadow source slice[%0d] %0d, model %0d", i,
                         u_shadow.source_slice_q[i], m_sslice[i]));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle driver
  // ---------------------------------------------------------------------------
  function automatic void idle_inputs();
    lk_valid     = 1'b0;
    lk_vpn       = '0;
    lk_ctx       = '0;
    lk_ctx.core  = core_id_t'(CoreId);
    lk_shared    = 1'b0;
    lk_access    = AccLoad;
    lk_priv      = PrivS;
    lk_sum       = 1'b0;
    lk_mxr       = 1'b0;
    lk_gmxr      = 1'b0;
    lk_rob       = '0;
    lk_slice     = '0;
    squash_valid = 1'b0;
    squash_idx   = '0;
    ins_valid    = 1'b0;
    ins          = '0;
    inv_valid    = 1'b0;
    inv_scope    = '0;
    inv_epoch    = epoch + 1'b1;
    prm_ready    = 1'b1;
    wc_ready     = 1'b1;
  endfunction

  // At each rising edge the outputs of the ending cycle are compared and the
  // model takes the same inputs as the design. The state is compared at the
  // falling edge.
  bit running = 1'b0;

  always @(posedge clk) begin
    if (running) begin
      check_outputs();
      model_step();
    end
  end

  always @(negedge clk) begin
    if (running) check_state();
  end

  // Tests set the inputs of a cycle and call step, which ends the cycle.
  task automatic step();
    @(posedge clk);
    #1;
    idle_inputs();
    cycle++;
    if (cycle > Watchdog) $fatal(1, "watchdog: test did not finish");
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  vpn_t     pool [8];
  rob_idx_t head;     // next ROB index to hand out
  bit       wide;     // many pages, so the release sizes fill up

  function automatic void make_pool();
    vpn_t region;
    region  = vpn_t'({$urandom, $urandom}) & level_mask(Level1G);
    for (int k = 0; k < 4; k++) pool[k] = region | vpn_t'(k * 3 + 1);
    pool[4] = region | vpn_t'(9'h1ff) | vpn_t'(1 << 9);
    pool[5] = region | vpn_t'(5) | vpn_t'(1 << 9);
    pool[6] = (region ^ vpn_t'(1 << 18)) | vpn_t'(7);
    pool[7] = (region ^ vpn_t'(1 << 18)) | vpn_t'(8) | vpn_t'(3 << 9);
  endfunction

  // A hit needs A, D for a write, and for a guest entry the G-stage leaf's
  // R, W or X as the access needs it (X also for HLVX, and R or X under
  // mstatus.MXR for loads).
  function automatic bit ref_usable(tlb_entry_t entry, access_e access, logic gmxr);
    bit write;
    bit g_ok;
    write = access inside {AccStore, AccAmo, AccHsv};
    if (access inside {AccFetch, AccHlvx}) g_ok = entry.gperm.x;
    else if (write)                        g_ok = entry.gperm.w;
    else                                   g_ok = entry.gperm.r || (gmxr && entry.gperm.x);
    return entry.perm.a && (!write || entry.perm.d) && (!entry.virt || g_ok);
  endfunction

  function automatic tlb_entry_t make_entry(vpn_t vpn, level_e level, asid_t asid, logic g,
                                            logic virt, vmid_t vmid);
    tlb_entry_t entry;
    entry        = '0;
    entry.vpn    = vpn & level_mask(level);
    entry.level  = level;
    entry.vs_level = level;
    entry.virt   = virt;
    entry.asid   = asid;
    entry.vmid   = virt ? vmid : '0;
    entry.g      = g;
    entry.core   = core_id_t'(CoreId);
    entry.ppn    = ppn_t'({$urandom, $urandom});
    entry.perm   = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b0, a: 1'b1, d: 1'b1};
    entry.gperm  = 3'b111;
    return entry;
  endfunction

  function automatic vpn_t random_vpn();
    if (wide && $urandom_range(0, 1)) return fill_vpn($urandom_range(0, 150));
    return pool[$urandom_range(0, 7)];
  endfunction

  function automatic tlb_entry_t random_entry();
    tlb_entry_t entry;
    int         pick;
    level_e     level;
    pick  = $urandom_range(0, 9);
    level = (pick < 7) ? Level4K : (pick < 9) ? Level2M : Level1G;
    entry = make_entry(random_vpn(), level, asid_t'($urandom_range(1, 2)),
                       $urandom_range(0, 4) == 0, $urandom_range(0, 7) == 0,
                       vmid_t'($urandom_range(4, 5)));
    if ($urandom_range(0, 15) == 0) entry.core = core_id_t'(CoreId + 1);
    if (entry.virt) begin
      entry.gperm   = gperm_t'($urandom_range(0, 7));
      entry.vs_bare = $urandom_range(0, 3) == 0;
      // a guest page is the smaller of its two stages' leaves
      if (!entry.vs_bare) entry.vs_level = level_e'($urandom_range(int'(level), 2));
    end
    entry.perm = '{r: $urandom_range(0, 3) != 0, w: $urandom_range(0, 1), x: $urandom_range(0, 1),
                   u: $urandom_range(0, 1), a: $urandom_range(0, 9) != 0, d: $urandom_range(0, 1)};
    return entry;
  endfunction

  function automatic access_e random_access();
    case ($urandom_range(0, 7))
      0:       return AccFetch;
      1:       return AccStore;
      2:       return AccAmo;
      3:       return AccHlv;
      4:       return AccHsv;
      5:       return AccHlvx;
      default: return AccLoad;
    endcase
  endfunction

  // a live ROB index, handing out a new one now and then
  function automatic rob_idx_t live_rob();
    int live;
    live = int'(rob_age(head, retire_ptr));
    if (live == 0 || (live < 100 && $urandom_range(0, 2) == 0)) begin
      head = head + 1'b1;
      live++;
    end
    return retire_ptr + rob_idx_t'($urandom_range(0, live - 1));
  endfunction

  function automatic void drive_lookup(vpn_t vpn, tlb_ctx_t ctx, access_e access, rob_idx_t rob);
    lk_valid  = 1'b1;
    lk_vpn    = vpn;
    lk_ctx    = ctx;
    lk_access = access;
    lk_rob    = rob;
    lk_slice  = slice_hash(vpn, Slices);
  endfunction

  function automatic tlb_ctx_t make_ctx(asid_t asid, logic virt, vmid_t vmid);
    tlb_ctx_t ctx;
    ctx.virt = virt;
    ctx.asid = asid;
    ctx.vmid = virt ? vmid : '0;
    ctx.core = core_id_t'(CoreId);
    return ctx;
  endfunction

  function automatic void drive_insert(tlb_entry_t entry, logic itlb_valid, rob_idx_t itlb_rob,
                                       logic dtlb_valid, rob_idx_t dtlb_rob);
    ins_valid            = 1'b1;
    ins                  = '0;
    ins.entry            = entry;
    ins.itlb_owner_valid = itlb_valid;
    ins.itlb_owner       = itlb_rob;
    ins.dtlb_owner_valid = dtlb_valid;
    ins.dtlb_owner       = dtlb_rob;
    ins.from_walk        = $urandom_range(0, 1);
    ins.slice            = slice_hash(entry.vpn, Slices);
    ins.set              = set_idx_t'($urandom);
    ins.way              = way_t'($urandom);
    ins.epoch            = epoch;
  endfunction

  // Walk-cache fills of a walk result, in the context of its translation
  function automatic wc_entry_t make_fill(tlb_entry_t entry, wc_kind_e kind, int index);
    wc_entry_t fill;
    fill       = '0;
    fill.kind  = kind;
    fill.level = (kind == WcGpa) ? 2'($urandom_range(0, 2)) : 2'(index + 1);
    fill.page  = entry.vpn & ~vpn_t'((1 << (9 * (fill.level + 1))) - 1);
    fill.virt  = entry.virt || (kind != WcVs);
    fill.asid  = (kind == WcVs) ? entry.asid : '0;
    fill.vmid  = entry.vmid;
    fill.g     = (kind == WcVs) && entry.g;
    fill.core  = entry.core;
    fill.ppn   = ppn_t'({$urandom, $urandom});
    fill.gperm = (kind == WcVs) ? '0 : gperm_t'($urandom_range(0, 7));
    return fill;
  endfunction

  function automatic wc_fills_t random_fills(tlb_entry_t entry);
    wc_fills_t fills;
    fills = '0;
    for (int k = 0; k < WalkFills; k++) begin
      wc_kind_e kind;
      kind                = entry.virt ? wc_kind_e'($urandom_range(0, 2)) : WcVs;
      fills.valid[k]      = $urandom_range(0, 2) != 0;
      fills.entry[k]      = make_fill(entry, kind, k);
      if ($urandom_range(0, 3) == 0) fills.entry[k].g = !fills.entry[k].g;
    end
    return fills;
  endfunction

  function automatic void drive_inv(scope_kind_e kind, logic virt, vpn_t vpn, asid_t asid,
                                    vmid_t vmid);
    inv_valid       = 1'b1;
    inv_scope.kind  = kind;
    inv_scope.virt  = virt;
    inv_scope.vpn   = vpn;
    inv_scope.asid  = asid;
    inv_scope.vmid  = vmid;
    inv_epoch       = epoch + 1'b1;
  endfunction

  function automatic void retire_to(rob_idx_t ptr);
    retire_ptr = ptr;
    if (rob_retired(head, ptr)) head = ptr;
  endfunction

  // Promotes an entry into one L1: inserted with an owner that has already
  // retired, staged in the next cycle and written in the one after.
  task automatic promote(int l1, tlb_entry_t entry);
    drive_insert(entry, l1 == UnitItlb, retire_ptr - 1'b1, l1 == UnitDtlb, retire_ptr - 1'b1);
    step();
    step();
    step();
  endtask

  function automatic void expect_true(bit condition, string what);
    if (!condition) fail(what);
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
`include "tb_l1_shadow_tests.svh"

  initial begin
    string test;
    errors      = 0;
    cycle       = 0;
    n_victim    = 0;
    n_refused   = 0;
    n_rr        = 0;
    n_same_slot = 0;
    n_fill_sent = 0;
    n_fill_clean = 0;
    n_touch      = 0;
    n_turned     = 0;
    n_gated      = 0;
    retire_ptr = rob_idx_t'($urandom);
    head       = retire_ptr;
    idle_inputs();
    make_pool();
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    wide = $test$plusargs("WIDE");
    repeat (3) @(posedge clk);
    #1;
    rst_ni = 1'b1;
    model_reset();
    running = 1'b1;
    case (test)
      "pages":     test_pages();
      "contexts":  test_contexts();
      "inv_port":  test_inv_port();
      "dr01_l1":   test_dr01_l1();
      "dr01_shadow": test_dr01_shadow();
      "duplicate": test_duplicate();
      "dr02":      test_dr02();
      "full":      test_full_replace();
      "dr06":      test_dr06();
      "dr08":      test_dr08();
      "order":     test_order();
      "random":    test_random();
      "reset":     test_reset();
      "fills":     test_fills();
      "rv2":       test_rv2();
      "rv2_tie":   test_rv2_tie();
      "l1_gate":   test_l1_gate();
      "source_slice": test_source_slice();
      default:     $fatal(1, "unknown test %s", test);
    endcase
    repeat (4) step();
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
