// Translation front end of one core. A request accepted in T compares the
// ITLB or DTLB and the shadow buffer in T+1, and in T+2 the hit is selected
// and checked and the answer leaves on the hit lane, or the request goes to
// the miss handler. Fences wait in the fence slot, and the leaf applies the
// scopes of the invalidation tree to every structure of the core.
module gdt_core_tlb
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter gdt_cfg_t    Cfg    = ReleaseCfg,
  parameter int unsigned CoreId = 0,
  parameter type         req_t  = core_req_t,
  parameter type         rsp_t  = core_rsp_t
) (
  input logic  clk_i,
  input logic  rst_ni,
  input ctrl_t ctrl_i,

  // core port
  input  logic     req_valid_i,
  output logic     req_ready_o,
  input  req_t     req_i,
  output logic     hit_valid_o,     // exactly T+2
  output rsp_t     hit_o,
  output logic     refill_valid_o,
  output rsp_t     refill_o,
  input  rob_idx_t retire_ptr_i,
  input  logic     squash_valid_i,
  input  rob_idx_t squash_idx_i,
  input  csr_t     csr_i,

  // slice lookups: present/admit, presented only in T+2+2j. The answer
  // arrives on slc_rsp_* exactly 5 cycles after the admit cycle, and the
  // refill lane carries it one cycle later (T+8+2k).
  output logic       slc_req_valid_o,
  input  logic       slc_req_ready_i,
  output slice_req_t slc_req_o,
  input  logic       slc_rsp_valid_i,
  input  slice_rsp_t slc_rsp_i,

  // promotion records to the slices (valid/ready)
  output logic   prm_valid_o,
  input  logic   prm_ready_i,
  output promo_t prm_o,

  // walk-cache fills to the walk scheduler (valid/ready), in retire order
  output logic     wc_fill_valid_o,
  input  logic     wc_fill_ready_i,
  output wc_fill_t wc_fill_o,

  // walks (valid/ready); results are broadcast to every core and always sunk
  output logic walk_req_valid_o,
  input logic walk_req_ready_i,
  output walk_req_t walk_req_o,
  input logic walk_rsp_valid_i,
  input walk_rsp_t walk_rsp_i,
  output logic [MaxMissEntries-1:0] miss_live_o,  // entry still has a live waiter
  output logic [MaxMissEntries-1:0] miss_nonspec_o,  // oldest live waiter is at the head or not speculative

  // fences to the shootdown engine (valid/ready), sent only when the fence's
  // ROB index equals the retire pointer; fence_done_i pulses once per fence
  output logic       fence_valid_o,
  input  logic       fence_ready_i,
  output fence_req_t fence_o,
  input  logic       fence_done_i,

  // tree leaf
  input  logic      inv_valid_i,
  input  inv_flit_t inv_flit_i,
  output logic      ack_valid_o,
  input  logic      ack_ready_i,
  output inv_flit_t ack_flit_o,

  output core_events_t events_o
);

  typedef enum logic [1:0] {
    KindLookup = 2'd0,   // translation through the TLBs
    KindBare   = 2'd1,   // PA = VA
    KindFault  = 2'd2,   // page fault at T+2
    KindGuest  = 2'd3    // guest-page fault at T+2, GPA = VA
  } kind_e;

  typedef struct packed {
    kind_e    kind;
    tlb_ctx_t ctx;
    logic     sum;
    logic     mxr;
    logic     gmxr;
  } decode_t;

  // epoch of the last scope applied
  epoch_t epoch_q;

  // squash of a request, judged against the retire pointer of this cycle
  function automatic logic squashed_now(rob_idx_t rob, logic squash_valid, rob_idx_t squash_idx,
                                        rob_idx_t retire_ptr);
    return squash_valid && rob_squashed(rob, squash_idx, retire_ptr);
  endfunction

  // ---------------------------------------------------------------------------
  // Retire and squash
  // ---------------------------------------------------------------------------
  // The shadow buffer, the miss handler and the fence slot work from copies
  // registered at the port, because the port values arrive too late for the
  // age compares behind them. The port values still gate both answer lanes,
  // the reserve in ready and every action allowed only at the ROB head. A
  // request accepted in the cycle after a squash may reuse a squashed index,
  // and it first meets the registered copies one cycle after they have moved
  // on, so the old squash never reaches it.
  rob_idx_t retire_q;
  logic     squash_valid_q;
  rob_idx_t squash_idx_q;
  logic     head_squash;
  logic     head_squash_q;

  assign head_squash = squash_valid_i && (rob_idx_t'(squash_idx_i + 1'b1) == retire_ptr_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q       <= '0;
      squash_valid_q <= 1'b0;
      squash_idx_q   <= '0;
      head_squash_q  <= 1'b0;
    end else begin
      retire_q       <= retire_ptr_i;
      squash_valid_q <= squash_valid_i;
      squash_idx_q   <= squash_idx_i;
      head_squash_q  <= head_squash;
    end
  end

  // ---------------------------------------------------------------------------
  // T: accept and decode
  // ---------------------------------------------------------------------------
  logic    room;
  logic    room_head;
  logic    hold;
  logic    fence_busy;
  logic    accept;
  logic    accept_fence;
  logic    accept_lookup;
  decode_t decode;

  // The miss handler shows room during reset, so ready is gated with the
  // reset itself. A request is accepted in the first cycle after reset.
  assign req_ready_o = rst_ni && !fence_busy && !hold &&
                       (is_fence(req_i.access) || room ||
                        (room_head && (req_i.rob == retire_ptr_i)));

  assign accept        = req_valid_i && req_ready_o &&
                         !squashed_now(req_i.rob, squash_valid_i, squash_idx_i, retire_ptr_i);
  assign accept_fence  = accept && is_fence(req_i.access);
  assign accept_lookup = accept && !is_fence(req_i.access);

  // The modes only depend on the sideband, so they settle early and the
  // request itself only adds the VA range checks and a final select.
  logic host_bare;
  logic host_sv39;
  logic host_bad;
  logic guest_bare;
  logic guest_g_only;
  logic guest_sv39;
  logic guest_bad;

  assign host_bare    = csr_i.satp_mode == SatpBare;
  assign host_sv39    = csr_i.satp_mode == SatpSv39;
  assign host_bad     = !(csr_i.satp_mode inside {SatpBare, SatpSv39, SatpSv48});
  assign guest_bare   = (csr_i.vsatp_mode == SatpBare) && (csr_i.hgatp_mode == SatpBare);
  assign guest_g_only = (csr_i.vsatp_mode == SatpBare) && (csr_i.hgatp_mode == HgatpSv48x4);
  assign guest_sv39   = csr_i.vsatp_mode == SatpSv39;
  assign guest_bad    = !(csr_i.vsatp_mode inside {SatpBare, SatpSv39, SatpSv48}) ||
                        !(csr_i.hgatp_mode inside {SatpBare, HgatpSv48x4});

  logic canonical_sv39;
  logic canonical_sv48;
  logic gpa_in_range;

  assign canonical_sv39 = va_canonical_sv39(req_i.va);
  assign canonical_sv48 = va_canonical_sv48(req_i.va);
  assign gpa_in_range   = req_i.va[XLEN-1:GpaWidth] == '0;

  // The hypervisor loads and stores arrive with the privilege and V they run
  // under, so they decode like any other load or store.
  always_comb begin
    logic canonical;
    decode.ctx.virt = req_i.virt;
    decode.ctx.asid = req_i.virt ? csr_i.vsatp_asid : csr_i.satp_asid;
    decode.ctx.vmid = req_i.virt ? csr_i.hgatp_vmid : '0;
    decode.ctx.core = core_id_t'(CoreId);
    decode.sum      = req_i.virt ? csr_i.vsstatus_sum : csr_i.mstatus_sum;
    decode.mxr      = csr_i.mstatus_mxr || (req_i.virt && csr_i.vsstatus_mxr);
    decode.gmxr     = csr_i.mstatus_mxr;
    if (req_i.virt) begin
      canonical = guest_sv39 ? canonical_sv39 : canonical_sv48;
      if (guest_bad) decode.kind = KindFault;
      else if (guest_bare) decode.kind = KindBare;
      else if (guest_g_only) decode.kind = gpa_in_range ? KindLookup : KindGuest;
      else decode.kind = canonical ? KindLookup : KindFault;
    end else begin
      canonical = host_sv39 ? canonical_sv39 : canonical_sv48;
      if ((req_i.priv == PrivM) || host_bare) decode.kind = KindBare;
      else if (host_bad || !canonical) decode.kind = KindFault;
      else decode.kind = KindLookup;
    end
  end

  // ---------------------------------------------------------------------------
  // T+1: compare
  // ---------------------------------------------------------------------------
  logic      s1_valid_q;
  req_t      s1_req_q;
  decode_t   s1_decode_q;
  slice_id_t s1_slice_q;
  logic      s1_lookup;
  logic      s1_fetch;
  vpn_t      s1_vpn;
  logic      s1_squashed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= accept_lookup;
    end
  end

  // The slice of the request's own page is hashed here, so the shadow
  // buffer's T+1 match only adds a two-bit compare per entry.
  always_ff @(posedge clk_i) begin
    if (accept_lookup) begin
      s1_req_q    <= req_i;
      s1_decode_q <= decode;
      s1_slice_q  <= slice_hash(req_i.va[PageOffWidth+:VpnWidth], Cfg.NumSlices);
    end
  end

  assign s1_lookup   = s1_valid_q && (s1_decode_q.kind == KindLookup);
  assign s1_fetch    = is_fetch(s1_req_q.access);
  assign s1_vpn      = s1_req_q.va[PageOffWidth+:VpnWidth];
  assign s1_squashed = squashed_now(s1_req_q.rob, squash_valid_i, squash_idx_i, retire_ptr_i);

  // Leaf scope
  // The tree's flit is registered at the leaf, because the scope compares of
  // every structure in the core sit behind it. The leaf therefore applies
  // and acknowledges each scope one cycle after it arrives, as a leaf one
  // switch deeper would, which the shootdown bounds leave room for.
  logic   inv_apply;
  scope_t inv_scope_q;
  epoch_t inv_epoch_q;
  logic   inv_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_apply <= 1'b0;
    end else begin
      inv_apply <= inv_valid_i && (inv_flit_i.kind == FlitScope);
    end
  end

  always_ff @(posedge clk_i) begin
    if (inv_valid_i) begin
      inv_scope_q <= inv_flit_i.scope;
      inv_epoch_q <= inv_flit_i.epoch;
      inv_last_q  <= inv_flit_i.last;
    end
  end

  // promotion into the L1s
  logic       itlb_ins_valid;
  tlb_entry_t itlb_ins_entry;
  logic       dtlb_ins_valid;
  tlb_entry_t dtlb_ins_entry;

  // any L1 match in T+1, selected hits in T+2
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

  gdt_l1_tlb #(
    .Entries(Cfg.ItlbEntries)
  ) u_itlb (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lookup_valid_i (s1_lookup && s1_fetch),
    .lookup_vpn_i   (s1_vpn),
    .lookup_ctx_i   (s1_decode_q.ctx),
    .lookup_shared_i(ctrl_i.shared_ids),
    .lookup_access_i(s1_req_q.access),
    .lookup_priv_i  (s1_req_q.priv),
    .lookup_sum_i   (s1_decode_q.sum),
    .lookup_mxr_i   (s1_decode_q.mxr),
    .lookup_gmxr_i  (s1_decode_q.gmxr),
    .match_o        (itlb_match),
    .hit_o          (itlb_hit),
    .hit_perm_ok_o  (itlb_perm_ok),
    .hit_entry_o    (itlb_entry),
    .inv_valid_i    (inv_apply),
    .inv_scope_i    (inv_scope_q),
    .insert_valid_i (itlb_ins_valid),
    .insert_entry_i (itlb_ins_entry)
  );

  gdt_l1_tlb #(
    .Entries(Cfg.DtlbEntries)
  ) u_dtlb (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .lookup_valid_i (s1_lookup && !s1_fetch),
    .lookup_vpn_i   (s1_vpn),
    .lookup_ctx_i   (s1_decode_q.ctx),
    .lookup_shared_i(ctrl_i.shared_ids),
    .lookup_access_i(s1_req_q.access),
    .lookup_priv_i  (s1_req_q.priv),
    .lookup_sum_i   (s1_decode_q.sum),
    .lookup_mxr_i   (s1_decode_q.mxr),
    .lookup_gmxr_i  (s1_decode_q.gmxr),
    .match_o        (dtlb_match),
    .hit_o          (dtlb_hit),
    .hit_perm_ok_o  (dtlb_perm_ok),
    .hit_entry_o    (dtlb_entry),
    .inv_valid_i    (inv_apply),
    .inv_scope_i    (inv_scope_q),
    .insert_valid_i (dtlb_ins_valid),
    .insert_entry_i (dtlb_ins_entry)
  );

  logic        shadow_ins_valid;
  shadow_ins_t shadow_ins;

  // A lookup goes to one L1 only, so the OR of the two matches is the match
  // of its own L1.
  gdt_shadow_buffer #(
    .Entries(Cfg.ShadowEntries),
    .CoreId (CoreId)
  ) u_shadow (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .lookup_valid_i   (s1_lookup),
    .lookup_vpn_i     (s1_vpn),
    .lookup_ctx_i     (s1_decode_q.ctx),
    .lookup_shared_i  (ctrl_i.shared_ids),
    .lookup_access_i  (s1_req_q.access),
    .lookup_priv_i    (s1_req_q.priv),
    .lookup_sum_i     (s1_decode_q.sum),
    .lookup_mxr_i     (s1_decode_q.mxr),
    .lookup_gmxr_i    (s1_decode_q.gmxr),
    .lookup_rob_i     (s1_req_q.rob),
    .lookup_slice_i   (s1_slice_q),
    .lookup_l1_match_i(itlb_match || dtlb_match),
    .hit_o            (shadow_hit),
    .hit_perm_ok_o    (shadow_perm_ok),
    .hit_entry_o      (shadow_entry),
    .retire_ptr_i     (retire_q),
    .squash_valid_i   (squash_valid_q),
    .squash_idx_i     (squash_idx_q),
    .ins_valid_i      (shadow_ins_valid),
    .ins_i            (shadow_ins),
    .epoch_i          (epoch_q),
    .inv_valid_i      (inv_apply),
    .inv_scope_i      (inv_scope_q),
    .inv_epoch_i      (inv_epoch_q),
    .itlb_ins_valid_o (itlb_ins_valid),
    .itlb_ins_entry_o (itlb_ins_entry),
    .dtlb_ins_valid_o (dtlb_ins_valid),
    .dtlb_ins_entry_o (dtlb_ins_entry),
    .prm_valid_o      (prm_valid_o),
    .prm_ready_i      (prm_ready_i),
    .prm_o            (prm_o),
    .wc_fill_valid_o  (wc_fill_valid_o),
    .wc_fill_ready_i  (wc_fill_ready_i),
    .wc_fill_o        (wc_fill_o)
  );

  // ---------------------------------------------------------------------------
  // T+2: select, check, answer
  // ---------------------------------------------------------------------------
  logic    s2_valid_q;
  req_t    s2_req_q;
  decode_t s2_decode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !s1_squashed;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_req_q    <= s1_req_q;
      s2_decode_q <= s1_decode_q;
    end
  end

  logic       s2_live;
  logic       l1_hit;
  logic       l1_perm_ok;
  tlb_entry_t l1_entry;
  logic       any_hit;
  logic       hit_perm_ok;
  tlb_entry_t hit_entry;
  logic       miss_valid;
  rsp_t       answer;

  // A squash presented in the T+2 cycle removes the answer. The registered
  // squash is checked as well, as on the refill lane, although the T+1
  // stage has already dropped what it covers.
  assign s2_live     = s2_valid_q &&
                       !squashed_now(s2_req_q.rob, squash_valid_i, squash_idx_i, retire_ptr_i) &&
                       !squashed_now(s2_req_q.rob, squash_valid_q, squash_idx_q, retire_q);

  // The L1 answers first. Each unit only offers hits that the access can
  // use (A set, D set for a store, and the G-stage allows a guest access),
  // so a store prefers a dirty entry.
  assign l1_hit      = itlb_hit || dtlb_hit;
  assign l1_perm_ok  = itlb_hit ? itlb_perm_ok : dtlb_perm_ok;
  assign l1_entry    = itlb_hit ? itlb_entry : dtlb_entry;
  assign any_hit     = l1_hit || shadow_hit;
  assign hit_perm_ok = l1_hit ? l1_perm_ok : shadow_perm_ok;
  assign hit_entry   = l1_hit ? l1_entry : shadow_entry;

  always_comb begin
    answer           = '0;
    answer.rob       = s2_req_q.rob;
    answer.fence_ack = 1'b0;
    answer.cause     = CauseNone;
    case (s2_decode_q.kind)
      KindBare: begin
        if (s2_req_q.va[XLEN-1:PaWidth] != '0) answer.cause = access_fault_cause(s2_req_q.access);
        else answer.pa = s2_req_q.va[PaWidth-1:0];
      end
      KindLookup: begin
        if (!hit_perm_ok) answer.cause = page_fault_cause(s2_req_q.access);
        else answer.pa = make_pa(hit_entry, s2_req_q.va);
      end
      KindGuest: begin
        answer.cause = guest_page_fault_cause(s2_req_q.access);
        answer.gpa   = s2_req_q.va;
      end
      default: answer.cause = page_fault_cause(s2_req_q.access);
    endcase
  end

  assign hit_valid_o = s2_live && ((s2_decode_q.kind != KindLookup) || any_hit);
  assign hit_o       = answer;

  // A miss goes to the miss handler even when this cycle's squash covers it.
  // The handler sees that squash in its registered copy one cycle later and
  // frees the new waiter then. The slice lookup of the miss changes no
  // state.
  assign miss_valid  = s2_valid_q && (s2_decode_q.kind == KindLookup) && !any_hit;

  // requests in T+1 and T+2 that may still reach the miss handler
  logic [1:0] inflight;

  assign inflight = 2'(s1_lookup) + 2'(s2_valid_q && (s2_decode_q.kind == KindLookup));

  // ---------------------------------------------------------------------------
  // Miss handler
  // ---------------------------------------------------------------------------
  logic     fence_ack_valid;
  rob_idx_t fence_ack_rob;
  logic     fence_ack_taken;
  logic     l2_hit_event;
  logic [ConflictCountWidth-1:0] conflict_count;
  logic     walk_event;
  logic     miss_refill_valid;
  logic [MaxMissEntries-1:0] miss_live;
  logic [MaxMissEntries-1:0] miss_nonspec;
  rob_idx_t [Cfg.WaiterSlots-1:0] waiter_rob;
  logic [Cfg.WaiterSlots-1:0] waiter_write;
  logic [Cfg.WaiterSlots-1:0] waiter_squash_q;

  // Waiter squash coverage
  // The miss handler judges its waiters against the registered squash. Each
  // slot's verdict is found here a cycle early from the port squash and
  // registered, so the age arithmetic stays off the handler's long paths.
  // A slot written this cycle takes the index of the miss in T+2. No waiter
  // is retired, so one subtract per slot does.
  function automatic logic waiter_covered(rob_idx_t rob, rob_idx_t squash_idx);
    rob_idx_t distance;
    distance = rob_idx_t'(rob - squash_idx);
    return (distance != '0) && !distance[RobIdxWidth-1];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiter_squash_q <= '0;
    end else begin
      for (int unsigned w = 0; w < Cfg.WaiterSlots; w++) begin
        waiter_squash_q[w] <= head_squash ||
          (squash_valid_i && (waiter_write[w] ? waiter_covered(s2_req_q.rob, squash_idx_i) :
                              waiter_covered(waiter_rob[w], squash_idx_i)));
      end
    end
  end

  gdt_miss_handler #(
    .Cfg   (Cfg),
    .CoreId(CoreId),
    .rsp_t (rsp_t)
  ) u_miss (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ctrl_i            (ctrl_i),
    .csr_i             (csr_i),
    .miss_valid_i      (miss_valid),
    .miss_req_i        (s2_req_q),
    .miss_ctx_i        (s2_decode_q.ctx),
    .miss_sum_i        (s2_decode_q.sum),
    .miss_mxr_i        (s2_decode_q.mxr),
    .miss_gmxr_i       (s2_decode_q.gmxr),
    .inflight_i        (inflight),
    .room_o            (room),
    .room_head_o       (room_head),
    .hold_o            (hold),
    .retire_ptr_i      (retire_q),
    .squash_valid_i    (squash_valid_q),
    .squash_idx_i      (squash_idx_q),
    .head_squash_i     (head_squash),
    .waiter_rob_o      (waiter_rob),
    .waiter_write_o    (waiter_write),
    .waiter_squash_i   (waiter_squash_q),
    .refill_valid_o    (miss_refill_valid),
    .refill_o          (refill_o),
    .fence_ack_valid_i (fence_ack_valid),
    .fence_ack_rob_i   (fence_ack_rob),
    .fence_ack_taken_o (fence_ack_taken),
    .shadow_ins_valid_o(shadow_ins_valid),
    .shadow_ins_o      (shadow_ins),
    .slc_req_valid_o   (slc_req_valid_o),
    .slc_req_ready_i   (slc_req_ready_i),
    .slc_req_o         (slc_req_o),
    .slc_rsp_valid_i   (slc_rsp_valid_i),
    .slc_rsp_i         (slc_rsp_i),
    .walk_req_valid_o  (walk_req_valid_o),
    .walk_req_ready_i  (walk_req_ready_i),
    .walk_req_o        (walk_req_o),
    .walk_rsp_valid_i  (walk_rsp_valid_i),
    .walk_rsp_i        (walk_rsp_i),
    .miss_live_o       (miss_live),
    .miss_nonspec_o    (miss_nonspec),
    .epoch_i           (epoch_q),
    .inv_apply_i       (inv_apply),
    .inv_scope_i       (inv_scope_q),
    .l2_hit_event_o    (l2_hit_event),
    .conflict_count_o  (conflict_count),
    .walk_event_o      (walk_event)
  );

  // The refill register was loaded from state that has not seen this
  // cycle's port squash.
  assign refill_valid_o = miss_refill_valid &&
                          !squashed_now(refill_o.rob, squash_valid_i, squash_idx_i, retire_ptr_i);

  // A squash of the head covers every waiter, and the miss handler's own
  // state shows it only two cycles later. No read goes out as
  // non-speculative for the core from the squash cycle on. The walks count
  // as live in the squash cycle, as they did with the port values, and from
  // the next cycle on the walk scheduler abandons them before any further
  // AtomicCompare. The port squash stays off the abandon path, which is long
  // in the walk scheduler.
  assign miss_live_o    = head_squash_q ? '0 : miss_live;
  assign miss_nonspec_o = (head_squash || head_squash_q) ? '0 : miss_nonspec;

  // ---------------------------------------------------------------------------
  // Fences
  // ---------------------------------------------------------------------------
  gdt_fence_slot #(
    .CoreId(CoreId)
  ) u_fence (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .accept_i      (accept_fence),
    .rs1_i         (req_i.va[PageOffWidth+VpnWidth-1:PageOffWidth-2]),
    .rs2_i         (req_i.operand),
    .rs1_zero_i    (req_i.rs1_zero),
    .rs2_zero_i    (req_i.rs2_zero),
    .access_i      (req_i.access),
    .virt_i        (req_i.virt),
    .rob_i         (req_i.rob),
    .vmid_i        (csr_i.hgatp_vmid),
    .busy_o        (fence_busy),
    .retire_ptr_i  (retire_q),
    .squash_valid_i(squash_valid_q),
    .squash_idx_i  (squash_idx_q),
    .head_squash_i (head_squash),
    .fence_valid_o (fence_valid_o),
    .fence_ready_i (fence_ready_i),
    .fence_o       (fence_o),
    .fence_done_i  (fence_done_i),
    .ack_valid_o   (fence_ack_valid),
    .ack_rob_o     (fence_ack_rob),
    .ack_taken_i   (fence_ack_taken)
  );

  // ---------------------------------------------------------------------------
  // Tree leaf
  // ---------------------------------------------------------------------------
  logic   ack_pending_q;
  epoch_t ack_epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q       <= '0;
      ack_pending_q <= 1'b0;
      ack_epoch_q   <= '0;
    end else begin
      if (inv_apply) epoch_q <= inv_epoch_q;
      if (inv_apply && inv_last_q) begin
        ack_pending_q <= 1'b1;
        ack_epoch_q   <= inv_epoch_q;
      end else if (ack_ready_i) begin
        ack_pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    ack_flit_o       = '0;
    ack_flit_o.kind  = FlitAck;
    ack_flit_o.leaf  = leaf_id_t'(CoreId);
    ack_flit_o.last  = 1'b1;
    ack_flit_o.epoch = ack_epoch_q;
  end

  assign ack_valid_o = ack_pending_q;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_comb begin
    events_o               = '0;
    events_o.l1_hit         = hit_valid_o && (s2_decode_q.kind == KindLookup) && l1_hit;
    events_o.shadow_hit     = hit_valid_o && (s2_decode_q.kind == KindLookup) && !l1_hit;
    events_o.l2_hit         = l2_hit_event;
    events_o.bank_conflicts = conflict_count;
    events_o.walk           = walk_event;
    events_o.fence          = fence_valid_o && fence_ready_i;
  end

`ifndef SYNTHESIS
  a_ready_low_in_fence :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_busy |-> !req_ready_o);
  a_hit_or_miss :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_valid_o |-> !miss_valid);
  a_scopes_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_i |-> inv_flit_i.kind == FlitScope || inv_flit_i.leaf != leaf_id_t'(CoreId));
  a_one_group_acked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    inv_apply && inv_last_q |-> !ack_pending_q || ack_ready_i);
  a_ack_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(
    ack_flit_o
  ));
  a_prm_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prm_valid_o && !prm_ready_i |=> prm_valid_o && $stable(
    prm_o
  ));
  a_wc_fill_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wc_fill_valid_o && !wc_fill_ready_i |=> wc_fill_valid_o && $stable(
    wc_fill_o
  ));
  a_inflight_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inflight <= 2'd2);

  // lookups and promotions name a configured slice
  a_lookup_slice_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slc_req_valid_o |-> int'(slc_req_o.slice) < Cfg.NumSlices);
  a_promotion_slice_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    prm_valid_o |-> int'(prm_o.slice) < Cfg.NumSlices);
`endif

endmodule
