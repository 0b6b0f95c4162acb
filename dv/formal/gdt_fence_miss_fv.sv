// Fence harness of the miss handler: free misses, slice answers five cycles
// after each admit, walk results for entries that asked, and scopes. One
// symbolic scope S with epoch E is followed. Slice answers and walk results
// that S covers and that carry an epoch older than E are marked in the top
// PPN bit. From the cycle after the leaf applies S, no refill answer may
// carry a marked translation, no miss entry may hold one, and a marked
// shadow insert must still carry its old epoch. A walk result from a 512 GiB
// leaf never becomes a shadow insert.
module gdt_fence_miss_fv
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter gdt_cfg_t    Cfg        = FormalCfg,
  parameter int unsigned EpochStart = 0      // leaf epoch after reset
) (
  input  logic        clk_i,
  input  logic        miss_valid_i,
  input  logic [2:0]  miss_page_i,
  input  access_e     miss_access_i,
  input  logic [1:0]  miss_ctx_i,          // virt, asid[0] and vmid[0]
  input  logic [2:0]  miss_offset_i,       // ROB index ahead of the retire pointer
  input  logic        retire_step_i,
  input  logic        squash_valid_i,
  input  logic [3:0]  squash_offset_i,     // squash index minus (retire pointer - 1)
  input  logic        fence_ack_valid_i,
  input  logic        slc_req_ready_i,
  input  logic        slc_hit_i,
  input  tlb_entry_t  slc_entry_i,
  input  logic [4:0]  slc_epoch_offset_i,  // epoch minus (leaf epoch - 16)
  input  logic        walk_req_ready_i,
  input  logic        walk_rsp_valid_i,
  input  logic [MaxMissEntries-1:0] walk_targets_i,
  input  logic        walk_dropped_i,
  input  logic        walk_fault_i,
  input  logic        walk_huge_i,         // from a 512 GiB leaf
  input  tlb_entry_t  walk_entry_i,
  input  logic [4:0]  walk_epoch_offset_i,
  input  logic        inv_valid_i,
  input  scope_kind_e inv_kind_i,
  input  logic [2:0]  inv_page_i,
  input  logic [2:0]  inv_tags_i,          // virt, asid[0], vmid[0]
  input  scope_kind_e fence_kind_i,        // symbolic scope S, constant after reset
  input  logic [2:0]  fence_page_i,
  input  logic [2:0]  fence_tags_i,
  input  epoch_t      fence_epoch_i        // symbolic epoch E, constant after reset
);

  localparam int unsigned Entries      = Cfg.MissEntries;
  localparam int unsigned SliceLatency = 5;
  localparam int unsigned EpochSpread  = 16;
  localparam int unsigned Mark         = PpnWidth - 1;
  localparam int unsigned Huge         = PpnWidth - 2;  // tags a 512 GiB leaf's translation

  `include "gdt_fv_reset.svh"

  // ROB indices, as distances from the retire pointer
  rob_idx_t retire_q;
  rob_idx_t retire_ptr;
  rob_idx_t miss_rob;
  rob_idx_t squash_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) retire_q <= '0;
    else         retire_q <= retire_ptr;
  end

  assign retire_ptr = rob_idx_t'(retire_q + retire_step_i);
  assign miss_rob   = rob_idx_t'(retire_ptr + miss_offset_i);
  assign squash_idx = rob_idx_t'(retire_ptr - 1 + squash_offset_i);

  // Leaf epoch and the symbolic fence
  `include "gdt_fv_fence.svh"
  `include "gdt_fv_entry.svh"

  scope_t inv_scope;
  logic   inv_apply;

  assign inv_apply = inv_valid_i;
  assign inv_scope = (flit_epoch == fence_epoch_i) ? fence_scope :
                     make_scope(inv_kind_i, inv_page_i, inv_tags_i);

  // Narrowed translations: eight pages, two contexts, small PPNs, a guest
  // VS-stage leaf of any size from the entry's own up, and the mark when S
  // covers the translation and its epoch is older than E
  function automatic tlb_entry_t narrow_entry(tlb_entry_t entry, epoch_t epoch,
                                              scope_t fence, epoch_t fence_epoch);
    tlb_entry_t result;
    result          = '0;
    result.level    = entry.level;
    result.vpn      = vpn_t'(entry.vpn[2:0]) & level_mask(entry.level);
    result.virt     = entry.virt;
    result.asid     = asid_t'(entry.asid[0]);
    result.vmid     = vmid_t'(entry.vmid[0]);
    result.g        = entry.g;
    result.ppn      = ppn_t'(entry.ppn[1:0]);
    result.perm     = entry.perm;
    result.gperm    = entry.gperm;
    result.vs_bare  = entry.vs_bare;
    result.vs_level = vs_leaf_level(entry.level, entry.vs_level, entry.virt, entry.vs_bare);
    result.ppn[Mark] = scope_match(fence, result) && epoch_stale(epoch, fence_epoch);
    return result;
  endfunction

  function automatic logic marked(tlb_entry_t entry);
    return entry.ppn[Mark];
  endfunction

  core_req_t  miss_req;
  tlb_ctx_t   miss_ctx;
  epoch_t     slc_epoch;
  epoch_t     walk_epoch;
  slice_rsp_t slc_rsp;
  walk_rsp_t  walk_rsp;
  logic       slc_req_valid;
  slice_req_t slc_req;
  logic       slc_rsp_valid;

  logic     [SliceLatency-1:0] admit_pipe_q;
  miss_id_t [SliceLatency-1:0] admit_miss_q;

  assign slc_rsp_valid = admit_pipe_q[SliceLatency-1];

  always_comb begin
    miss_req        = '0;
    miss_req.va[PageOffWidth+:3] = miss_page_i;
    miss_req.access = miss_access_i;
    miss_req.priv   = PrivS;
    miss_req.virt   = miss_ctx_i[1];
    miss_req.rob    = miss_rob;
    miss_req.spec   = 1'b1;

    miss_ctx        = '0;
    miss_ctx.virt   = miss_ctx_i[1];
    miss_ctx.asid   = asid_t'(miss_ctx_i[0]);
    miss_ctx.vmid   = miss_ctx_i[1] ? vmid_t'(miss_ctx_i[0]) : '0;

    slc_epoch  = epoch_t'(epoch_q - EpochSpread + slc_epoch_offset_i);
    walk_epoch = epoch_t'(epoch_q - EpochSpread + walk_epoch_offset_i);

    slc_rsp       = '0;
    slc_rsp.core  = '0;
    slc_rsp.miss  = admit_miss_q[SliceLatency-1];
    slc_rsp.hit   = slc_hit_i;
    slc_rsp.entry = narrow_entry(slc_entry_i, slc_epoch, fence_scope, fence_epoch_i);
    slc_rsp.epoch = slc_epoch;

    walk_rsp            = '0;
    walk_rsp.targets[0] = walk_targets_i;
    walk_rsp.dropped    = walk_dropped_i;
    walk_rsp.fault      = walk_fault_i;
    walk_rsp.cause      = walk_fault_i ? CauseLoadPage : CauseNone;
    walk_rsp.entry      = narrow_entry(walk_entry_i, walk_epoch, fence_scope, fence_epoch_i);
    walk_rsp.epoch      = walk_epoch;
    walk_rsp.huge_leaf  = walk_huge_i;
    walk_rsp.entry.ppn[Huge] = walk_huge_i;
  end

  // ---------------------------------------------------------------------------
  // Miss handler
  // ---------------------------------------------------------------------------
  logic                      room;
  logic                      room_head;
  logic                      hold;
  logic                      refill_valid;
  core_rsp_t                 refill;
  logic                      fence_ack_taken;
  logic                      shadow_ins_valid;
  shadow_ins_t               shadow_ins;
  logic                      walk_req_valid;
  walk_req_t                 walk_req;
  logic [MaxMissEntries-1:0] miss_live;
  logic [MaxMissEntries-1:0] miss_nonspec;

  // The core TLB registers each waiter's squash coverage from its port
  // squash. The squash inputs here are the registered ones, so the coverage
  // is found in the same cycle.
  rob_idx_t [Cfg.WaiterSlots-1:0] waiter_rob;
  logic     [Cfg.WaiterSlots-1:0] waiter_write;
  logic     [Cfg.WaiterSlots-1:0] waiter_squash;

  always_comb begin
    for (int unsigned w = 0; w < Cfg.WaiterSlots; w++) begin
      rob_idx_t distance;
      distance         = rob_idx_t'(waiter_rob[w] - squash_idx);
      waiter_squash[w] = squash_valid_i && ((rob_idx_t'(squash_idx + 1'b1) == retire_ptr) ||
                         ((distance != '0) && !distance[RobIdxWidth-1]));
    end
  end

  gdt_miss_handler #(
    .Cfg   (Cfg),
    .CoreId(0)
  ) u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ctrl_i            ('0),
    .csr_i             ('0),
    .miss_valid_i      (miss_valid_i),
    .miss_req_i        (miss_req),
    .miss_ctx_i        (miss_ctx),
    .miss_sum_i        (1'b0),
    .miss_mxr_i        (1'b0),
    .miss_gmxr_i       (1'b0),
    .inflight_i        (2'd0),
    .room_o            (room),
    .room_head_o       (room_head),
    .hold_o            (hold),
    .retire_ptr_i      (retire_ptr),
    .squash_valid_i    (squash_valid_i),
    .squash_idx_i      (squash_idx),
    .head_squash_i     (squash_valid_i && (rob_idx_t'(squash_idx + 1'b1) == retire_ptr)),
    .waiter_rob_o      (waiter_rob),
    .waiter_write_o    (waiter_write),
    .waiter_squash_i   (waiter_squash),
    .refill_valid_o    (refill_valid),
    .refill_o          (refill),
    .fence_ack_valid_i (fence_ack_valid_i),
    .fence_ack_rob_i   (retire_ptr),
    .fence_ack_taken_o (fence_ack_taken),
    .shadow_ins_valid_o(shadow_ins_valid),
    .shadow_ins_o      (shadow_ins),
    .slc_req_valid_o   (slc_req_valid),
    .slc_req_ready_i   (slc_req_ready_i),
    .slc_req_o         (slc_req),
    .slc_rsp_valid_i   (slc_rsp_valid),
    .slc_rsp_i         (slc_rsp),
    .walk_req_valid_o  (walk_req_valid),
    .walk_req_ready_i  (walk_req_ready_i),
    .walk_req_o        (walk_req),
    .walk_rsp_valid_i  (walk_rsp_valid_i),
    .walk_rsp_i        (walk_rsp),
    .miss_live_o       (miss_live),
    .miss_nonspec_o    (miss_nonspec),
    .epoch_i           (epoch_q),
    .inv_apply_i       (inv_apply),
    .inv_scope_i       (inv_scope)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // slice answers five cycles after each admit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_pipe_q <= '0;
      admit_miss_q <= '0;
    end else begin
      admit_pipe_q <= {admit_pipe_q[SliceLatency-2:0], slc_req_valid && slc_req_ready_i};
      admit_miss_q <= {admit_miss_q[SliceLatency-2:0], slc_req.miss};
    end
  end

  // walks asked for and not yet answered
  logic [MaxMissEntries-1:0] walk_asked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_asked_q <= '0;
    end else begin
      for (int e = 0; e < MaxMissEntries; e++) begin
        if (walk_req_valid && walk_req_ready_i && walk_req.miss == miss_id_t'(e)) begin
          walk_asked_q[e] <= 1'b1;
        end else if (walk_rsp_valid_i && walk_targets_i[e]) begin
          walk_asked_q[e] <= 1'b0;
        end
      end
    end
  end

  // A new miss has no other waiter with its ROB index, and the retire
  // pointer never passes a waiting request
  logic rob_taken;
  logic head_waits;

  always_comb begin
    rob_taken  = 1'b0;
    head_waits = 1'b0;
    for (int w = 0; w < Cfg.WaiterSlots; w++) begin
      if (u_dut.wt_live[w] && u_dut.wt_rob[w] == miss_rob) rob_taken = 1'b1;
      if (u_dut.wt_live[w] && u_dut.wt_rob[w] == retire_q) head_waits = 1'b1;
    end
  end

`ifdef FORMAL
  f_one_lap : assume property (@(posedge clk_i)
    !rst_ni || !retire_ptr[RobIdxWidth-1]);
