// Fence harness of the core's arrays: the shadow buffer feeding both L1
// TLBs as in gdt_core_tlb, with free inserts, lookups, retires, squashes
// and scopes. One symbolic scope S with epoch E is followed. Every insert
// that S covers and that carries an epoch older than E is marked in the top
// PPN bit, and from the cycle after the leaf applies S no array may hold,
// answer or promote a marked translation, except as a slice record that
// still carries its old epoch. A promotion into an L1 is read where it
// leaves the shadow buffer's stage register.
module gdt_fence_arrays_fv
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter gdt_cfg_t Cfg = FormalCfg
) (
  input  logic        clk_i,
  input  logic        lookup_valid_i,
  input  logic [2:0]  lookup_page_i,
  input  access_e     lookup_access_i,
  input  logic [1:0]  lookup_ctx_i,
  input  logic [3:0]  lookup_offset_i,     // ROB index ahead of the retire pointer
  input  slice_id_t   lookup_slice_i,
  input  logic        lookup_l1_match_i,
  input  logic [1:0]  retire_step_i,
  input  logic        squash_valid_i,
  input  logic [3:0]  squash_offset_i,     // squash index minus (retire pointer - 1)
  input  logic        ins_valid_i,
  input  logic [2:0]  ins_page_i,
  input  level_e      ins_level_i,
  input  logic [2:0]  ins_tags_i,          // virt, asid[0] or vmid[0], g
  input  level_e      ins_vs_level_i,      // VS-stage leaf of a guest entry
  input  logic        ins_vs_bare_i,
  input  logic [1:0]  ins_ppn_i,
  input  perm_t       ins_perm_i,
  input  gperm_t      ins_gperm_i,
  input  logic        ins_itlb_valid_i,
  input  logic [3:0]  ins_itlb_offset_i,   // owner minus (retire pointer - RecentRetire)
  input  logic        ins_dtlb_valid_i,
  input  logic [3:0]  ins_dtlb_offset_i,
  input  logic        ins_from_walk_i,
  input  logic [4:0]  ins_epoch_offset_i,  // epoch minus (leaf epoch - 16)
  input  logic        inv_valid_i,
  input  scope_kind_e inv_kind_i,
  input  logic [2:0]  inv_page_i,
  input  logic [2:0]  inv_tags_i,          // virt, asid[0], vmid[0]
  input  logic        prm_ready_i,
  input  scope_kind_e fence_kind_i,        // symbolic scope S, constant after reset
  input  logic [2:0]  fence_page_i,
  input  logic [2:0]  fence_tags_i,
  input  epoch_t      fence_epoch_i        // symbolic epoch E, constant after reset
);

  localparam int unsigned Entries      = Cfg.ShadowEntries;
  localparam int unsigned RecentRetire = 4;
  localparam int unsigned EpochSpread  = 16;
  localparam int unsigned EpochLimit   = 100;
  localparam int unsigned Mark         = PpnWidth - 1;

  logic rst_ni;

`ifdef FORMAL
  initial rst_ni = 1'b0;
  always @(posedge clk_i) rst_ni <= 1'b1;
`else
  initial begin
    rst_ni = 1'b0;
    repeat (2) @(posedge clk_i);
    rst_ni <= 1'b1;
  end