`endif

  // Misses come only when the port could accept them, never covered by
  // this cycle's squash and never with a ROB index already waiting. The
  // walk port answers only entries that asked.
  f_miss_room : assume property (@(posedge clk_i)
    !rst_ni || !miss_valid_i || (room_head && (room || miss_rob == retire_ptr)));
  f_miss_live : assume property (@(posedge clk_i)
    !rst_ni || !miss_valid_i ||
    (!rob_taken && !(squash_valid_i && rob_squashed(miss_rob, squash_idx, retire_ptr))));
  f_retire_order : assume property (@(posedge clk_i)
    !rst_ni || !retire_step_i || !head_waits);
  f_miss_kind : assume property (@(posedge clk_i)
    !rst_ni || !is_fence(miss_access_i));
  f_walk_targets : assume property (@(posedge clk_i)
    !rst_ni || !walk_rsp_valid_i ||
    ((walk_targets_i & ~walk_asked_q) == '0 && walk_targets_i != '0));
  f_squash_window : assume property (@(posedge clk_i)
    !rst_ni || !squash_valid_i || int'(squash_offset_i) <= 8);

  // A slice hit and a walk translation match the key they answer, as every
  // slice and the walker guarantee.
  logic walk_key_ok;

  always_comb begin
    walk_key_ok = 1'b1;
    for (int e = 0; e < Entries; e++) begin
      if (walk_targets_i[e] && !entry_match(walk_rsp.entry, u_dut.ent_vpn[e], u_dut.ent_ctx[e],
                                            1'b0)) begin
        walk_key_ok = 1'b0;
      end
    end
  end

  f_slice_key : assume property (@(posedge clk_i)
    !rst_ni || !slc_rsp_valid || !slc_hit_i ||
    entry_match(slc_rsp.entry, u_dut.ent_vpn[slc_rsp.miss], u_dut.ent_ctx[slc_rsp.miss], 1'b0));
  f_walk_key : assume property (@(posedge clk_i)
    !rst_ni || !walk_rsp_valid_i || walk_dropped_i || walk_fault_i || walk_key_ok);

  // ---------------------------------------------------------------------------
  // Drop rule
  // ---------------------------------------------------------------------------
  // A scope covers a key when it removes some non-global entry of the key's
  // context in the key's 512 GiB region. Every page of this harness lies in
  // one region, so the scope's own page stands for that entry.
  function automatic logic key_covered(scope_t scope, vpn_t vpn, tlb_ctx_t ctx);
    tlb_entry_t probe;
    probe      = '0;
    probe.vpn  = scope.vpn;
    probe.virt = ctx.virt;
    probe.asid = ctx.asid;
    probe.vmid = ctx.vmid;
    return vpn[VpnWidth-1:27] == '0 && scope_match(scope, probe);
  endfunction

  // Each admitted lookup carries its key, whether a covering scope came in
  // the cycles after its admission, and the leaf epoch after its admission
  // cycle.
  vpn_t     [SliceLatency-1:0] admit_vpn_q;
  tlb_ctx_t [SliceLatency-1:0] admit_ctx_q;
  logic     [SliceLatency-1:0] admit_covered_q;
  epoch_t                      admit_epoch_q;
  epoch_t   [SliceLatency-1:0] after_admit_epoch_q;

  always_ff @(posedge clk_i) begin
    admit_vpn_q <= {admit_vpn_q[SliceLatency-2:0], slc_req.vpn};
    admit_ctx_q <= {admit_ctx_q[SliceLatency-2:0], slc_req.ctx};
    admit_covered_q[0] <= 1'b0;
    after_admit_epoch_q[0] <= epoch_q;
    for (int i = 1; i < SliceLatency; i++) begin
      admit_covered_q[i] <= admit_covered_q[i-1] ||
                            (inv_apply && key_covered(inv_scope, admit_vpn_q[i-1],
                                                      admit_ctx_q[i-1]));
      after_admit_epoch_q[i] <= after_admit_epoch_q[i-1];
    end
  end

  // The leaf epoch one cycle after the admission is the epoch the leaf took
  // on in the admission cycle.
  logic slice_drop_expected;
  logic [Entries-1:0] walk_drop_expected;

  assign slice_drop_expected =
    admit_covered_q[SliceLatency-1] ||
    (inv_apply && key_covered(inv_scope, admit_vpn_q[SliceLatency-1],
                              admit_ctx_q[SliceLatency-1])) ||
    epoch_stale(slc_epoch, after_admit_epoch_q[SliceLatency-2]);

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      walk_drop_expected[e] = walk_dropped_i || epoch_stale(walk_epoch, epoch_q) ||
                              (inv_apply && key_covered(inv_scope, u_dut.ent_vpn[e],
                                                        u_dut.ent_ctx[e]));
    end
  end

  f_slice_drop : assert property (@(posedge clk_i)
    !rst_ni || !slc_rsp_valid || !admit_pipe_q[SliceLatency-1] ||
    u_dut.slice_drop == slice_drop_expected);
  f_walk_drop : assert property (@(posedge clk_i)
    !rst_ni || !walk_rsp_valid_i ||
    ((u_dut.walk_drop ^ walk_drop_expected) & walk_targets_i) == '0);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [Entries-1:0] entry_marked;
  logic               refill_marked;
  logic               insert_current;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      entry_marked[e] = u_dut.ent_answer[e] && !u_dut.ent_fault[e] &&
                        marked(u_dut.ent_trans[e]);
    end
  end

  assign refill_marked  = refill_valid && !refill.fence_ack && (refill.cause == CauseNone) &&
                          refill.pa[PaWidth-1];
  assign insert_current = shadow_ins_valid && marked(shadow_ins.entry) &&
                          !epoch_stale(shadow_ins.epoch, fence_epoch_i);

  f_entries_clean : assert property (@(posedge clk_i)
    !rst_ni || !applied_q || entry_marked == '0);
  f_refill_clean : assert property (@(posedge clk_i)
    !rst_ni || !applied_q || !refill_marked);
  f_insert_stale : assert property (@(posedge clk_i)
    !rst_ni || !insert_current);

  // 512 GiB leaves are never cached
  logic insert_huge;

  assign insert_huge = shadow_ins_valid && shadow_ins.entry.ppn[Huge];

  f_huge_uncached : assert property (@(posedge clk_i)
    !rst_ni || !insert_huge);

`ifndef FORMAL
  a_entries_clean : assert property (@(posedge clk_i) disable iff (!rst_ni)
    applied_q |-> entry_marked == '0);
  a_refill_clean : assert property (@(posedge clk_i) disable iff (!rst_ni)
    applied_q && refill_valid && !refill.fence_ack && refill.cause == CauseNone |->
    !refill.pa[PaWidth-1]);
  a_insert_stale : assert property (@(posedge clk_i) disable iff (!rst_ni)
    shadow_ins_valid && marked(shadow_ins.entry) |-> epoch_stale(shadow_ins.epoch, fence_epoch_i));
  a_huge_uncached : assert property (@(posedge clk_i) disable iff (!rst_ni)
    shadow_ins_valid |-> !shadow_ins.entry.ppn[Huge]);
`endif

  c_marked_entry : cover property (@(posedge clk_i)
    rst_ni && !applied_q && entry_marked != '0 && inv_valid_i && flit_epoch == fence_epoch_i);
  c_marked_refill : cover property (@(posedge clk_i)
    rst_ni && !applied_q && refill_marked);
  c_answer_after : cover property (@(posedge clk_i)
    rst_ni && applied_q && refill_valid && !refill.fence_ack && refill.cause == CauseNone);
  c_insert_after : cover property (@(posedge clk_i)
    rst_ni && applied_q && shadow_ins_valid && scope_match(fence_scope, shadow_ins.entry));
  c_huge_answer : cover property (@(posedge clk_i)
    rst_ni && refill_valid && !refill.fence_ack && refill.cause == CauseNone &&
    refill.pa[PaWidth-2]);

  // A miss entry that holds a translation S reaches only through another page
  // of its VS-stage leaf when S is applied, and no longer holds it after
  logic [Entries-1:0] entry_wide_q;

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Entries; e++) begin
      entry_wide_q[e] <= inv_valid_i && flit_epoch == fence_epoch_i && entry_marked[e] &&
                         beyond_own_page(fence_scope, u_dut.ent_trans[e]);
    end
  end

  c_wide_entry_removed : cover property (@(posedge clk_i)
    rst_ni && (entry_wide_q & ~entry_marked) != '0);

  // an answer kept past scopes in its window, and one dropped by a covering scope
  logic [SliceLatency-1:0] admit_scoped_q;

  always_ff @(posedge clk_i) begin
    admit_scoped_q[0] <= 1'b0;
    for (int i = 1; i < SliceLatency; i++) begin
      admit_scoped_q[i] <= admit_scoped_q[i-1] || inv_apply;
    end
  end

  c_slice_kept_past_scope : cover property (@(posedge clk_i)
    rst_ni && slc_rsp_valid && admit_scoped_q[SliceLatency-1] && slc_hit_i &&
    !u_dut.slice_drop);
  c_slice_dropped_covered : cover property (@(posedge clk_i)
    rst_ni && slc_rsp_valid && admit_covered_q[SliceLatency-1] && u_dut.slice_drop &&
    !epoch_stale(slc_epoch, after_admit_epoch_q[SliceLatency-2]));
  c_walk_kept_past_scope : cover property (@(posedge clk_i)
    rst_ni && walk_rsp_valid_i && inv_apply && (walk_targets_i & ~u_dut.walk_drop) != '0);

endmodule

`ifndef FORMAL
// Random driver for the miss handler harness in the simulator
module tb_fence_miss_fv;
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;

  localparam int unsigned SimCycles = 20000;

  logic                      clk;
  logic                      miss_valid;
  logic [2:0]                miss_page;
  access_e                   miss_access;
  logic [1:0]                miss_ctx;
  logic [2:0]                miss_offset;
  logic                      retire_step;
  logic                      squash_valid;
  logic [3:0]                squash_offset;
  logic                      fence_ack_valid;
  logic                      slc_req_ready;
  logic                      slc_hit;
  tlb_entry_t                slc_entry;
  logic [4:0]                slc_epoch_offset;
  logic                      walk_req_ready;
  logic                      walk_rsp_valid;
  logic [MaxMissEntries-1:0] walk_targets;
  logic                      walk_dropped;
  logic                      walk_fault;
  logic                      walk_huge;
  tlb_entry_t                walk_entry;
  logic [4:0]                walk_epoch_offset;
  logic                      inv_valid;
  scope_kind_e               inv_kind;
  logic [2:0]                inv_page;
  logic [2:0]                inv_tags;
  scope_kind_e               fence_kind;
  logic [2:0]                fence_page;
  logic [2:0]                fence_tags;
  epoch_t                    fence_epoch;

  gdt_fence_miss_fv u_harness (
    .clk_i              (clk),
    .miss_valid_i       (miss_valid),
    .miss_page_i        (miss_page),
    .miss_access_i      (miss_access),
    .miss_ctx_i         (miss_ctx),
    .miss_offset_i      (miss_offset),
    .retire_step_i      (retire_step),
    .squash_valid_i     (squash_valid),
    .squash_offset_i    (squash_offset),
    .fence_ack_valid_i  (fence_ack_valid),
    .slc_req_ready_i    (slc_req_ready),
    .slc_hit_i          (slc_hit),
    .slc_entry_i        (slc_entry),
    .slc_epoch_offset_i (slc_epoch_offset),
    .walk_req_ready_i   (walk_req_ready),
    .walk_rsp_valid_i   (walk_rsp_valid),
    .walk_targets_i     (walk_targets),
    .walk_dropped_i     (walk_dropped),
    .walk_fault_i       (walk_fault),
    .walk_huge_i        (walk_huge),
    .walk_entry_i       (walk_entry),
    .walk_epoch_offset_i(walk_epoch_offset),
    .inv_valid_i        (inv_valid),
    .inv_kind_i         (inv_kind),
    .inv_page_i         (inv_page),
    .inv_tags_i         (inv_tags),
    .fence_kind_i       (fence_kind),
    .fence_page_i       (fence_page),
    .fence_tags_i       (fence_tags),
    .fence_epoch_i      (fence_epoch)
  );

  `include "gdt_fv_driver.svh"

  function automatic tlb_entry_t random_entry(logic [2:0] page, logic [1:0] ctx);
    tlb_entry_t entry;
    entry          = '0;
    entry.vpn      = vpn_t'(page);
    entry.level    = chance(80) ? Level4K : Level2M;
    entry.vs_level = chance(60) ? Level2M : (chance(50) ? Level1G : entry.level);
    entry.virt     = ctx[1];
    entry.asid     = asid_t'(ctx[0]);
    entry.vmid     = vmid_t'(ctx[0]);
    entry.g        = chance(10);
    entry.ppn      = ppn_t'($urandom_range(3));
    entry.perm     = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b0, a: 1'b1, d: 1'b1};
    entry.gperm    = '1;
    return entry;
  endfunction

  int unsigned cycle;
  int unsigned answers_after;
  int unsigned marked_before;

  // key of a miss entry in the harness's narrow form
  function automatic logic [1:0] entry_ctx(int e);
    return {u_harness.u_dut.ent_ctx[e].virt, u_harness.u_dut.ent_ctx[e].asid[0]};
  endfunction

  function automatic logic same_key(int a, int b);
    return u_harness.u_dut.ent_vpn[a] == u_harness.u_dut.ent_vpn[b] &&
           u_harness.u_dut.ent_ctx[a] == u_harness.u_dut.ent_ctx[b];
  endfunction

  // A walk result answers entries of one key, and a slice hit matches the
  // key it answers.
  int walk_first;

  // Misses keep to the harness rules: room, a fresh ROB index, and walk
  // results only for entries that asked.
  always @(negedge clk) begin
    miss_page         = 3'($urandom);
    miss_access       = chance(30) ? AccFetch : (chance(60) ? AccLoad : AccStore);
    miss_ctx          = 2'($urandom);
    miss_offset       = 3'($urandom);
    retire_step       = chance(20) && !u_harness.head_waits;
    squash_valid      = chance(2);
    squash_offset     = 4'($urandom_range(8));
    miss_valid        = chance(30) && u_harness.room_head &&
                        (u_harness.room || miss_offset == '0);
    fence_ack_valid   = chance(2);
    slc_req_ready     = chance(70);
    slc_hit           = chance(50);
    slc_entry         = random_entry(u_harness.u_dut.ent_vpn[u_harness.slc_rsp.miss][2:0],
                                     entry_ctx(int'(u_harness.slc_rsp.miss)));
    slc_epoch_offset  = chance(50) ? 5'd16 : 5'($urandom_range(31));
    walk_req_ready    = chance(70);
    walk_first        = $urandom_range(FormalCfg.MissEntries - 1);
    walk_targets      = '0;
    if (u_harness.walk_asked_q[walk_first]) begin
      walk_targets[walk_first] = 1'b1;
      for (int e = 0; e < FormalCfg.MissEntries; e++) begin
        if (u_harness.walk_asked_q[e] && same_key(e, walk_first) && chance(50)) begin
          walk_targets[e] = 1'b1;
        end
      end
    end
    walk_rsp_valid    = chance(20) && walk_targets != '0;
    walk_dropped      = chance(10);
    walk_fault        = chance(10);
    walk_entry        = random_entry(u_harness.u_dut.ent_vpn[walk_first][2:0],
                                     entry_ctx(walk_first));
    walk_epoch_offset = chance(50) ? 5'd16 : 5'($urandom_range(31));
    inv_valid         = chance(1) &&
                        int'(u_harness.flit_epoch) <= int'(fence_epoch) + 100;
    // S waits for a marked entry that holds its answer, now and then
    if (u_harness.flit_epoch == fence_epoch) begin
      inv_valid = u_harness.entry_marked != '0 || chance(1);
    end
    inv_kind          = scope_kind_e'($urandom_range(int'(ScopeGpa)));
    inv_page          = 3'($urandom);
    inv_tags          = 3'($urandom);

    // The walker reports a 512 GiB leaf at the 1 GiB level
    walk_huge         = chance(10);
    if (walk_huge) walk_entry.level = Level1G;
  end

  // A miss that would reuse a waiting ROB index or that this cycle's squash
  // covers is withdrawn just before the edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (u_harness.rst_ni && u_harness.applied_q && u_harness.refill_valid &&
        !u_harness.refill.fence_ack && u_harness.refill.cause == CauseNone) begin
      answers_after <= answers_after + 1;
    end
    if (u_harness.rst_ni && !u_harness.applied_q && u_harness.entry_marked != '0) begin
      marked_before <= marked_before + 1;
    end
  end

  always @(negedge clk) begin
    #1;
    if (u_harness.rob_taken ||
        (squash_valid && rob_squashed(u_harness.miss_rob, u_harness.squash_idx,
                                      u_harness.retire_ptr))) begin
      miss_valid = 1'b0;
    end
  end

  initial begin
    cycle         = 0;
    answers_after = 0;
    marked_before = 0;
    fence_kind    = scope_kind_e'($urandom_range(int'(ScopeAddrAsid)));
    fence_page    = 3'($urandom);
    fence_tags    = 3'($urandom);
    fence_epoch   = epoch_t'($urandom_range(40, 20));
    wait (cycle == SimCycles);
    $display("fence epoch %0d: %0d cycles with marked entries before it, %0d answers after it",
             fence_epoch, marked_before, answers_after);
    if (!u_harness.applied_q) $error("the fence was never applied");
    if (answers_after == 0) $error("no translation was answered after the fence");
    $display("TEST PASSED");
    $finish;
  end

endmodule
`endif