`endif

  // ROB indices, as distances from the retire pointer
  rob_idx_t retire_q;
  rob_idx_t retire_ptr;
  rob_idx_t lookup_rob;
  rob_idx_t squash_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) retire_q <= '0;
    else         retire_q <= retire_ptr;
  end

  assign retire_ptr = rob_idx_t'(retire_q + retire_step_i);
  assign lookup_rob = rob_idx_t'(retire_ptr + lookup_offset_i);
  assign squash_idx = rob_idx_t'(retire_ptr - 1 + squash_offset_i);

  // Leaf epoch and the symbolic fence
  epoch_t epoch_q;
  epoch_t flit_epoch;
  logic   applied_q;
  scope_t fence_scope;
  scope_t inv_scope;

  function automatic scope_t make_scope(scope_kind_e kind, logic [2:0] page, logic [2:0] tags);
    scope_t scope;
    scope      = '0;
    scope.kind = kind;
    scope.vpn  = vpn_t'(page);
    scope.virt = tags[2];
    scope.asid = asid_t'(tags[1]);
    scope.vmid = vmid_t'(tags[0]);
    return scope;
  endfunction

  `include "gdt_fv_entry.svh"

  assign flit_epoch  = epoch_t'(epoch_q + 1);
  assign fence_scope = make_scope(fence_kind_i, fence_page_i, fence_tags_i);
  assign inv_scope   = (flit_epoch == fence_epoch_i) ? fence_scope :
                       make_scope(inv_kind_i, inv_page_i, inv_tags_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q   <= '0;
      applied_q <= 1'b0;
    end else if (inv_valid_i) begin
      epoch_q <= flit_epoch;
      if (flit_epoch == fence_epoch_i) applied_q <= 1'b1;
    end
  end

  // Inserts: narrowed entry, epoch near the leaf's, marked when S covers it
  // and its epoch is older than E
  epoch_t      ins_epoch;
  tlb_entry_t  ins_entry;
  shadow_ins_t ins;
  tlb_ctx_t    lookup_ctx;

  function automatic logic marked(tlb_entry_t entry);
    return entry.ppn[Mark];
  endfunction

  always_comb begin
    ins_epoch = epoch_t'(epoch_q - EpochSpread + ins_epoch_offset_i);

    ins_entry       = '0;
    ins_entry.vpn   = vpn_t'(ins_page_i) & level_mask(ins_level_i);
    ins_entry.level = ins_level_i;
    ins_entry.virt  = ins_tags_i[2];
    ins_entry.asid  = asid_t'(ins_tags_i[1]);
    ins_entry.vmid  = vmid_t'(ins_tags_i[1]);
    ins_entry.g     = ins_tags_i[0];
    ins_entry.ppn   = ppn_t'(ins_ppn_i);
    ins_entry.perm  = ins_perm_i;
    ins_entry.gperm = ins_gperm_i;
    ins_entry.vs_bare  = ins_tags_i[2] && ins_vs_bare_i;
    ins_entry.vs_level = vs_leaf_level(ins_level_i, ins_vs_level_i, ins_entry.virt,
                                       ins_entry.vs_bare);
    ins_entry.ppn[Mark] = scope_match(fence_scope, ins_entry) &&
                          epoch_stale(ins_epoch, fence_epoch_i);

    ins                  = '0;
    ins.entry            = ins_entry;
    ins.itlb_owner_valid = ins_itlb_valid_i;
    ins.itlb_owner       = rob_idx_t'(retire_ptr - RecentRetire + ins_itlb_offset_i);
    ins.dtlb_owner_valid = ins_dtlb_valid_i;
    ins.dtlb_owner       = rob_idx_t'(retire_ptr - RecentRetire + ins_dtlb_offset_i);
    ins.from_walk        = ins_from_walk_i;
    ins.epoch            = ins_epoch;

    lookup_ctx      = '0;
    lookup_ctx.virt = lookup_ctx_i[1];
    lookup_ctx.asid = asid_t'(lookup_ctx_i[0]);
    lookup_ctx.vmid = vmid_t'(lookup_ctx_i[0]);
  end

  // ---------------------------------------------------------------------------
  // Arrays, wired as in gdt_core_tlb
  // ---------------------------------------------------------------------------
  logic       lookup_fetch;
  logic       itlb_match;
  logic       dtlb_match;
  logic       itlb_hit;
  logic       itlb_perm_ok;
  tlb_entry_t itlb_entry;
  logic       dtlb_hit;
  logic       dtlb_perm_ok;
  tlb_entry_t dtlb_entry;
  logic       shadow_hit;
  logic       shadow_perm_ok;
  tlb_entry_t shadow_entry;
  logic       itlb_ins_valid;
  tlb_entry_t itlb_ins_entry;
  logic       dtlb_ins_valid;
  tlb_entry_t dtlb_ins_entry;
  logic       prm_valid;
  promo_t     prm;

  assign lookup_fetch = is_fetch(lookup_access_i);

  gdt_l1_tlb #(
    .Entries(Cfg.ItlbEntries)
  ) u_itlb (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lookup_valid_i (lookup_valid_i && lookup_fetch),
    .lookup_vpn_i   (vpn_t'(lookup_page_i)),
    .lookup_ctx_i   (lookup_ctx),
    .lookup_shared_i(1'b0),
    .lookup_access_i(lookup_access_i),
    .lookup_priv_i  (PrivS),
    .lookup_sum_i   (1'b0),
    .lookup_mxr_i   (1'b0),
    .lookup_gmxr_i  (1'b0),
    .match_o        (itlb_match),
    .hit_o          (itlb_hit),
    .hit_perm_ok_o  (itlb_perm_ok),
    .hit_entry_o    (itlb_entry),
    .inv_valid_i    (inv_valid_i),
    .inv_scope_i    (inv_scope),
    .insert_valid_i (itlb_ins_valid),
    .insert_entry_i (itlb_ins_entry)
  );

  gdt_l1_tlb #(
    .Entries(Cfg.DtlbEntries)
  ) u_dtlb (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lookup_valid_i (lookup_valid_i && !lookup_fetch),
    .lookup_vpn_i   (vpn_t'(lookup_page_i)),
    .lookup_ctx_i   (lookup_ctx),
    .lookup_shared_i(1'b0),
    .lookup_access_i(lookup_access_i),
    .lookup_priv_i  (PrivS),
    .lookup_sum_i   (1'b0),
    .lookup_mxr_i   (1'b0),
    .lookup_gmxr_i  (1'b0),
    .match_o        (dtlb_match),
    .hit_o          (dtlb_hit),
    .hit_perm_ok_o  (dtlb_perm_ok),
    .hit_entry_o    (dtlb_entry),
    .inv_valid_i    (inv_valid_i),
    .inv_scope_i    (inv_scope),
    .insert_valid_i (dtlb_ins_valid),
    .insert_entry_i (dtlb_ins_entry)
  );

  gdt_shadow_buffer #(
    .Entries(Entries),
    .CoreId (0)
  ) u_shadow (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .lookup_valid_i   (lookup_valid_i),
    .lookup_vpn_i     (vpn_t'(lookup_page_i)),
    .lookup_ctx_i     (lookup_ctx),
    .lookup_shared_i  (1'b0),
    .lookup_access_i  (lookup_access_i),
    .lookup_priv_i    (PrivS),
    .lookup_sum_i     (1'b0),
    .lookup_mxr_i     (1'b0),
    .lookup_gmxr_i    (1'b0),
    .lookup_rob_i     (lookup_rob),
    .lookup_slice_i   (lookup_slice_i),
    .lookup_l1_match_i(lookup_l1_match_i),
    .hit_o            (shadow_hit),
    .hit_perm_ok_o    (shadow_perm_ok),
    .hit_entry_o      (shadow_entry),
    .retire_ptr_i     (retire_ptr),
    .squash_valid_i   (squash_valid_i),
    .squash_idx_i     (squash_idx),
    .ins_valid_i      (ins_valid_i),
    .ins_i            (ins),
    .epoch_i          (epoch_q),
    .inv_valid_i      (inv_valid_i),
    .inv_scope_i      (inv_scope),
    .inv_epoch_i      (flit_epoch),
    .itlb_ins_valid_o (itlb_ins_valid),
    .itlb_ins_entry_o (itlb_ins_entry),
    .dtlb_ins_valid_o (dtlb_ins_valid),
    .dtlb_ins_entry_o (dtlb_ins_entry),
    .prm_valid_o      (prm_valid),
    .prm_ready_i      (prm_ready_i),
    .prm_o            (prm),
    .wc_fill_valid_o  (),
    .wc_fill_ready_i  (1'b1),
    .wc_fill_o        ()
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // S and E stay fixed, E lies within the window the design compares, and
  // the leaf goes at most EpochLimit scopes past E, so no epoch is compared
  // across more than 127 scopes. The retire pointer stays in one lap, as
  // in the shadow buffer harness.
  scope_kind_e fence_kind_q;
  logic [2:0]  fence_page_q;
  logic [2:0]  fence_tags_q;
  epoch_t      fence_epoch_q;

  always_ff @(posedge clk_i) begin
    fence_kind_q  <= fence_kind_i;
    fence_page_q  <= fence_page_i;
    fence_tags_q  <= fence_tags_i;
    fence_epoch_q <= fence_epoch_i;
  end

  f_fence_constant : assume property (@(posedge clk_i)
    !rst_ni || (fence_kind_i == fence_kind_q && fence_page_i == fence_page_q &&
                fence_tags_i == fence_tags_q && fence_epoch_i == fence_epoch_q));
  f_fence_epoch : assume property (@(posedge clk_i)
    fence_epoch_i != '0 && int'(fence_epoch_i) <= EpochLimit);
  f_epoch_limit : assume property (@(posedge clk_i)
    !rst_ni || !inv_valid_i || int'(flit_epoch) <= int'(fence_epoch_i) + EpochLimit);
  f_scope_kind : assume property (@(posedge clk_i)
    int'(inv_kind_i) <= int'(ScopeGpa) && int'(fence_kind_i) <= int'(ScopeGpa));
`ifdef FORMAL
  f_one_lap : assume property (@(posedge clk_i)
    !rst_ni || !retire_ptr[RobIdxWidth-1]);
`endif

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [Cfg.ItlbEntries-1:0] itlb_marked;
  logic [Cfg.DtlbEntries-1:0] dtlb_marked;
  logic [Entries-1:0]         shadow_marked;
  logic                       hit_marked;
  logic                       insert_marked;
  logic                       record_current;

  always_comb begin
    for (int i = 0; i < Cfg.ItlbEntries; i++) begin
      itlb_marked[i] = u_itlb.valid_q[i] && marked(u_itlb.entry_q[i]);
    end
    for (int i = 0; i < Cfg.DtlbEntries; i++) begin
      dtlb_marked[i] = u_dtlb.valid_q[i] && marked(u_dtlb.entry_q[i]);
    end
    for (int i = 0; i < Entries; i++) begin
      shadow_marked[i] = u_shadow.valid_q[i] && marked(u_shadow.entry_q[i]);
    end
    hit_marked     = (itlb_hit && marked(itlb_entry)) || (dtlb_hit && marked(dtlb_entry)) ||
                     (shadow_hit && marked(shadow_entry));
    insert_marked  = (itlb_ins_valid && marked(itlb_ins_entry)) ||
                     (dtlb_ins_valid && marked(dtlb_ins_entry));
    record_current = prm_valid && marked(prm.entry) && !epoch_stale(prm.epoch, fence_epoch_i);
  end

  // Helpers for induction: the leaf has applied S exactly when its epoch
  // has reached E, every valid shadow entry carries the leaf epoch, and a
  // marked entry is one that S covers.
  logic [Cfg.ItlbEntries-1:0] itlb_outside;
  logic [Cfg.DtlbEntries-1:0] dtlb_outside;
  logic [Entries-1:0]         shadow_outside;
  logic [Entries-1:0]         shadow_epoch_off;

  always_comb begin
    for (int i = 0; i < Cfg.ItlbEntries; i++) begin
      itlb_outside[i] = itlb_marked[i] && !scope_match(fence_scope, u_itlb.entry_q[i]);
    end
    for (int i = 0; i < Cfg.DtlbEntries; i++) begin
      dtlb_outside[i] = dtlb_marked[i] && !scope_match(fence_scope, u_dtlb.entry_q[i]);
    end
    for (int i = 0; i < Entries; i++) begin
      shadow_outside[i]   = shadow_marked[i] && !scope_match(fence_scope, u_shadow.entry_q[i]);
      shadow_epoch_off[i] = u_shadow.valid_q[i] && u_shadow.epoch_q[i] != epoch_q;
    end
  end

  f_applied_epoch : assert property (@(posedge clk_i)
    !rst_ni || (applied_q == (int'(epoch_q) >= int'(fence_epoch_i)) &&
                int'(epoch_q) <= int'(fence_epoch_i) + EpochLimit));
  f_marked_in_scope : assert property (@(posedge clk_i)
    !rst_ni || (itlb_outside == '0 && dtlb_outside == '0 && shadow_outside == '0));
  f_shadow_epoch : assert property (@(posedge clk_i)
    !rst_ni || shadow_epoch_off == '0);

  // From the cycle after S is applied: nothing held is marked
  f_l1_clean : assert property (@(posedge clk_i)
    !rst_ni || !applied_q || (itlb_marked == '0 && dtlb_marked == '0));
  f_shadow_clean : assert property (@(posedge clk_i)
    !rst_ni || !applied_q || shadow_marked == '0);

  // no marked hit leaves for the T+2 select, and no marked L1 insert
  f_hit_clean : assert property (@(posedge clk_i)
    !rst_ni || !applied_q || !hit_marked);
  f_insert_clean : assert property (@(posedge clk_i)
    !rst_ni || !applied_q || !insert_marked);

  // A slice record keeps an epoch older than E if it is marked, at any
  // time, so a slice that has applied S drops it
  f_record_stale : assert property (@(posedge clk_i)
    !rst_ni || !record_current);

`ifndef FORMAL
  a_held_clean : assert property (@(posedge clk_i) disable iff (!rst_ni)
    applied_q |-> itlb_marked == '0 && dtlb_marked == '0 && shadow_marked == '0);
  a_answers_clean : assert property (@(posedge clk_i) disable iff (!rst_ni)
    applied_q |-> !hit_marked && !insert_marked);
  a_record_stale : assert property (@(posedge clk_i) disable iff (!rst_ni)
    prm_valid && marked(prm.entry) |-> epoch_stale(prm.epoch, fence_epoch_i));
`endif

  // An entry that S reaches only through another page of its VS-stage leaf
  // is held when S is applied and gone in the next cycle
  logic                       apply_fence;
  logic [Cfg.ItlbEntries-1:0] itlb_wide_q;
  logic [Cfg.DtlbEntries-1:0] dtlb_wide_q;
  logic [Entries-1:0]         shadow_wide_q;

  assign apply_fence = inv_valid_i && flit_epoch == fence_epoch_i;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Cfg.ItlbEntries; i++) begin
      itlb_wide_q[i] <= apply_fence && itlb_marked[i] &&
                        beyond_own_page(fence_scope, u_itlb.entry_q[i]);
    end
    for (int i = 0; i < Cfg.DtlbEntries; i++) begin
      dtlb_wide_q[i] <= apply_fence && dtlb_marked[i] &&
                        beyond_own_page(fence_scope, u_dtlb.entry_q[i]);
    end
    for (int i = 0; i < Entries; i++) begin
      shadow_wide_q[i] <= apply_fence && shadow_marked[i] &&
                          beyond_own_page(fence_scope, u_shadow.entry_q[i]);
    end
  end

  c_wide_l1_removed : cover property (@(posedge clk_i)
    rst_ni && ((itlb_wide_q & ~u_itlb.valid_q) != '0 || (dtlb_wide_q & ~u_dtlb.valid_q) != '0));
  c_wide_shadow_removed : cover property (@(posedge clk_i)
    rst_ni && (shadow_wide_q & ~u_shadow.valid_q) != '0);

  c_marked_held : cover property (@(posedge clk_i)
    rst_ni && !applied_q && (itlb_marked != '0 || dtlb_marked != '0) && shadow_marked != '0);
  c_marked_hit_before : cover property (@(posedge clk_i)
    rst_ni && !applied_q && hit_marked && inv_valid_i && flit_epoch == fence_epoch_i);
  c_marked_record_after : cover property (@(posedge clk_i)
    rst_ni && applied_q && prm_valid && marked(prm.entry));

  // S meets a marked L1 promotion at its head and in the stage register
  c_marked_head_at_fence : cover property (@(posedge clk_i)
    rst_ni && !applied_q && inv_valid_i && flit_epoch == fence_epoch_i &&
    ((u_shadow.itlb_head & shadow_marked) != '0 || (u_shadow.dtlb_head & shadow_marked) != '0));
  c_marked_stage_at_fence : cover property (@(posedge clk_i)
    rst_ni && !applied_q && inv_valid_i && flit_epoch == fence_epoch_i && insert_marked);

endmodule

`ifndef FORMAL
// Random driver for the arrays harness in the simulator
module tb_fence_arrays_fv;
  import gdt_pkg::*;

  localparam int unsigned SimCycles = 20000;

  logic        clk;
  logic        lookup_valid;
  logic [2:0]  lookup_page;
  access_e     lookup_access;
  logic [1:0]  lookup_ctx;
  logic [3:0]  lookup_offset;
  slice_id_t   lookup_slice;
  logic        lookup_l1_match;
  logic [1:0]  retire_step;
  logic        squash_valid;
  logic [3:0]  squash_offset;
  logic        ins_valid;
  logic [2:0]  ins_page;
  level_e      ins_level;
  logic [2:0]  ins_tags;
  level_e      ins_vs_level;
  logic        ins_vs_bare;
  logic [1:0]  ins_ppn;
  perm_t       ins_perm;
  gperm_t      ins_gperm;
  logic        ins_itlb_valid;
  logic [3:0]  ins_itlb_offset;
  logic        ins_dtlb_valid;
  logic [3:0]  ins_dtlb_offset;
  logic        ins_from_walk;
  logic [4:0]  ins_epoch_offset;
  logic        inv_valid;
  scope_kind_e inv_kind;
  logic [2:0]  inv_page;
  logic [2:0]  inv_tags;
  logic        prm_ready;
  scope_kind_e fence_kind;
  logic [2:0]  fence_page;
  logic [2:0]  fence_tags;
  epoch_t      fence_epoch;

  gdt_fence_arrays_fv u_harness (
    .clk_i             (clk),
    .lookup_valid_i    (lookup_valid),
    .lookup_page_i     (lookup_page),
    .lookup_access_i   (lookup_access),
    .lookup_ctx_i      (lookup_ctx),
    .lookup_offset_i   (lookup_offset),
    .lookup_slice_i    (lookup_slice),
    .lookup_l1_match_i (lookup_l1_match),
    .retire_step_i     (retire_step),
    .squash_valid_i    (squash_valid),
    .squash_offset_i   (squash_offset),
    .ins_valid_i       (ins_valid),
    .ins_page_i        (ins_page),
    .ins_level_i       (ins_level),
    .ins_tags_i        (ins_tags),
    .ins_vs_level_i    (ins_vs_level),
    .ins_vs_bare_i     (ins_vs_bare),
    .ins_ppn_i         (ins_ppn),
    .ins_perm_i        (ins_perm),
    .ins_gperm_i       (ins_gperm),
    .ins_itlb_valid_i  (ins_itlb_valid),
    .ins_itlb_offset_i (ins_itlb_offset),
    .ins_dtlb_valid_i  (ins_dtlb_valid),
    .ins_dtlb_offset_i (ins_dtlb_offset),
    .ins_from_walk_i   (ins_from_walk),
    .ins_epoch_offset_i(ins_epoch_offset),
    .inv_valid_i       (inv_valid),
    .inv_kind_i        (inv_kind),
    .inv_page_i        (inv_page),
    .inv_tags_i        (inv_tags),
    .prm_ready_i       (prm_ready),
    .fence_kind_i      (fence_kind),
    .fence_page_i      (fence_page),
    .fence_tags_i      (fence_tags),
    .fence_epoch_i     (fence_epoch)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic logic chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  // Every insert of the harness comes from slice 0, and the L1 match is the
  // one the arrays give, as in the core.
  assign lookup_slice    = '0;
  assign lookup_l1_match = u_harness.itlb_match || u_harness.dtlb_match;

  int unsigned cycle;
  int unsigned marked_before;
  int unsigned meetings;
  int unsigned meet;

  // E arrives after a few hundred cycles, so marked entries have time to
  // spread through the arrays first
  always @(negedge clk) begin
    lookup_valid     = chance(60);
    lookup_page      = 3'($urandom);
    lookup_access    = chance(40) ? AccFetch : (chance(50) ? AccLoad : AccStore);
    lookup_ctx       = 2'($urandom);
    lookup_offset    = 4'($urandom);
    retire_step      = chance(30) ? 2'($urandom_range(3)) : 2'd0;
    squash_valid     = chance(3);
    squash_offset    = 4'($urandom);
    ins_valid        = chance(30);
    ins_page         = 3'($urandom);
    ins_level        = chance(70) ? Level4K : (chance(50) ? Level2M : Level1G);
    ins_tags         = 3'($urandom);
    ins_vs_level     = chance(50) ? Level2M : (chance(50) ? Level1G : ins_level);
    ins_vs_bare      = chance(10);
    ins_ppn          = 2'($urandom);
    ins_perm         = '{r: 1'b1, w: chance(50), x: chance(50), u: 1'b0, a: 1'b1, d: chance(70)};
    ins_gperm        = '{r: 1'b1, w: chance(70), x: chance(70)};
    ins_itlb_valid   = chance(50);
    ins_itlb_offset  = 4'($urandom);
    ins_dtlb_valid   = chance(60);
    ins_dtlb_offset  = 4'($urandom);
    ins_from_walk    = chance(50);
    ins_epoch_offset = chance(50) ? 5'd16 : 5'($urandom_range(31));
    inv_valid        = chance(1) &&
                       int'(u_harness.flit_epoch) <= int'(fence_epoch) + 100;
    inv_kind         = scope_kind_e'($urandom_range(int'(ScopeGpa)));
    inv_page         = 3'($urandom);
    inv_tags         = 3'($urandom);
    prm_ready        = chance(70);
  end

  // With +MEET=1, E waits for a lookup that hits a marked entry, with
  // +MEET=2 for a marked slice record, which is then held back across the
  // apply, and with +MEET=3 for a marked entry at the head of an L1
  // promotion. Lookups go to marked shadow entries while E waits.
  always @(negedge clk) begin
    #1;
    if (meet != 0 && u_harness.rst_ni && !u_harness.applied_q &&
        u_harness.flit_epoch == fence_epoch) begin
      if (meet == 1 && u_harness.shadow_marked != '0 && chance(70)) begin
        tlb_entry_t entry;
        bit         picked;
        picked = 0;
        for (int i = 0; i < $bits(u_harness.shadow_marked); i++) begin
          if (u_harness.shadow_marked[i] && (!picked || chance(50))) begin
            entry  = u_harness.u_shadow.entry_q[i];
            picked = 1;
          end
        end
        lookup_valid = 1'b1;
        lookup_page  = entry.vpn[2:0];
        lookup_ctx   = {entry.virt, entry.asid[0]};
        #1;
      end
      if (meet == 1) begin
        inv_valid = u_harness.hit_marked;
      end else if (meet == 3) begin
        inv_valid = ((u_harness.u_shadow.itlb_head | u_harness.u_shadow.dtlb_head) &
                     u_harness.shadow_marked) != '0;
      end else begin
        inv_valid = u_harness.prm_valid && u_harness.marked(u_harness.prm.entry);
        if (inv_valid) prm_ready = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (meet == 1 && u_harness.rst_ni && !u_harness.applied_q && u_harness.hit_marked &&
        u_harness.inv_valid_i && u_harness.flit_epoch == fence_epoch) begin
      meetings <= meetings + 1;
    end
    if (meet == 2 && u_harness.rst_ni && u_harness.applied_q && u_harness.prm_valid &&
        u_harness.marked(u_harness.prm.entry)) begin
      meetings <= meetings + 1;
    end
    if (meet == 3 && u_harness.rst_ni && !u_harness.applied_q && u_harness.inv_valid_i &&
        u_harness.flit_epoch == fence_epoch &&
        ((u_harness.u_shadow.itlb_head | u_harness.u_shadow.dtlb_head) &
         u_harness.shadow_marked) != '0) begin
      meetings <= meetings + 1;
    end
    if (u_harness.rst_ni && !u_harness.applied_q &&
        (u_harness.shadow_marked != '0 || u_harness.itlb_marked != '0 ||
         u_harness.dtlb_marked != '0)) begin
      marked_before <= marked_before + 1;
    end
  end

  initial begin
    cycle         = 0;
    marked_before = 0;
    meetings      = 0;
    fence_kind    = scope_kind_e'($urandom_range(int'(ScopeAddrAsid)));
    fence_page    = 3'($urandom);
    fence_tags    = 3'($urandom);
    fence_epoch   = epoch_t'($urandom_range(40, 20));
    if (!$value$plusargs("MEET=%d", meet)) meet = 0;
    wait (cycle == SimCycles);
    $display("fence epoch %0d kind %0d: %0d cycles with marked entries before it, leaf at %0d",
             fence_epoch, fence_kind, marked_before, u_harness.epoch_q);
    if (marked_before == 0) $error("no marked entry was ever held");
    if (!u_harness.applied_q) $error("the fence was never applied");
    if (meet != 0 && meetings == 0) $error("the fence met no marked hit or record");
    $display("TEST PASSED");
    $finish;
  end

endmodule
`endif
